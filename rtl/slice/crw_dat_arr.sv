// =============================================================================
// crw_dat_arr.sv : LLC data banks, row codecs and corrections
// =============================================================================

module crw_dat_arr
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic     clk,
    input  logic     rst_n,
    // array access, one per cycle
    input  logic     acc_valid_i,
    input  dat_acc_t acc_i,
    // read result
    output logic     rd_valid_o,
    output dat_rd_t  rd_o,
    // correction write-back
    output logic     corr_req_o,
    input  logic     corr_gnt_i,
    output logic     corr_done_o,
    output dbid_t    corr_done_trk_o,
    // array error event
    output logic     err_valid_o,
    output err_evt_t err_o
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned SetWidth = $clog2(Cfg.LlcSets);
  localparam int unsigned WayWidth = $clog2(Cfg.LlcWays);
  localparam int unsigned BankRows = Cfg.LlcSets / NumBanks * Cfg.LlcWays;
  localparam int unsigned RowAddrWidth = $clog2(BankRows);
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(WordWidth);
  localparam int unsigned CodeWidth = WordWidth + CheckWidth;
  localparam int unsigned PoisonCopies = 3;
  localparam int unsigned RowWidth = WordsPerLine * CodeWidth + PoisonCopies;

  // The pipe must grant a queued correction in the next slot-B cycle. Three
  // entries then cover the reads already in flight, and one is spare.
  localparam int unsigned CorrDepth = 4;
  localparam int unsigned CorrCountW = $clog2(CorrDepth + 1);

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowAddrWidth-1:0] row_addr_t;
  typedef logic [RowWidth-1:0] row_t;

  // Location of a queued correction write-back
  typedef struct packed {
    llc_set_t set;
    llc_way_t way;
    dbid_t    trk;
  } corr_loc_t;

  // Read in flight through the array
  typedef struct packed {
    llc_set_t   set;
    llc_way_t   way;
    dbid_t      trk;
    dat_use_e   use_kind;
    line_addr_t line;
  } rd_meta_t;

  // ===========================================================================
  // Array port
  // ===========================================================================

  corr_loc_t                  corr_head;
  row_t                       corr_head_row;
  logic                       corr_full;
  logic                       corr_empty;
  logic      [CorrCountW-1:0] corr_count;
  logic                       corr_push;
  corr_loc_t                  corr_push_loc;
  row_t                       corr_push_row;

  logic                       op_valid;
  logic                       op_write;
  /* verilator lint_off UNUSEDSIGNAL */  // reduced builds use the low bits
  llc_set_t                   op_set;
  llc_way_t                   op_way;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_t                      op_bank;
  row_addr_t                  op_row;
  row_t                       acc_code;
  row_t                       op_code;
  row_t                       bank_rdata    [NumBanks];

  // A granted correction owns the port, since the pipe leaves the slot empty
  assign op_valid = acc_valid_i || corr_gnt_i;
  assign op_write = acc_i.write || corr_gnt_i;
  assign op_set   = corr_gnt_i ? corr_head.set : acc_i.set;
  assign op_way   = corr_gnt_i ? corr_head.way : acc_i.way;
  assign op_bank  = op_set[BankWidth-1:0];
  assign op_row   = {op_set[SetWidth-1:BankWidth], op_way[WayWidth-1:0]};

  crw_dat_row_enc u_enc (
      .data_i  (acc_i.data),
      .poison_i(acc_i.poison),
      .row_o   (acc_code)
  );

  assign op_code = corr_gnt_i ? corr_head_row : acc_code;

  // Banks by set[1:0]. The banks leave out their own output registers and
  // share the one after the bank mux, so a read still takes two cycles.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    crw_ram_sp #(
        .Depth    (BankRows),
        .Width    (RowWidth),
        .OutputReg(1'b0)
    ) u_ram (
        .clk    (clk),
        .req_i  (op_valid && (op_bank == bank_t'(bank))),
        .we_i   (op_write),
        .addr_i (op_row),
        .wdata_i(op_code),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  logic     [           1:0] rd_valid_q;
  rd_meta_t                  rd_meta_q    [2];
  logic     [  NumBanks-1:0] rd_bank_q;
  row_t                      bank_row;
  row_t                      rd_row_q;
  line_t                     dec_data;
  logic                      dec_poison;
  logic                      dec_ce;
  logic                      dec_ue;
  logic     [CheckWidth-1:0] dec_syndrome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], acc_valid_i && !acc_i.write};
    end
  end

  always_ff @(posedge clk) begin
    rd_meta_q[0] <= '{
        set: acc_i.set,
        way: acc_i.way,
        trk: acc_i.trk,
        use_kind: acc_i.use_kind,
        line: acc_i.line
    };
    rd_meta_q[1] <= rd_meta_q[0];
    rd_bank_q <= NumBanks'(1) << acc_i.set[BankWidth-1:0];
    rd_row_q <= bank_row;
  end

  // Bank mux on a one-hot select, like the row mux inside each bank
  always_comb begin
    bank_row = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_row |= bank_rdata[bank] & {RowWidth{rd_bank_q[bank]}};
    end
  end

  crw_dat_row_dec u_dec (
      .row_i     (rd_row_q),
      .data_o    (dec_data),
      .poison_o  (dec_poison),
      .ce_o      (dec_ce),
      .ue_o      (dec_ue),
      .syndrome_o(dec_syndrome)
  );

  // Corrected result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_o <= 1'b0;
    end else begin
      rd_valid_o <= rd_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    rd_o.set      <= rd_meta_q[1].set;
    rd_o.way      <= rd_meta_q[1].way;
    rd_o.trk      <= rd_meta_q[1].trk;
    rd_o.use_kind <= rd_meta_q[1].use_kind;
    rd_o.poison   <= dec_poison || dec_ue;
    rd_o.ce       <= dec_ce;
    rd_o.ue       <= dec_ue;
    rd_o.data     <= dec_data;
  end

  // ===========================================================================
  // Correction write-back
  // ===========================================================================

  // An uncorrectable line goes back poisoned, so its next read logs nothing.
  assign corr_push = rd_valid_q[1] && (dec_ce || dec_ue);
  assign corr_push_loc = '{set: rd_meta_q[1].set, way: rd_meta_q[1].way, trk: rd_meta_q[1].trk};

  crw_dat_row_enc u_corr_enc (
      .data_i  (dec_data),
      .poison_i(dec_poison || dec_ue),
      .row_o   (corr_push_row)
  );

  crw_dat_corr #(
      .loc_t   (corr_loc_t),
      .RowWidth(RowWidth),
      .Depth   (CorrDepth)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (corr_push),
      .push_loc_i(corr_push_loc),
      .push_row_i(corr_push_row),
      .full_o    (corr_full),
      .empty_o   (corr_empty),
      .count_o   (corr_count),
      .pop_i     (corr_gnt_i),
      .head_loc_o(corr_head),
      .head_row_o(corr_head_row)
  );

  assign corr_req_o = !corr_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_done_o     <= 1'b0;
      corr_done_trk_o <= '0;
    end else begin
      corr_done_o <= corr_gnt_i;
      if (corr_gnt_i) begin
        corr_done_trk_o <= corr_head.trk;
      end
    end
  end

  // ===========================================================================
  // Error event
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= rd_valid_q[1] && (dec_ce || dec_ue);
    end
  end

  always_ff @(posedge clk) begin
    err_o.src        <= ErrSrcDat;
    err_o.sev        <= dec_ue ? SevContained : SevCorrected;
    err_o.addr_valid <= 1'b1;
    err_o.addr       <= {rd_meta_q[1].line, LineOffWidth'(0)};
    err_o.set        <= err_set_t'(rd_meta_q[1].set);
    err_o.way        <= rd_meta_q[1].way;
    err_o.syndrome   <= 8'(dec_syndrome);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A correction is written after the line was read, so a write to that way
  // in between is lost under the stale corrected data. Set and way of every
  // queued correction, in queue order, and of the last write are kept here.
  typedef struct packed {
    logic                valid;
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
  } loc_t;

  loc_t                  queued_q       [CorrDepth];
  loc_t                  last_wr_q;
  loc_t                  this_wr;
  loc_t                  push_loc;
  logic [CorrCountW-1:0] tail;
  logic [ CorrDepth-1:0] wr_hits_queued;

  assign this_wr = '{
          valid: acc_valid_i && acc_i.write,
          set: acc_i.set[SetWidth-1:0],
          way: acc_i.way[WayWidth-1:0]
      };
  assign push_loc = '{
          valid: corr_push,
          set: rd_meta_q[1].set[SetWidth-1:0],
          way: rd_meta_q[1].way[WayWidth-1:0]
      };
  assign tail = corr_count - CorrCountW'(corr_gnt_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q  <= '{default: '0};
      last_wr_q <= '0;
    end else begin
      for (int slot = 0; slot < CorrDepth; slot++) begin
        if (corr_push && (tail == CorrCountW'(slot))) begin
          queued_q[slot] <= push_loc;
        end else if (corr_gnt_i) begin
          queued_q[slot] <= (slot + 1 < CorrDepth) ? queued_q[slot+1] : '0;
        end
      end
      last_wr_q <= this_wr;
    end
  end

  always_comb begin
    for (int slot = 0; slot < CorrDepth; slot++) begin
      wr_hits_queued[slot] = queued_q[slot].valid && this_wr.valid &&
          (queued_q[slot].set == this_wr.set) && (queued_q[slot].way == this_wr.way);
    end
  end

  a_no_write_under_correction :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hits_queued == '0);
  a_no_write_before_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_push |-> !((this_wr == push_loc) || (last_wr_q == push_loc)));
  a_corr_queue_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_gnt_i |-> queued_q[0].valid &&
      queued_q[0].set == corr_head.set[SetWidth-1:0] && queued_q[0].way == corr_head.way[WayWidth-1:0]);
  a_one_op_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_valid_i && corr_gnt_i));
  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) corr_gnt_i |-> corr_req_o);
  a_corr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) corr_push |-> !corr_full || corr_gnt_i);

endmodule
