// =============================================================================
// tb_datmem_dat.sv : crw_dat bench with pipe model and scoreboard
// =============================================================================

module tb_datmem_dat
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run_i,
    output logic done_o
);

  localparam int unsigned SetWidth = $clog2(Cfg.LlcSets);
  localparam int unsigned WayWidth = $clog2(Cfg.LlcWays);
  localparam int unsigned IbufLines = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int unsigned EgrDepth = crw_pkg::EgrLines;
  localparam int unsigned PoolRows = 48;
  localparam int unsigned NumTrk = 48;
  localparam int unsigned DrainMax = 2000;

  // A buffer error must leave the unit, on the lane or past the queue, this
  // many cycles after the buffer reports it. With the buffer's read and the
  // three register stages of the error record that makes the 32 cycles.
  localparam int unsigned LaneBound = 28;

  // Row layout of the array: word w at [72w +: 72] as {check, data}, then three poison copies
  localparam int unsigned CodeWidth = 72;
  localparam int unsigned CheckWidth = 8;
  localparam int unsigned PoisonBase = WordsPerLine * CodeWidth;

  // Ingress row layout: per beat, 32 byte codes of 13 bits as {check, data}, then the code of the
  // beat's enables and poison
  localparam int unsigned IbByteCodeW = 13;
  localparam int unsigned IbSlotWidth = BeatBytes * IbByteCodeW + 40;

  // Egress row layout: per beat, four words of 72 bits as {check, data}
  localparam int unsigned EgrRows = 4;
  localparam int unsigned EgrWords = BeatWidth / WordWidth;
  localparam int unsigned EgrBeatCodeW = EgrWords * CodeWidth;

  // ERR_SYND codes of the data buffers (section 8.2)
  localparam logic [7:0] SyndIngress = 8'h00;
  localparam logic [7:0] SyndEgress = 8'h40;
  localparam logic [7:0] SyndLost = 8'h80;
  localparam logic [7:0] SyndMerge = 8'hC0;
  localparam int unsigned MbufEntries = 4;

  typedef enum int {
    InjNone,
    InjDataBit,
    InjCheckBit,
    InjPoisonCopy,
    InjTwoWords,
    InjDouble
  } inj_e;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  longint unsigned       cycles = 4000;
  int unsigned           acc_pct = 70;
  int unsigned           rd_share = 60;
  int unsigned           poison_pct = 10;
  int unsigned           inj_pct = 0;
  int unsigned           inj_kinds = 5;
  int unsigned           ibuf_wr_pct = 0;
  int unsigned           ibuf_rd_pct = 0;
  int unsigned           egr_pct = 0;
  int unsigned           egr_ready_pct = 60;
  int unsigned           min_reads = 0;
  int unsigned           min_ce = 0;
  int unsigned           min_ue = 0;
  int unsigned           min_poison = 0;
  int unsigned           min_majority = 0;
  int unsigned           min_ibuf = 0;
  int unsigned           min_merge = 0;
  int unsigned           min_egr = 0;
  int unsigned           min_bypass = 0;
  int unsigned           ibuf_flip_pct = 0;
  int unsigned           min_buf_err = 0;
  int unsigned           min_lost = 0;
  int unsigned           egr_flip_pct = 0;
  int unsigned           min_egr_err = 0;
  int unsigned           mbuf_err_pct = 0;
  int unsigned           min_mbuf_err = 0;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  acc_valid;
  dat_acc_t              acc;
  logic                  rd_valid;
  dat_rd_t               rd;
  logic                  corr_req;
  logic                  corr_gnt;
  logic                  corr_done;
  dbid_t                 corr_done_trk;
  logic                  ibuf_wr_valid;
  dbid_t                 ibuf_wr_idx;
  logic                  ibuf_wr_beat;
  beat_t                 ibuf_wr_data;
  beat_be_t              ibuf_wr_be;
  logic                  ibuf_wr_poison;
  logic                  ibuf_rd_valid;
  dbid_t                 ibuf_rd_idx;
  logic                  ibuf_rd_valid_out;
  line_t                 ibuf_rd_data;
  line_be_t              ibuf_rd_be;
  logic                  ibuf_rd_poison;
  logic                  egr_push;
  egr_line_t             egr_line;
  logic            [3:0] egr_free;
  logic                  egr_valid;
  dat_flit_t             egr_beat;
  logic                  egr_ready;
  logic                  egr_last;
  dbid_t                 egr_last_trk;
  logic                  mbuf_err_valid;
  err_evt_t              mbuf_err;
  logic                  err_valid;
  err_evt_t              err;
  err_lost_t             err_lost;

  crw_dat #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_valid_i     (acc_valid),
      .acc_i           (acc),
      .rd_valid_o      (rd_valid),
      .rd_o            (rd),
      .corr_req_o      (corr_req),
      .corr_gnt_i      (corr_gnt),
      .corr_done_o     (corr_done),
      .corr_done_trk_o (corr_done_trk),
      .ibuf_wr_valid_i (ibuf_wr_valid),
      .ibuf_wr_idx_i   (ibuf_wr_idx),
      .ibuf_wr_beat_i  (ibuf_wr_beat),
      .ibuf_wr_data_i  (ibuf_wr_data),
      .ibuf_wr_be_i    (ibuf_wr_be),
      .ibuf_wr_poison_i(ibuf_wr_poison),
      .ibuf_rd_valid_i (ibuf_rd_valid),
      .ibuf_rd_idx_i   (ibuf_rd_idx),
      .ibuf_rd_valid_o (ibuf_rd_valid_out),
      .ibuf_rd_data_o  (ibuf_rd_data),
      .ibuf_rd_be_o    (ibuf_rd_be),
      .ibuf_rd_poison_o(ibuf_rd_poison),
      .egr_push_i      (egr_push),
      .egr_line_i      (egr_line),
      .egr_free_o      (egr_free),
      .egr_valid_o     (egr_valid),
      .egr_beat_o      (egr_beat),
      .egr_ready_i     (egr_ready),
      .egr_last_o      (egr_last),
      .egr_last_trk_o  (egr_last_trk),
      .mbuf_err_valid_i(mbuf_err_valid),
      .mbuf_err_i      (mbuf_err),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .err_lost_o      (err_lost)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  // Array rows under test
  llc_set_t        row_set     [PoolRows];
  llc_way_t        row_way     [PoolRows];
  bit              row_written [PoolRows];
  line_t           row_data    [PoolRows];
  bit              row_known   [PoolRows];
  bit              row_poison  [PoolRows];
  bit              row_locked  [PoolRows];
  longint unsigned row_touched [PoolRows];
  inj_e            row_inj     [PoolRows];
  int              row_syndrome[PoolRows];

  typedef struct {
    longint unsigned due;
    int              row;
    dbid_t           trk;
    dat_use_e        use_kind;
    inj_e            inj;
    int              syndrome;
  } rd_exp_t;

  typedef struct {
    int    row;
    dbid_t trk;
    bit    ue;
  } corr_exp_t;

  rd_exp_t         rd_exp   [        $];
  corr_exp_t       corr_exp [        $];
  bit              done_due;
  dbid_t           done_trk;
  int              done_row;
  bit              trk_busy [   NumTrk];

  // Ingress buffer
  line_t           ib_data  [IbufLines];
  line_be_t        ib_known [IbufLines];
  line_be_t        ib_be    [IbufLines];
  logic      [1:0] ib_poison[IbufLines];

  typedef struct {
    longint unsigned due;
    line_t           data;
    line_be_t        known;
    line_be_t        be;
    logic            poison;
    bit              err;
  } ib_exp_t;

  ib_exp_t     ib_exp           [        $];

  // Ingress bytes holding one flipped bit, kept over resets because the array keeps them
  line_be_t    ib_flipped       [IbufLines];
  int          ib_rd_line;
  int          ib_wr_line;
  int unsigned buf_err_expected;
  int unsigned buf_err_seen;
  int unsigned buf_ue_expected;
  int unsigned buf_ue_seen;
  int unsigned lost_seen;
  int unsigned lost_ue_seen;
  int unsigned lost_bundles;
  int unsigned egr_skipped;

  // Egress
  typedef struct {
    egr_line_t line;
    bit        next_beat;
    bit        flipped;
    bit        ue;
    bit        flip_beat;
  } egr_entry_t;

  typedef struct {
    int row;
    bit ue;
  } egr_err_t;

  egr_entry_t      egr_q            [$];
  egr_err_t        egr_err_exp      [$];
  int unsigned     egr_ce_injected;
  int unsigned     egr_ue_injected;
  int unsigned     egr_err_seen;
  int unsigned     mbuf_err_sent;
  int unsigned     mbuf_err_seen;
  int unsigned     lost_events;

  longint unsigned now;
  bit              stopping;
  int unsigned     reads_checked;
  int unsigned     ce_checked;
  int unsigned     ue_checked;
  int unsigned     poison_checked;
  int unsigned     majority_checked;
  int unsigned     corr_checked;
  int unsigned     ibuf_checked;
  int unsigned     merge_checked;
  int unsigned     egr_checked;
  int unsigned     bypass_checked;
  bit              last_due;
  dbid_t           last_due_trk;
  int unsigned     errors = 0;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED: dat: %s", message);
    $error("%s", message);
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < LineWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic beat_be_t random_be();
    beat_be_t value;
    case ($urandom_range(
        3
    ))
      0: value = '1;
      1: value = '0;
      default: value = $urandom();
    endcase
    return value;
  endfunction

  function automatic int bank_of(int row);
    return int'(row_set[row][1:0]);
  endfunction

  function automatic int address_of(int row);
    return (int'(row_set[row]) >> 2) * Cfg.LlcWays + int'(row_way[row]);
  endfunction

  // Line address that a read of the row carries, with the row's set in its set bits
  function automatic line_addr_t line_of(int row);
    return line_addr_t'({20'(row + 1), 11'(row_way[row]), row_set[row]});
  endfunction

  function automatic bit odd_weight_3(logic [7:0] value);
    return ($countones(value) % 2 == 1) && ($countones(value) >= 3);
  endfunction

  // ===========================================================================
  // Fault injection into the bank models
  // ===========================================================================

  task automatic flip(int row, int bit_index);
    int address;
    address = address_of(row);
    case (bank_of(
        row
    ))
      0: u_dut.u_arr.g_bank[0].u_ram.gen_model.u_model.flip_bit(address, bit_index);
      1: u_dut.u_arr.g_bank[1].u_ram.gen_model.u_model.flip_bit(address, bit_index);
      2: u_dut.u_arr.g_bank[2].u_ram.gen_model.u_model.flip_bit(address, bit_index);
      default: u_dut.u_arr.g_bank[3].u_ram.gen_model.u_model.flip_bit(address, bit_index);
    endcase
  endtask

  // Rows are idle here, so the flip never races an access
  always @(negedge clk) begin
    if (rst_n && run_i && !done_o && !stopping && chance(inj_pct)) begin
      int row;
      row = $urandom_range(PoolRows - 1);
      if (row_written[row] && !row_locked[row] && row_inj[row] == InjNone &&
          now >= row_touched[row] + 3) begin
        int word;
        int other;
        int first;
        int second;
        word = $urandom_range(WordsPerLine - 1);
        row_syndrome[row] = -1;
        case ($urandom_range(
            inj_kinds - 1
        ))
          0: begin
            flip(row, word * CodeWidth + $urandom_range(WordWidth - 1));
            row_inj[row] = InjDataBit;
          end
          1: begin
            first = $urandom_range(CheckWidth - 1);
            flip(row, word * CodeWidth + WordWidth + first);
            row_inj[row]      = InjCheckBit;
            row_syndrome[row] = 1 << first;
          end
          2: begin
            flip(row, PoisonBase + $urandom_range(2));
            row_inj[row]      = InjPoisonCopy;
            row_syndrome[row] = 0;
          end
          3: begin
            other = (word + 1 + $urandom_range(WordsPerLine - 2)) % WordsPerLine;
            flip(row, word * CodeWidth + $urandom_range(CodeWidth - 1));
            flip(row, other * CodeWidth + $urandom_range(CodeWidth - 1));
            row_inj[row] = InjTwoWords;
          end
          default: begin
            first  = $urandom_range(CodeWidth - 1);
            second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
            flip(row, word * CodeWidth + first);
            flip(row, word * CodeWidth + second);
            row_inj[row] = InjDouble;
          end
        endcase
      end
    end
  end

  // One bit of an enabled byte of a line that no read or write of this cycle touches, so the
  // next read of the line must report it until a write with that byte enabled replaces it
  always @(negedge clk) begin
    if (rst_n && run_i && !done_o && !stopping && ibuf_flip_pct != 0 && chance(ibuf_flip_pct)) begin
      int line;
      int byte_index;
      line       = $urandom_range(IbufLines - 1);
      byte_index = $urandom_range(2 * BeatBytes - 1);
      if (line != ib_rd_line && line != ib_wr_line && ib_be[line][byte_index] &&
          !ib_flipped[line][byte_index]) begin
        u_dut.u_buf.u_ibuf.u_ram.gen_model.u_model.flip_bit(line,
                                                      (byte_index / BeatBytes) * IbSlotWidth + (byte_index % BeatBytes) * IbByteCodeW +
            $urandom_range(
                                                      IbByteCodeW - 1));
        ib_flipped[line][byte_index] = 1'b1;
      end
    end
  end

  // Egress rows from the second stored line on are not read in this cycle
  task automatic egress_flip();
    int index;
    int row;
    int base;
    int first;
    int second;
    bit ue;
    bit beat;
    index = int'(u_dut.u_buf.u_egr.window_q) + 1;
    row   = (int'(u_dut.u_buf.u_egr.rd_ptr_q) + 1) % EgrRows;
    if (egr_q[index].flipped) return;
    ue    = chance(50);
    beat  = $urandom_range(1);
    base  = beat * EgrBeatCodeW + $urandom_range(EgrWords - 1) * CodeWidth;
    first = $urandom_range(CodeWidth - 1);
    u_dut.u_buf.u_egr.u_ram.gen_model.u_model.flip_bit(row, base + first);
    if (ue) begin
      second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      u_dut.u_buf.u_egr.u_ram.gen_model.u_model.flip_bit(row, base + second);
      egr_ue_injected++;
    end else begin
      egr_ce_injected++;
    end
    egr_q[index].flipped   = 1;
    egr_q[index].ue        = ue;
    egr_q[index].flip_beat = beat;
    egr_err_exp.push_back('{row: row, ue: ue});
    buf_err_expected++;
    buf_ue_expected += ue;
  endtask

  // Buffer errors reach the lane late or as lost-error events, so ingress errors are checked by
  // count. Egress errors leave the lane in the order of their reads.
  task automatic buffer_event();
    if (err.src != ErrSrcDat || err.addr_valid) begin
      fail($sformatf("buffer event src %0d addr_valid %0d", err.src, err.addr_valid));
    end
    case (err.syndrome)
      SyndIngress: begin
        if (err.sev != SevCorrected) fail($sformatf("ingress event sev %0d", err.sev));
      end
      SyndEgress: begin
        // An egress error that found the queue full left in a lost count
        while (egr_err_exp.size() > 1 && egr_skipped < lost_seen &&
               (int'(err.set) != egr_err_exp[0].row ||
                err.sev != (egr_err_exp[0].ue ? SevContained : SevCorrected))) begin
          void'(egr_err_exp.pop_front());
          egr_skipped++;
        end
        if (egr_err_exp.size() == 0) begin
          fail("egress event without an egress error");
        end else begin
          egr_err_t exp;
          exp = egr_err_exp.pop_front();
          if (int'(err.set) != exp.row || err.way != '0 ||
              err.sev != (exp.ue ? SevContained : SevCorrected)) begin
            fail($sformatf(
                 "egress event set %0d way %0d sev %0d, expected row %0d ue %0d",
                 err.set,
                 err.way,
                 err.sev,
                 exp.row,
                 exp.ue
                 ));
          end
          egr_err_seen++;
        end
      end
      SyndMerge: begin
        if (int'(err.set) >= MbufEntries || err.way != '0 || err.sev == SevUncontained) begin
          fail($sformatf("merge buffer event set %0d way %0d sev %0d", err.set, err.way, err.sev));
        end
        mbuf_err_seen++;
      end
      SyndLost: begin
        fail($sformatf("lost-error event on the lane, sev %0d", err.sev));
        lost_events++;
      end
      default: begin
        fail($sformatf("buffer event with syndrome %h", err.syndrome));
      end
    endcase
    buf_err_seen++;
    buf_ue_seen += (err.sev != SevCorrected);
  endtask

  // Buffer errors that found the queue full, counted past it
  always @(posedge clk) begin
    if (rst_n && run_i && !done_o && (err_lost.ce != '0 || err_lost.ue != '0)) begin
      lost_bundles++;
      lost_seen += int'(err_lost.ce) + int'(err_lost.ue);
      lost_ue_seen += int'(err_lost.ue);
      buf_err_seen += int'(err_lost.ce) + int'(err_lost.ue);
      buf_ue_seen += int'(err_lost.ue);
      if (err_lost.contained != (err_lost.ue != '0) || err_lost.uncontained) begin
        fail($sformatf(
             "lost count ce %0d ue %0d with contained %0d uncontained %0d",
             err_lost.ce,
             err_lost.ue,
             err_lost.contained,
             err_lost.uncontained
             ));
      end
    end
  end

  // Age of every buffer error from the cycle its buffer reports it to the
  // lane logic until it leaves the unit. Errors leave in report order except
  // that lost ones pass queued ones, so the oldest one not yet out is checked.
  longint unsigned reported_at [$];
  longint unsigned age_max;
  longint unsigned clock_count;

  always @(posedge clk) begin
    int out_count;
    clock_count++;
    if (!rst_n) begin
      reported_at.delete();
    end else if (run_i && !done_o) begin
      out_count = int'(err_lost.ce) + int'(err_lost.ue) + int'(err_valid && !err.addr_valid);
      repeat (out_count) begin
        if (reported_at.size() == 0) begin
          fail("buffer error left the unit before any was reported");
          break;
        end
        void'(reported_at.pop_front());
      end
      if (reported_at.size() != 0) begin
        if (clock_count - reported_at[0] > age_max) age_max = clock_count - reported_at[0];
        if (clock_count - reported_at[0] > LaneBound) begin
          fail($sformatf(
               "buffer error reported %0d cycles ago has not left the unit (limit %0d)",
               clock_count - reported_at[0],
               LaneBound
               ));
          reported_at.delete();
        end
      end
      for (int index = 0; index < 3; index++) begin
        if (u_dut.u_buf.u_err.buf_valid_i[index]) reported_at.push_back(clock_count);
      end
    end
  end

  // ===========================================================================
  // Setup
  // ===========================================================================

  initial begin
    int unsigned value;
    longint unsigned long_value;
    if ($value$plusargs("cycles=%d", long_value)) cycles = long_value;
    if ($value$plusargs("acc_pct=%d", value)) acc_pct = value;
    if ($value$plusargs("rd_share=%d", value)) rd_share = value;
    if ($value$plusargs("poison_pct=%d", value)) poison_pct = value;
    if ($value$plusargs("inj_pct=%d", value)) inj_pct = value;
    if ($value$plusargs("inj_kinds=%d", value)) inj_kinds = value;
    if ($value$plusargs("ibuf_wr_pct=%d", value)) ibuf_wr_pct = value;
    if ($value$plusargs("ibuf_rd_pct=%d", value)) ibuf_rd_pct = value;
    if ($value$plusargs("egr_pct=%d", value)) egr_pct = value;
    if ($value$plusargs("egr_ready_pct=%d", value)) egr_ready_pct = value;
    if ($value$plusargs("min_reads=%d", value)) min_reads = value;
    if ($value$plusargs("min_ce=%d", value)) min_ce = value;
    if ($value$plusargs("min_ue=%d", value)) min_ue = value;
    if ($value$plusargs("min_poison=%d", value)) min_poison = value;
    if ($value$plusargs("min_majority=%d", value)) min_majority = value;
    if ($value$plusargs("min_ibuf=%d", value)) min_ibuf = value;
    if ($value$plusargs("min_merge=%d", value)) min_merge = value;
    if ($value$plusargs("min_egr=%d", value)) min_egr = value;
    if ($value$plusargs("min_bypass=%d", value)) min_bypass = value;
    if ($value$plusargs("ibuf_flip_pct=%d", value)) ibuf_flip_pct = value;
    if ($value$plusargs("min_buf_err=%d", value)) min_buf_err = value;
    if ($value$plusargs("min_lost=%d", value)) min_lost = value;
    if ($value$plusargs("egr_flip_pct=%d", value)) egr_flip_pct = value;
    if ($value$plusargs("min_egr_err=%d", value)) min_egr_err = value;
    if ($value$plusargs("mbuf_err_pct=%d", value)) mbuf_err_pct = value;
    if ($value$plusargs("min_mbuf_err=%d", value)) min_mbuf_err = value;
    for (int line = 0; line < IbufLines; line++) ib_flipped[line] = '0;
    ib_rd_line = -1;
    ib_wr_line = -1;
    lost_seen  = 0;
    lost_ue_seen = 0;
    lost_bundles = 0;
    age_max    = 0;
    clock_count = 0;

    // Distinct rows over all four banks
    for (int row = 0; row < PoolRows; row++) begin
      bit unique_row;
      do begin
        row_set[row] = llc_set_t'($urandom_range(Cfg.LlcSets - 1));
        row_set[row][1:0] = 2'(row);
        row_way[row] = llc_way_t'($urandom_range(Cfg.LlcWays - 1));
        unique_row = 1;
        for (int other = 0; other < row; other++) begin
          if (row_set[other] == row_set[row] && row_way[other] == row_way[row]) unique_row = 0;
        end
      end while (!unique_row);
    end
  end

  // ===========================================================================
  // Pipe model and scoreboard
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid      <= 1'b0;
      acc            <= '0;
      corr_gnt       <= 1'b0;
      ibuf_wr_valid  <= 1'b0;
      ibuf_wr_idx    <= '0;
      ibuf_wr_beat   <= 1'b0;
      ibuf_wr_data   <= '0;
      ibuf_wr_be     <= '0;
      ibuf_wr_poison <= 1'b0;
      ibuf_rd_valid  <= 1'b0;
      ibuf_rd_idx    <= '0;
      egr_push       <= 1'b0;
      egr_line       <= '0;
      egr_ready      <= 1'b0;
      mbuf_err_valid <= 1'b0;
      mbuf_err       <= '0;
      done_o         <= 1'b0;
      now              = 0;
      stopping         = 0;
      done_due         = 0;
      reads_checked    = 0;
      ce_checked       = 0;
      ue_checked       = 0;
      poison_checked   = 0;
      majority_checked = 0;
      corr_checked     = 0;
      ibuf_checked     = 0;
      merge_checked    = 0;
      egr_checked      = 0;
      bypass_checked   = 0;
      last_due         = 1'b0;
      last_due_trk     = '0;
      buf_err_expected = 0;
      buf_err_seen     = 0;
      buf_ue_expected  = 0;
      buf_ue_seen      = 0;
      egr_skipped      = 0;
      egr_ce_injected  = 0;
      egr_ue_injected  = 0;
      egr_err_seen     = 0;
      lost_events      = 0;
      mbuf_err_sent    = 0;
      mbuf_err_seen    = 0;
      egr_err_exp.delete();
      rd_exp.delete();
      corr_exp.delete();
      ib_exp.delete();
      egr_q.delete();
      for (int row = 0; row < PoolRows; row++) begin
        row_written[row] = 0;
        row_known[row]   = 0;
        row_poison[row]  = 0;
        row_locked[row]  = 0;
        row_touched[row] = 0;
        row_inj[row]     = InjNone;
      end
      for (int trk = 0; trk < NumTrk; trk++) trk_busy[trk] = 0;
      // A write cut by reset may or may not have landed
      for (int line = 0; line < IbufLines; line++) begin
        ib_known[line]  = '0;
        ib_be[line]     = '0;
        ib_poison[line] = '0;
      end
    end else if (run_i && !done_o) begin
      now++;

      // -----------------------------------------------------------------------
      // Array read results
      // -----------------------------------------------------------------------

      if (rd_exp.size() != 0 && rd_exp[0].due == now) begin
        rd_exp_t exp;
        bit      exp_ce;
        bit      exp_ue;
        bit      exp_poison;
        exp        = rd_exp.pop_front();
        exp_ue     = (exp.inj == InjDouble);
        exp_ce     = (exp.inj != InjNone) && !exp_ue;
        exp_poison = row_poison[exp.row] || exp_ue;
        if (!rd_valid) begin
          fail($sformatf("no read result three cycles after the read of row %0d", exp.row));
        end else begin
          reads_checked++;
          if (rd.set != row_set[exp.row] || rd.way != row_way[exp.row] || rd.trk != exp.trk ||
              rd.use_kind != exp.use_kind) begin
            fail($sformatf(
                 "read of row %0d returned set %h way %0d trk %0d", exp.row, rd.set, rd.way, rd.trk
                 ));
          end
          if (rd.ce != exp_ce || rd.ue != exp_ue || rd.poison != exp_poison) begin
            fail($sformatf(
                 "row %0d injection %s: ce %0d ue %0d poison %0d, expected %0d %0d %0d",
                 exp.row,
                 exp.inj.name(),
                 rd.ce,
                 rd.ue,
                 rd.poison,
                 exp_ce,
                 exp_ue,
                 exp_poison
                 ));
          end
          if (row_known[exp.row] && !exp_ue && rd.data != row_data[exp.row]) begin
            fail($sformatf("row %0d data mismatch after injection %s", exp.row, exp.inj.name()));
          end
          if (exp.inj == InjPoisonCopy) majority_checked++;
          if (exp_poison) poison_checked++;

          // Error event of the same read
          if (exp_ce || exp_ue) begin
            if (!err_valid) begin
              fail($sformatf("no error event for row %0d", exp.row));
            end else begin
              if (err.src != ErrSrcDat || err.sev != (exp_ue ? SevContained : SevCorrected) ||
                  err.set != row_set[exp.row] || err.way != row_way[exp.row] || !err.addr_valid ||
                  err.addr != {line_of(
                      exp.row
                  ), 6'b0}) begin
                fail($sformatf(
                     "event for row %0d: src %0d sev %0d set %h way %0d",
                     exp.row,
                     err.src,
                     err.sev,
                     err.set,
                     err.way
                     ));
              end
              case (exp.inj)
                InjDataBit, InjTwoWords: begin
                  if (!odd_weight_3(
                          err.syndrome
                      ) && !(exp.inj == InjTwoWords && $onehot(
                          err.syndrome
                      ))) begin
                    fail($sformatf("syndrome %h for a data-bit error", err.syndrome));
                  end
                end
                InjDouble: begin
                  if (err.syndrome == 0 || $countones(err.syndrome) % 2 != 0) begin
                    fail($sformatf("syndrome %h for a double-bit error", err.syndrome));
                  end
                end
                default: begin
                  if (int'(err.syndrome) != exp.syndrome) begin
                    fail($sformatf("syndrome %h, expected %h", err.syndrome, exp.syndrome));
                  end
                end
              endcase
            end
            if (exp_ue) ue_checked++;
            else ce_checked++;
            corr_exp.push_back('{row: exp.row, trk: exp.trk, ue: exp_ue});
          end else begin
            if (err_valid) buffer_event();
            row_locked[exp.row] = 0;
            trk_busy[exp.trk]   = 0;
          end
        end
      end else begin
        if (rd_valid) fail("read result without a read");
        if (err_valid) buffer_event();
      end

      // -----------------------------------------------------------------------
      // Correction write-back
      // -----------------------------------------------------------------------

      if (corr_req != (corr_exp.size() != 0)) begin
        fail($sformatf("corr_req %0d with %0d corrections queued", corr_req, corr_exp.size()));
      end

      if (done_due) begin
        if (!corr_done || corr_done_trk != done_trk) begin
          fail($sformatf(
               "corr_done %0d trk %0d, expected trk %0d", corr_done, corr_done_trk, done_trk));
        end
        row_locked[done_row] = 0;
        trk_busy[done_trk]   = 0;
        corr_checked++;
      end else if (corr_done) begin
        fail("corr_done without a granted correction");
      end
      done_due = 0;

      if (corr_gnt) begin
        corr_exp_t entry;
        if (corr_exp.size() == 0) begin
          fail("grant with nothing queued in the model");
        end else begin
          entry                  = corr_exp.pop_front();
          done_due               = 1;
          done_trk               = entry.trk;
          done_row               = entry.row;
          row_inj[entry.row]     = InjNone;
          row_touched[entry.row] = now;
          if (entry.ue) begin
            row_poison[entry.row] = 1;
            row_known[entry.row]  = 0;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Ingress buffer results
      // -----------------------------------------------------------------------

      if (ib_exp.size() != 0 && ib_exp[0].due == now) begin
        ib_exp_t exp;
        exp = ib_exp.pop_front();
        if (!ibuf_rd_valid_out) begin
          fail("ingress read data missing two cycles after its read");
        end else begin
          ibuf_checked++;
          for (int byte_index = 0; byte_index < 2 * BeatBytes; byte_index++) begin
            if (exp.known[byte_index] &&
                ibuf_rd_data[8*byte_index+:8] != exp.data[8*byte_index+:8]) begin
              fail($sformatf("ingress byte %0d mismatch", byte_index));
              break;
            end
          end
          if (ibuf_rd_be != exp.be || ibuf_rd_poison != exp.poison) begin
            fail($sformatf(
                 "ingress be %h poison %0d, expected %h %0d",
                 ibuf_rd_be,
                 ibuf_rd_poison,
                 exp.be,
                 exp.poison
                 ));
          end
          if (exp.be != '0 && exp.be != '1) merge_checked++;
          if (exp.err) buf_err_expected++;
        end
      end else if (ibuf_rd_valid_out) begin
        fail("ingress read data without a read");
      end

      // -----------------------------------------------------------------------
      // Egress beats
      // -----------------------------------------------------------------------

      if (egr_free != 4'(EgrDepth - egr_q.size())) begin
        fail($sformatf("egr_free %0d with %0d lines stored", egr_free, egr_q.size()));
      end
      if (!stopping && egr_flip_pct != 0 && u_dut.u_buf.u_egr.stored_q >= 2 && chance(egr_flip_pct)) begin
        egress_flip();
      end
      if (egr_push) begin
        if (egr_q.size() == 0 && egr_ready) bypass_checked++;
        egr_q.push_back('{line: egr_line, next_beat: 0, flipped: 0, ue: 0, flip_beat: 0});
      end
      // The last beat of a line is reported in the cycle after it
      if (egr_last != last_due || (last_due && egr_last_trk != last_due_trk)) begin
        fail($sformatf(
             "egress last %0d trk %0d, expected %0d trk %0d",
             egr_last,
             egr_last_trk,
             last_due,
             last_due_trk
             ));
      end
      last_due = 1'b0;

      if (egr_ready && egr_q.size() != 0) begin
        egr_line_t line;
        dat_flit_t exp;
        bit        index;
        line       = egr_q[0].line;
        index      = line.one_beat ? line.hdr.beat : egr_q[0].next_beat;
        exp        = line.hdr;
        exp.beat   = index;
        exp.last   = line.one_beat || index;
        exp.poison = index ? line.poison_hi : line.poison_lo;
        exp.data   = line.data[index*BeatWidth+:BeatWidth];

        // A double flip poisons its beat, whose data is then not checked
        if (egr_q[0].flipped && egr_q[0].ue && egr_q[0].flip_beat == index) begin
          exp.poison = 1'b1;
          exp.data   = egr_beat.data;
        end
        if (!egr_valid) begin
          fail("egress beat held back while ready");
        end else begin
          egr_checked++;
          if (egr_beat != exp) begin
            fail($sformatf("egress beat %0d of trk %0d differs", index, line.hdr.dbid));
          end
          last_due     = exp.last;
          last_due_trk = line.hdr.dbid;
        end
        if (exp.last) void'(egr_q.pop_front());
        else egr_q[0].next_beat = 1;
      end else if (egr_valid) begin
        fail("egress beat sent without ready or data");
      end

      // -----------------------------------------------------------------------
      // Inputs of the next cycle
      // -----------------------------------------------------------------------

      stopping = (now >= cycles);

      // Array: slot B (even cycles) goes to a queued correction first
      acc_valid <= 1'b0;
      corr_gnt  <= 1'b0;
      if ((now % 2 == 0) && corr_exp.size() != 0) begin
        corr_gnt <= 1'b1;
      end else if (!stopping && chance(acc_pct)) begin
        int       row;
        dat_acc_t next;
        row = $urandom_range(PoolRows - 1);
        if (!row_locked[row]) begin
          next             = '0;
          next.set         = row_set[row];
          next.way         = row_way[row];
          next.use_kind    = dat_use_e'($urandom_range(3));
          row_touched[row] = now;
          if (row_written[row] && chance(rd_share)) begin
            int trk;
            trk = $urandom_range(NumTrk - 1);
            while (trk_busy[trk]) trk = (trk + 1) % NumTrk;
            trk_busy[trk]   = 1;
            row_locked[row] = 1;
            next.trk        = dbid_t'(trk);
            next.line       = line_of(row);
            rd_exp.push_back('{due: now + 4, row: row, trk: dbid_t'(trk),
                             use_kind: next.use_kind, inj: row_inj[row],
                             syndrome: row_syndrome[row]});
          end else begin
            next.write       = 1'b1;
            next.trk         = dbid_t'($urandom_range(NumTrk - 1));
            next.poison      = chance(poison_pct);
            next.data        = random_line();
            row_written[row] = 1;
            row_known[row]   = 1;
            row_data[row]    = next.data;
            row_poison[row]  = next.poison;
            row_inj[row]     = InjNone;
          end
          acc_valid <= 1'b1;
          acc       <= next;
        end
      end

      // Ingress read sees the line as it was before a write in the same cycle
      ibuf_rd_valid <= 1'b0;
      ib_rd_line = -1;
      ib_wr_line = -1;
      if (!stopping && chance(ibuf_rd_pct)) begin
        int line;
        line = $urandom_range(IbufLines - 1);
        ib_exp.push_back('{due: now + 3, data: ib_data[line], known: ib_known[line],
                         be: ib_be[line], poison: |ib_poison[line],
                         err: (ib_flipped[line] & ib_be[line]) != '0});
        ib_rd_line = line;
        ibuf_rd_valid <= 1'b1;
        ibuf_rd_idx   <= dbid_t'(line);
      end

      ibuf_wr_valid <= 1'b0;
      if (!stopping && chance(ibuf_wr_pct)) begin
        int       line;
        bit       beat;
        beat_t    data;
        beat_be_t be;
        bit       poison;
        line   = $urandom_range(IbufLines - 1);
        beat   = $urandom_range(1);
        data   = beat_t'(random_line());
        be     = random_be();
        poison = chance(poison_pct);
        for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
          if (be[byte_index]) begin
            ib_data[line][(beat*BeatBytes+byte_index)*8+:8] = data[byte_index*8+:8];
            ib_known[line][beat*BeatBytes+byte_index]       = 1'b1;
            ib_flipped[line][beat*BeatBytes+byte_index]     = 1'b0;
          end
        end
        ib_be[line][beat*BeatBytes+:BeatBytes] = be;
        ib_poison[line][beat] = poison;
        if (!beat) begin
          ib_be[line][BeatBytes+:BeatBytes] = '0;
          ib_poison[line][1] = 1'b0;
        end
        ib_wr_line = line;
        ibuf_wr_valid  <= 1'b1;
        ibuf_wr_idx    <= dbid_t'(line);
        ibuf_wr_beat   <= beat;
        ibuf_wr_data   <= data;
        ibuf_wr_be     <= be;
        ibuf_wr_poison <= poison;
      end

      // Egress line, only into free space
      egr_push <= 1'b0;
      if (!stopping && egr_q.size() < EgrDepth && chance(egr_pct)) begin
        egr_line_t line;
        line           = '0;
        line.hdr.op    = DatCompData;
        line.hdr.src   = node_id_t'(NodeSliceBase + $urandom_range(7));
        line.hdr.tgt   = node_id_t'($urandom_range(15));
        line.hdr.txn   = txn_id_t'($urandom());
        line.hdr.dbid  = dbid_t'($urandom_range(NumTrk - 1));
        line.hdr.state = StE;
        line.hdr.beat  = $urandom_range(1);
        line.hdr.be    = '1;
        line.one_beat  = chance(20);
        line.poison_lo = chance(poison_pct);
        line.poison_hi = chance(poison_pct);
        line.data      = random_line();
        egr_push <= 1'b1;
        egr_line <= line;
      end
      egr_ready <= chance(egr_ready_pct);

      // -----------------------------------------------------------------------
      // Merge buffer events
      // -----------------------------------------------------------------------

      // The merge buffer is not in this bench, so its row errors are driven as
      // events and checked by count with the other buffers' events
      mbuf_err_valid <= 1'b0;
      if (!stopping && mbuf_err_pct != 0 && chance(mbuf_err_pct)) begin
        err_evt_t event_out;
        event_out          = '0;
        event_out.src      = ErrSrcDat;
        event_out.sev      = chance(50) ? SevContained : SevCorrected;
        event_out.set      = err_set_t'($urandom_range(MbufEntries - 1));
        event_out.syndrome = SyndMerge;
        mbuf_err_valid <= 1'b1;
        mbuf_err       <= event_out;
        mbuf_err_sent++;
        buf_err_expected++;
        buf_ue_expected += (event_out.sev != SevCorrected);
      end

      // -----------------------------------------------------------------------
      // Drain and final checks
      // -----------------------------------------------------------------------

      if (stopping && !acc_valid && rd_exp.size() == 0 && corr_exp.size() == 0 && !done_due &&
          !corr_gnt && ib_exp.size() == 0 && egr_q.size() == 0 && !egr_push && !mbuf_err_valid &&
          buf_err_seen >= buf_err_expected) begin
        if (reads_checked < min_reads) fail($sformatf("only %0d reads", reads_checked));
        if (ce_checked < min_ce) fail($sformatf("only %0d corrected reads", ce_checked));
        if (ue_checked < min_ue) fail($sformatf("only %0d uncorrectable reads", ue_checked));
        if (poison_checked < min_poison) fail($sformatf("only %0d poisoned reads", poison_checked));
        if (majority_checked < min_majority) fail("too few poison-copy flips");
        if (corr_checked != ce_checked + ue_checked) fail("write-backs and errors differ");
        if (ibuf_checked < min_ibuf) fail($sformatf("only %0d ingress reads", ibuf_checked));
        if (merge_checked < min_merge) fail($sformatf("only %0d partial lines", merge_checked));
        if (egr_checked < min_egr) fail($sformatf("only %0d egress beats", egr_checked));
        if (bypass_checked < min_bypass) fail($sformatf("only %0d bypasses", bypass_checked));
        if (buf_err_seen != buf_err_expected) begin
          fail($sformatf(
               "%0d buffer error events for %0d buffer errors", buf_err_seen, buf_err_expected));
        end
        if (buf_err_expected < min_buf_err) begin
          fail($sformatf("only %0d buffer errors", buf_err_expected));
        end
        if (buf_ue_seen != buf_ue_expected) begin
          fail($sformatf(
               "%0d uncorrected buffer errors counted for %0d", buf_ue_seen, buf_ue_expected));
        end
        if (lost_seen < min_lost) fail($sformatf("only %0d errors met a full queue", lost_seen));
        if (lost_seen != 0 && lost_bundles == 0) fail("lost errors without a lost count");
        if (egr_err_exp.size() > lost_seen) begin
          fail($sformatf("%0d egress errors not logged", egr_err_exp.size()));
        end
        if (egr_err_seen + egr_skipped + egr_err_exp.size() != egr_ce_injected + egr_ue_injected ||
            (egr_skipped + egr_err_exp.size() != 0 && lost_seen == 0)) begin
          fail($sformatf(
               "%0d egress events for %0d egress errors",
               egr_err_seen,
               egr_ce_injected + egr_ue_injected
               ));
        end
        if (mbuf_err_sent < min_mbuf_err) begin
          fail($sformatf("only %0d merge buffer events sent", mbuf_err_sent));
        end
        if (mbuf_err_sent != 0 && mbuf_err_seen == 0) fail("no merge buffer event logged");
        if (egr_ce_injected < min_egr_err || egr_ue_injected < min_egr_err) begin
          fail($sformatf(
               "only %0d single and %0d double egress flips", egr_ce_injected, egr_ue_injected));
        end
        $display(
            "dat: %0d reads, %0d ce, %0d ue, %0d poisoned, %0d ingress, %0d egress, %0d bypass, %0d buffer errors (%0d uncorrected), %0d lost (%0d uncorrected) in %0d counts, oldest unlogged buffer error %0d cycles, %0d egress errors, %0d of %0d merge buffer events",
            reads_checked, ce_checked, ue_checked, poison_checked, ibuf_checked, egr_checked,
            bypass_checked, buf_err_seen, buf_ue_seen, lost_seen, lost_ue_seen, lost_bundles,
            age_max, egr_err_seen, mbuf_err_seen, mbuf_err_sent);
        done_o <= 1'b1;
      end else if (now > cycles + DrainMax) begin
        fail($sformatf(
             "did not drain, %0d of %0d buffer error events seen",
             buf_err_seen,
             buf_err_expected
             ));
        done_o <= 1'b1;
      end
    end
  end

endmodule
