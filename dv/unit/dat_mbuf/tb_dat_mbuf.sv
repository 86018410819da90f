// =============================================================================
// tb_dat_mbuf.sv : Merge buffer bench with row flips
// =============================================================================

module tb_dat_mbuf;

  import crw_pkg::*;

  // Row layouts of the files: WriteData words of 80 bits (64 data, 8 enables,
  // 8 check), line words of 72 bits (64 data, 8 check)
  localparam int unsigned Entries = 4;
  localparam int unsigned WriteCodeW = 80;
  localparam int unsigned LineCodeW = 72;
  localparam logic [7:0] SyndMerge = 8'hC0;
  localparam int unsigned StepLimit = 200;

  typedef enum int {
    FlipNone,
    FlipWdata,
    FlipOld,
    FlipResult
  } flip_e;

  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle;
  int unsigned     errors;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic      free;
  logic      alloc;
  dbid_t     alloc_trk;
  req_flit_t alloc_req;
  dbid_vec_t release_vec;
  logic      wr_valid;
  dbid_t     wr_idx;
  logic      wr_beat;
  beat_t     wr_data;
  beat_be_t  wr_be;
  logic      wr_claim;
  logic      egr_push;
  egr_line_t egr_line;
  logic      egr_claim;
  logic      rd_valid;
  dbid_t     rd_idx;
  logic      rd_pass;
  logic      rd_valid_out;
  line_t     rd_data;
  line_be_t  rd_be;
  logic      rd_poison;
  logic      push;
  dbid_t     push_trk;
  egr_line_t push_line;
  logic      done_valid;
  dbid_t     done_trk;
  logic      err_valid;
  err_evt_t  err;
  logic      ibuf_valid;
  line_t     ibuf_data;

  crw_dat_mbuf #(
      .Cfg(CrwCfgFull)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id_i    ('0),
      .free_o        (free),
      .alloc_i       (alloc),
      .alloc_trk_i   (alloc_trk),
      .alloc_req_i   (alloc_req),
      .alloc_poison_i(1'b0),
      .release_i     (release_vec),
      .wr_valid_i    (wr_valid),
      .wr_wdata_i    (1'b1),
      .wr_idx_i      (wr_idx),
      .wr_beat_i     (wr_beat),
      .wr_data_i     (wr_data),
      .wr_be_i       (wr_be),
      .wr_poison_i   (1'b0),
      .wr_claim_o    (wr_claim),
      .egr_push_i    (egr_push),
      .egr_line_i    (egr_line),
      .egr_claim_o   (egr_claim),
      .rd_valid_i    (rd_valid),
      .rd_idx_i      (rd_idx),
      .rd_pass_o     (rd_pass),
      .ibuf_valid_i  (ibuf_valid),
      .ibuf_data_i   (ibuf_data),
      .ibuf_be_i     ('0),
      .ibuf_poison_i (1'b0),
      .fetch_poison_i(1'b0),
      .rd_valid_o    (rd_valid_out),
      .rd_data_o     (rd_data),
      .rd_be_o       (rd_be),
      .rd_poison_o   (rd_poison),
      .push_i        (push),
      .push_trk_i    (push_trk),
      .push_line_o   (push_line),
      .done_valid_o  (done_valid),
      .done_trk_o    (done_trk),
      .err_valid_o   (err_valid),
      .err_o         (err)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Ingress buffer
  // ===========================================================================

  // A read that passes to the ingress line returns its line two cycles later
  line_t ibuf_lines[dbid_t];
  logic ibuf_rd_q[2];
  dbid_t ibuf_idx_q[2];

  always @(posedge clk) begin
    ibuf_rd_q[0]  <= rst_n && rd_valid && rd_pass;
    ibuf_idx_q[0] <= rd_idx;
    ibuf_rd_q[1]  <= ibuf_rd_q[0];
    ibuf_idx_q[1] <= ibuf_idx_q[0];
  end

  assign ibuf_valid = ibuf_rd_q[1];
  assign ibuf_data  = ibuf_lines.exists(ibuf_idx_q[1]) ? ibuf_lines[ibuf_idx_q[1]] : '0;

  // ===========================================================================
  // Row flips
  // ===========================================================================

  // A single flip at a random bit of a word, or two flips in that word
  task automatic flip_row(flip_e where, int unsigned row, bit twice, int unsigned word);
    int unsigned width;
    int unsigned first;
    int unsigned second;
    width  = (where == FlipWdata) ? WriteCodeW : LineCodeW;
    first  = $urandom_range(width - 1);
    second = (first + 1 + $urandom_range(width - 2)) % width;
    if (where == FlipWdata) begin
      u_dut.g_wram[0].u_wram.gen_model.u_model.flip_bit(2'(row), 9'(word * width + first));
      if (twice)
        u_dut.g_wram[0].u_wram.gen_model.u_model.flip_bit(2'(row), 9'(word * width + second));
    end else begin
      u_dut.u_lram.gen_model.u_model.flip_bit(2'(row), 10'(word * width + first));
      if (twice) u_dut.u_lram.gen_model.u_model.flip_bit(2'(row), 10'(word * width + second));
    end
  endtask

  // Events are collected as they leave
  err_evt_t events[$];

  always @(posedge clk) begin
    if (rst_n && err_valid) events.push_back(err);
  end

  // ===========================================================================
  // One operation
  // ===========================================================================

  int unsigned ops_done;
  int unsigned flips_done;
  int unsigned poisoned_seen;

  task automatic idle_inputs();
    alloc       <= 1'b0;
    release_vec <= '0;
    wr_valid    <= 1'b0;
    egr_push    <= 1'b0;
    rd_valid    <= 1'b0;
    push        <= 1'b0;
  endtask

  // Inputs change at the falling edge and outputs are checked there
  task automatic wait_done(dbid_t trk, string what);
    int unsigned guard;
    guard = 0;
    while (!(done_valid && done_trk == trk) && guard < StepLimit) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= StepLimit) fail($sformatf("%s: no merge done", what));
  endtask

  // The operation takes the lowest free entry, which the dummies in front of
  // it move. The flip goes into beat 0 of the WriteData after its write, into
  // the old line before the operation reads it, or into the result before the
  // placement read.
  task automatic run_op(bit merge, int unsigned dummies, flip_e where, bit twice);
    dbid_t              trk;
    atom_op_e           op;
    logic               dw;
    logic        [ 5:0] offset;
    line_t              old_line;
    line_t              wdata;
    line_be_t           be;
    line_t              result;
    logic        [63:0] old_value;
    logic        [63:0] operand;
    logic        [63:0] sum;
    int unsigned        row;
    bit                 poison;
    bit                 reply_poison;
    dbid_vec_t          released;
    string              what;

    trk    = dbid_t'(8 + dummies + 4 * ($urandom_range(7)));
    op     = ($urandom_range(1) == 0) ? AtomAdd : AtomXor;
    dw     = $urandom_range(1);
    offset = dw ? 6'(8 * $urandom_range(7)) : 6'(4 * $urandom_range(15));
    for (int part = 0; part < 16; part++) begin
      old_line[32*part+:32] = $urandom();
      wdata[32*part+:32]    = $urandom();
    end
    be = merge ? {$urandom(), $urandom()} : '0;
    row = dummies;
    what = $sformatf("%s entry %0d flip %0d x%0d", merge ? "merge" : "atomic", row, where,
                     twice ? 2 : 1);

    // Dummies hold the lower entries
    for (int dummy = 0; dummy < dummies; dummy++) begin
      alloc     <= 1'b1;
      alloc_trk <= dbid_t'(dummy);
      alloc_req <= '0;
      @(negedge clk);
    end

    #1;
    if (!free) fail($sformatf("%s: no free entry", what));
    alloc               <= 1'b1;
    alloc_trk           <= trk;
    alloc_req           <= '0;
    alloc_req.op        <= merge ? ReqWriteUniquePtl : ReqAtomic;
    alloc_req.atom_op   <= op;
    alloc_req.atom_dw   <= dw;
    alloc_req.addr[5:0] <= offset;
    alloc_req.src       <= node_id_t'(3);
    alloc_req.txn       <= txn_id_t'(trk);
    @(negedge clk);
    alloc <= 1'b0;

    // WriteData, both beats for a merge and beat 0 for an atomic
    for (int beat = 0; beat < (merge ? 2 : 1); beat++) begin
      wr_valid <= 1'b1;
      wr_idx   <= trk;
      wr_beat  <= 1'(beat);
      wr_data  <= wdata[BeatWidth*beat+:BeatWidth];
      wr_be    <= be[BeatBytes*beat+:BeatBytes];
      #1;
      if (!wr_claim) fail($sformatf("%s: WriteData beat %0d not claimed", what, beat));
      @(negedge clk);
    end
    wr_valid <= 1'b0;
    if (where == FlipWdata) flip_row(FlipWdata, row, twice, $urandom_range(3));

    // Old line as an egress claim. The entry issues in the cycle after the
    // line is written, so the flip is made before that read.
    egr_push          <= 1'b1;
    egr_line          <= '0;
    egr_line.hdr.op   <= DatCompData;
    egr_line.hdr.dbid <= trk;
    egr_line.data     <= old_line;
    #1;
    if (!egr_claim) fail($sformatf("%s: old line not claimed", what));
    @(negedge clk);
    egr_push <= 1'b0;
    if (where == FlipOld) flip_row(FlipOld, row, twice, $urandom_range(7));

    // The result is written in the cycle that reports done
    wait_done(trk, what);
    @(negedge clk);
    if (where == FlipResult) flip_row(FlipResult, row, twice, $urandom_range(7));

    // Reference
    if (merge) begin
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        result[8*byte_index+:8] = be[byte_index] ? wdata[8*byte_index+:8] :
            old_line[8*byte_index+:8];
      end
      old_value = '0;
    end else begin
      old_value = old_line[8*offset+:64];
      operand   = wdata[63:0];
      if (!dw) begin
        old_value = {32'b0, old_value[31:0]};
        operand   = {32'b0, operand[31:0]};
      end
      sum    = (op == AtomAdd) ? old_value + operand : old_value ^ operand;
      result = old_line;
      if (dw) result[8*offset+:64] = sum;
      else result[8*offset+:32] = sum[31:0];
    end
    poison       = twice && (where != FlipNone);
    reply_poison = poison && (where != FlipResult);

    // Placement read, answered two cycles later
    rd_valid <= 1'b1;
    rd_idx   <= trk;
    #1;
    if (rd_pass) fail($sformatf("%s: placement read passed to the ingress line", what));
    @(negedge clk);
    rd_valid <= 1'b0;
    @(negedge clk);
    if (!rd_valid_out) begin
      fail($sformatf("%s: no result two cycles after the placement read", what));
    end else begin
      if (rd_poison != poison) fail($sformatf("%s: result poison %0d", what, rd_poison));
      if (!poison && rd_data != result) begin
        fail($sformatf("%s: result %h, expected %h", what, rd_data, result));
      end
      if (rd_poison) poisoned_seen++;
    end

    // CompData of an atomic, whose value is held apart from the line file
    if (!merge) begin
      push     <= 1'b1;
      push_trk <= trk;
      #1;
      if ((push_line.poison_lo || push_line.poison_hi) != reply_poison) begin
        fail($sformatf("%s: CompData poison %b", what, {push_line.poison_hi, push_line.poison_lo}));
      end
      if (!reply_poison && push_line.data[63:0] != old_value) begin
        fail($sformatf("%s: CompData %h, expected %h", what, push_line.data[63:0], old_value));
      end
      @(negedge clk);
      push <= 1'b0;
    end

    // Events of this operation
    repeat (4) @(negedge clk);
    if (where == FlipNone) begin
      if (events.size() != 0) fail($sformatf("%s: %0d events without a flip", what, events.size()));
    end else if (events.size() != 1) begin
      fail($sformatf("%s: %0d events, expected 1", what, events.size()));
    end else begin
      if (events[0].src != ErrSrcDat || events[0].addr_valid || events[0].syndrome != SyndMerge ||
          int'(events[0].set) != row || events[0].way != '0 ||
          events[0].sev != (twice ? SevContained : SevCorrected)) begin
        fail($sformatf(
             "%s: event src %0d sev %0d set %0d syndrome %h",
             what,
             events[0].src,
             events[0].sev,
             events[0].set,
             events[0].syndrome
             ));
      end
      flips_done++;
    end
    events.delete();

    // Release the operation and its dummies
    released      = '0;
    released[trk] = 1'b1;
    for (int dummy = 0; dummy < dummies; dummy++) released[dummy] = 1'b1;
    release_vec <= released;
    @(negedge clk);
    release_vec <= '0;
    @(negedge clk);
    ops_done++;
  endtask

  // ===========================================================================
  // Old lines that meet
  // ===========================================================================

  // A meeting is an ingress old line in the cycle of an egress claim
  int unsigned meetings;
  int unsigned meetings_back_to_back;
  int unsigned stall_cycles;
  logic        met_q;
  dbid_vec_t   done_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      met_q <= 1'b0;
    end else begin
      met_q <= u_dut.ibuf_old && u_dut.egr_claim_o;
      if (u_dut.ibuf_old && u_dut.egr_claim_o) begin
        meetings++;
        if (met_q) meetings_back_to_back++;
      end
      if (done_valid) done_seen[done_trk] = 1'b1;
    end
  end

  // Schedules by cycle: the entry whose ingress line is read and the entry
  // whose old line is claimed from the egress, or -1. An ingress read returns
  // its line two cycles later.
  typedef int schedule_t[6];

  // Two meetings in consecutive cycles
  localparam schedule_t ReadBackToBack = '{1, 3, -1, -1, -1, -1};
  localparam schedule_t ClaimBackToBack = '{-1, -1, 0, 2, -1, -1};
  // A meeting, an ingress line behind the held one, then a claim
  localparam schedule_t ReadChain = '{1, 2, -1, -1, -1, -1};
  localparam schedule_t ClaimChain = '{-1, -1, 0, -1, 3, -1};
  // One meeting with two entries free, which must not be given out
  localparam schedule_t ReadStall = '{1, -1, -1, -1, -1, -1};
  localparam schedule_t ClaimStall = '{-1, -1, 0, -1, -1, -1};

  task automatic run_meet(int unsigned count, schedule_t reads, schedule_t claims, string name);
    dbid_t       trk      [Entries];
    line_t       old_line [Entries];
    line_t       wdata    [Entries];
    line_be_t    be       [Entries];
    line_t       result;
    dbid_vec_t   released;
    int unsigned guard;
    bit          all_done;
    string       what;

    done_seen = '0;
    for (int entry = 0; entry < count; entry++) begin
      trk[entry] = dbid_t'(16 + 8 * entry + $urandom_range(7));
      for (int part = 0; part < 16; part++) begin
        old_line[entry][32*part+:32] = $urandom();
        wdata[entry][32*part+:32]    = $urandom();
      end
      be[entry] = {$urandom(), $urandom()};
      ibuf_lines[trk[entry]] = old_line[entry];
    end

    // Merges with both WriteData beats
    for (int entry = 0; entry < count; entry++) begin
      #1;
      if (!free) fail($sformatf("%s: no free entry for merge %0d", name, entry));
      alloc         <= 1'b1;
      alloc_trk     <= trk[entry];
      alloc_req     <= '0;
      alloc_req.op  <= ReqWriteUniquePtl;
      alloc_req.src <= node_id_t'(3);
      alloc_req.txn <= txn_id_t'(trk[entry]);
      @(negedge clk);
    end
    alloc <= 1'b0;
    for (int entry = 0; entry < count; entry++) begin
      for (int beat = 0; beat < 2; beat++) begin
        wr_valid <= 1'b1;
        wr_idx   <= trk[entry];
        wr_beat  <= 1'(beat);
        wr_data  <= wdata[entry][BeatWidth*beat+:BeatWidth];
        wr_be    <= be[entry][BeatBytes*beat+:BeatBytes];
        @(negedge clk);
      end
    end
    wr_valid <= 1'b0;

    // Old lines by the schedule. While a line is held no entry is free.
    for (int step = 0; step < $size(reads); step++) begin
      rd_valid <= (reads[step] >= 0);
      rd_idx   <= (reads[step] >= 0) ? trk[reads[step]] : '0;
      egr_push <= (claims[step] >= 0);
      egr_line <= '0;
      if (claims[step] >= 0) begin
        egr_line.hdr.op   <= DatCompData;
        egr_line.hdr.dbid <= trk[claims[step]];
        egr_line.data     <= old_line[claims[step]];
      end
      #1;
      if (reads[step] >= 0 && !rd_pass) fail($sformatf("%s: old line read did not pass", name));
      if (claims[step] >= 0 && !egr_claim) fail($sformatf("%s: old line not claimed", name));
      if (|u_dut.hold_q) begin
        stall_cycles++;
        if (free) fail($sformatf("%s: entry free while an old line is held", name));
      end
      @(negedge clk);
    end
    rd_valid <= 1'b0;
    egr_push <= 1'b0;

    // Every merge must finish
    guard = 0;
    do begin
      all_done = 1'b1;
      for (int entry = 0; entry < count; entry++) all_done &= done_seen[trk[entry]];
      if (!all_done) @(negedge clk);
      guard++;
    end while (!all_done && guard < StepLimit);
    if (!all_done) fail($sformatf("%s: merges not done in %0d cycles", name, StepLimit));

    // Placement reads
    for (int entry = 0; entry < count; entry++) begin
      what = $sformatf("%s merge %0d", name, entry);
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        result[8*byte_index+:8] = be[entry][byte_index] ? wdata[entry][8*byte_index+:8] :
            old_line[entry][8*byte_index+:8];
      end
      rd_valid <= 1'b1;
      rd_idx   <= trk[entry];
      @(negedge clk);
      rd_valid <= 1'b0;
      @(negedge clk);
      if (!rd_valid_out) begin
        fail($sformatf("%s: no result two cycles after the placement read", what));
      end else if (rd_poison || rd_data != result) begin
        fail($sformatf("%s: result %h poison %0d, expected %h", what, rd_data, rd_poison, result));
      end
    end

    if (events.size() != 0) fail($sformatf("%s: %0d error events", name, events.size()));
    events.delete();

    released = '0;
    for (int entry = 0; entry < count; entry++) released[trk[entry]] = 1'b1;
    release_vec <= released;
    @(negedge clk);
    release_vec <= '0;
    @(negedge clk);
    ibuf_lines.delete();
    ops_done++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string       flip_name;
    flip_e       where;
    int unsigned flip_bits;
    int unsigned ops;
    int unsigned merge_pct;
    bit          meet;
    errors        = 0;
    cycle         = 0;
    ops_done      = 0;
    flips_done    = 0;
    poisoned_seen = 0;
    if (!$value$plusargs("flip=%s", flip_name)) flip_name = "none";
    if (!$value$plusargs("flip_bits=%d", flip_bits)) flip_bits = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 100;
    if (!$value$plusargs("merge_pct=%d", merge_pct)) merge_pct = 50;
    meet = $test$plusargs("meet");
    case (flip_name)
      "wdata":  where = FlipWdata;
      "old":    where = FlipOld;
      "result": where = FlipResult;
      default:  where = FlipNone;
    endcase
    idle_inputs();
    alloc_trk <= '0;
    alloc_req <= '0;
    wr_idx    <= '0;
    wr_beat   <= 1'b0;
    wr_data   <= '0;
    wr_be     <= '0;
    egr_line  <= '0;
    rd_idx    <= '0;
    push_trk  <= '0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(negedge clk);

    meetings              = 0;
    meetings_back_to_back = 0;
    stall_cycles          = 0;
    for (int index = 0; index < ops; index++) begin
      if (!meet) begin
        run_op($urandom_range(99) < merge_pct, index % Entries, where, flip_bits > 1);
      end else begin
        case (index % 3)
          0:       run_meet(4, ReadBackToBack, ClaimBackToBack, "back to back");
          1:       run_meet(4, ReadChain, ClaimChain, "chain");
          default: run_meet(2, ReadStall, ClaimStall, "stall");
        endcase
      end
    end

    if (ops_done != ops) fail($sformatf("%0d of %0d operations ran", ops_done, ops));
    if (where != FlipNone && flips_done != ops) begin
      fail($sformatf("%0d of %0d flips logged", flips_done, ops));
    end
    if (where != FlipNone && flip_bits > 1 && poisoned_seen != ops) begin
      fail($sformatf("%0d of %0d results poisoned", poisoned_seen, ops));
    end
    // The back-to-back schedule meets twice, the others once
    if (meet) begin
      if (meetings != ops + (ops + 2) / 3 || meetings_back_to_back != (ops + 2) / 3) begin
        fail($sformatf(
             "%0d meetings, %0d back to back, expected %0d and %0d",
             meetings,
             meetings_back_to_back,
             ops + (ops + 2) / 3,
             (ops + 2) / 3
             ));
      end
      $display("mbuf: %0d meetings, %0d back to back, %0d cycles with a held line", meetings,
               meetings_back_to_back, stall_cycles);
    end
    $display("mbuf: %0d operations, %0d flips logged, %0d results poisoned, %0d cycles", ops_done,
             flips_done, poisoned_seen, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
