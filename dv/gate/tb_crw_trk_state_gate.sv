// =============================================================================
// tb_crw_trk_state_gate.sv : reset from X on the crw_trk_state_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_trk_state_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Requests = 4;
  localparam int WaitCycles = 8;
  localparam int PassCycles = 4;
  localparam int DrainCycles = 16;

  localparam int NumTrk = 48;
  localparam int NumVic = 4;
  localparam int SetWidth = 8;
  localparam int LineWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int OpWidth = 4;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int PhaseWidth = 2;
  localparam int StateWidth = 3;
  localparam int WayWidth = 4;
  localparam int ReqWidth = 74;
  localparam int ResWidth = 43;

  localparam logic [OpWidth-1:0] ReqReadShared = 4'd0;
  localparam logic [1:0] PassDone = 2'd0;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg  [                 15:0] disabled_i;
  reg  [           NumTrk-1:0] alloc_i;
  reg  [         ReqWidth-1:0] alloc_req_i;
  wire                         reuse_o;
  reg  [           NumTrk-1:0] vic_alloc_i;
  reg  [           NumTrk-1:0] mnt_alloc_i;
  reg  [ NumVic*LineWidth-1:0] vic_line_i;
  reg  [           NumTrk-1:0] resume_i;
  reg  [           NumTrk-1:0] self_i;
  reg                          link_spec_i;
  reg                          link_match_i;
  reg                          link_wait_i;
  reg                          link_iss_i;
  reg  [           NumTrk-1:0] link_tail_i;
  reg  [           NumTrk-1:0] link_target_i;
  reg  [        DbidWidth-1:0] link_idx_i;
  reg  [           NumTrk-1:0] wake_i;
  reg  [           NumTrk-1:0] move_i;
  reg  [           NumTrk-1:0] blocked_i;
  reg  [           NumTrk-1:0] vic_hold_i;
  reg  [           NumTrk-1:0] vic_wait_i;
  reg  [           NumTrk-1:0] iss_i;
  reg  [           NumTrk-1:0] res_i;
  reg  [         ResWidth-1:0] res_fields_i;
  reg                          res_fwd_i;
  wire [           NumTrk-1:0] hold_want_o;
  reg                          mbuf_free_i;
  reg  [           NumTrk-1:0] dbid_i;
  reg  [           NumTrk-1:0] comp_i;
  reg  [           NumTrk-1:0] wdata_i;
  reg                          wdata_cancel_i;
  reg  [           NumTrk-1:0] mbuf_done_i;
  reg  [           NumTrk-1:0] snp_done_i;
  reg                          snp_done_fwded_i;
  reg                          snp_done_data_i;
  reg                          snp_done_poison_i;
  reg  [           NumTrk-1:0] dlv_i;
  reg  [           NumTrk-1:0] unlock_i;
  reg                          ack_valid_i;
  reg  [        NodeWidth-1:0] ack_src_i;
  reg  [         TxnWidth-1:0] ack_txn_i;
  reg  [           NumTrk-1:0] ack_sel_i;
  wire [ NumTrk*LineWidth-1:0] line_o;
  wire [   NumTrk*OpWidth-1:0] op_o;
  wire [ NumTrk*NodeWidth-1:0] src_o;
  wire [  NumTrk*TxnWidth-1:0] txn_o;
  wire [           NumTrk-1:0] merge_o;
  wire [NumTrk*PhaseWidth-1:0] phase_o;
  wire [NumTrk*StateWidth-1:0] grant_o;
  wire [           NumTrk-1:0] replay_o;
  wire [           NumTrk-1:0] wdata_o;
  wire [           NumTrk-1:0] cancel_o;
  wire [           NumTrk-1:0] as_read_o;
  wire [           NumTrk-1:0] poison_o;
  wire [           NumTrk-1:0] gone_o;
  wire [           NumTrk-1:0] passed_o;
  wire [           NumTrk-1:0] dbid_sent_o;
  wire [           NumTrk-1:0] lock_o;
  wire [  NumTrk*SetWidth-1:0] lock_set_o;
  wire [  NumTrk*WayWidth-1:0] lock_way_o;
  wire [           NumTrk-1:0] has_succ_o;
  wire [ NumTrk*DbidWidth-1:0] succ_o;
  wire [           NumTrk-1:0] busy_o;
  wire [           NumTrk-1:0] active_o;
  wire [           NumTrk-1:0] queued_o;
  wire [           NumTrk-1:0] dbid_req_o;
  wire [           NumTrk-1:0] comp_req_o;
  wire [           NumTrk-1:0] done_o;
  wire [           NumTrk-1:0] move_cand_o;
  wire [           NumTrk-1:0] ack_hit_o;
  wire [           NumTrk-1:0] pass_o;
  wire [           NumTrk-1:0] link_state_o;
  wire [           NumTrk-1:0] wait_o;
  wire [           NumTrk-1:0] snp_o;
  wire [           NumTrk-1:0] kill_pend_o;
  wire [           NumTrk-1:0] lock_ok_o;
  wire [           NumTrk-1:0] dlv_ok_o;
  wire [           NumTrk-1:0] wdata_ok_o;
  wire [           NumTrk-1:0] mbuf_drop_o;
  reg  [           NumTrk-1:0] park_i;
  reg  [           NumTrk-1:0] end_hold_i;
  wire [           NumTrk-1:0] end_o;
  wire [           NumTrk-1:0] vic_o;

  crw_trk_state_layout u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .park_i           (park_i),
      .end_hold_i       (end_hold_i),
      .end_o            (end_o),
      .vic_o            (vic_o),
      .disabled_i       (disabled_i),
      .alloc_i          (alloc_i),
      .alloc_req_i      (alloc_req_i),
      .reuse_o          (reuse_o),
      .vic_alloc_i      (vic_alloc_i),
      .mnt_alloc_i      (mnt_alloc_i),
      .vic_line_i       (vic_line_i),
      .resume_i         (resume_i),
      .self_i           (self_i),
      .link_spec_i      (link_spec_i),
      .link_match_i     (link_match_i),
      .link_wait_i      (link_wait_i),
      .link_iss_i       (link_iss_i),
      .link_tail_i      (link_tail_i),
      .link_target_i    (link_target_i),
      .link_idx_i       (link_idx_i),
      .wake_i           (wake_i),
      .move_i           (move_i),
      .blocked_i        (blocked_i),
      .vic_hold_i       (vic_hold_i),
      .vic_wait_i       (vic_wait_i),
      .iss_i            (iss_i),
      .res_i            (res_i),
      .res_fields_i     (res_fields_i),
      .res_fwd_i        (res_fwd_i),
      .hold_want_o      (hold_want_o),
      .mbuf_free_i      (mbuf_free_i),
      .dbid_i           (dbid_i),
      .comp_i           (comp_i),
      .wdata_i          (wdata_i),
      .wdata_cancel_i   (wdata_cancel_i),
      .mbuf_done_i      (mbuf_done_i),
      .snp_done_i       (snp_done_i),
      .snp_done_fwded_i (snp_done_fwded_i),
      .snp_done_data_i  (snp_done_data_i),
      .snp_done_poison_i(snp_done_poison_i),
      .dlv_i            (dlv_i),
      .unlock_i         (unlock_i),
      .ack_valid_i      (ack_valid_i),
      .ack_src_i        (ack_src_i),
      .ack_txn_i        (ack_txn_i),
      .ack_sel_i        (ack_sel_i),
      .line_o           (line_o),
      .op_o             (op_o),
      .src_o            (src_o),
      .txn_o            (txn_o),
      .merge_o          (merge_o),
      .phase_o          (phase_o),
      .grant_o          (grant_o),
      .replay_o         (replay_o),
      .wdata_o          (wdata_o),
      .cancel_o         (cancel_o),
      .as_read_o        (as_read_o),
      .poison_o         (poison_o),
      .gone_o           (gone_o),
      .passed_o         (passed_o),
      .dbid_sent_o      (dbid_sent_o),
      .lock_o           (lock_o),
      .lock_set_o       (lock_set_o),
      .lock_way_o       (lock_way_o),
      .has_succ_o       (has_succ_o),
      .succ_o           (succ_o),
      .busy_o           (busy_o),
      .active_o         (active_o),
      .queued_o         (queued_o),
      .dbid_req_o       (dbid_req_o),
      .comp_req_o       (comp_req_o),
      .done_o           (done_o),
      .move_cand_o      (move_cand_o),
      .ack_hit_o        (ack_hit_o),
      .pass_o           (pass_o),
      .link_state_o     (link_state_o),
      .wait_o           (wait_o),
      .snp_o            (snp_o),
      .kill_pend_o      (kill_pend_o),
      .lock_ok_o        (lock_ok_o),
      .dlv_ok_o         (dlv_ok_o),
      .wdata_ok_o       (wdata_ok_o),
      .mbuf_drop_o      (mbuf_drop_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Element 0 of an unpacked port array is the most significant slice of
  // its flat netlist vector
  function automatic integer slot(input integer index, input integer count);
    slot = count - 1 - index;
  endfunction

  // Flags of every entry, which must be known on every falling edge after
  // reset, one group of NumTrk bits each
  localparam int Flags = 28;

  wire [NumTrk*Flags-1:0] flags = {
    replay_o,
    wdata_o,
    cancel_o,
    as_read_o,
    poison_o,
    passed_o,
    dbid_sent_o,
    lock_o,
    has_succ_o,
    busy_o,
    active_o,
    queued_o,
    dbid_req_o,
    comp_req_o,
    done_o,
    move_cand_o,
    ack_hit_o,
    pass_o,
    link_state_o,
    wait_o,
    snp_o,
    kill_pend_o,
    lock_ok_o,
    dlv_ok_o,
    wdata_ok_o,
    gone_o,
    hold_want_o,
    mbuf_drop_o
  };

  reg [8*12-1:0] flag_name[Flags];

  initial begin
    flag_name[27] = "replay_o";
    flag_name[26] = "wdata_o";
    flag_name[25] = "cancel_o";
    flag_name[24] = "as_read_o";
    flag_name[23] = "poison_o";
    flag_name[22] = "passed_o";
    flag_name[21] = "dbid_sent_o";
    flag_name[20] = "lock_o";
    flag_name[19] = "has_succ_o";
    flag_name[18] = "busy_o";
    flag_name[17] = "active_o";
    flag_name[16] = "queued_o";
    flag_name[15] = "dbid_req_o";
    flag_name[14] = "comp_req_o";
    flag_name[13] = "done_o";
    flag_name[12] = "move_cand_o";
    flag_name[11] = "ack_hit_o";
    flag_name[10] = "pass_o";
    flag_name[9]  = "link_state_o";
    flag_name[8]  = "wait_o";
    flag_name[7]  = "snp_o";
    flag_name[6]  = "kill_pend_o";
    flag_name[5]  = "lock_ok_o";
    flag_name[4]  = "dlv_ok_o";
    flag_name[3]  = "wdata_ok_o";
    flag_name[2]  = "gone_o";
    flag_name[1]  = "hold_want_o";
    flag_name[0]  = "mbuf_drop_o";
  end

  // The ID reuse flag is read only with an allocation
  wire reuse_alloc = (|alloc_i) ? reuse_o : 1'b0;

  wire [NumTrk*Flags:0] control = {flags, reuse_alloc};

  // Fields of the busy entries, the lock of a locked entry and the successor
  // of an entry that has one
  localparam int FieldWidth = 1 + LineWidth + OpWidth + NodeWidth + TxnWidth + PhaseWidth + StateWidth;

  reg     [NumTrk*(FieldWidth+SetWidth+WayWidth+DbidWidth)-1:0] qualified;
  integer                                                       entry;

  always @(*) begin
    qualified = '0;
    for (entry = 0; entry < NumTrk; entry = entry + 1) begin
      if (busy_o[entry] !== 1'b0)
        qualified[entry*FieldWidth+:FieldWidth] = {
          merge_o[entry],
          line_o[slot(entry, NumTrk)*LineWidth+:LineWidth],
          op_o[slot(entry, NumTrk)*OpWidth+:OpWidth],
          src_o[slot(entry, NumTrk)*NodeWidth+:NodeWidth],
          txn_o[slot(entry, NumTrk)*TxnWidth+:TxnWidth],
          phase_o[slot(entry, NumTrk)*PhaseWidth+:PhaseWidth],
          grant_o[slot(entry, NumTrk)*StateWidth+:StateWidth]
        };
      if (lock_o[entry] !== 1'b0)
        qualified[NumTrk*FieldWidth+entry*(SetWidth+WayWidth)+:SetWidth+WayWidth] = {
          lock_set_o[slot(entry, NumTrk)*SetWidth+:SetWidth],
          lock_way_o[slot(entry, NumTrk)*WayWidth+:WayWidth]
        };
      if (has_succ_o[entry] !== 1'b0)
        qualified[NumTrk*(FieldWidth+SetWidth+WayWidth)+entry*DbidWidth+:DbidWidth] = succ_o[slot(
          entry, NumTrk
        )*DbidWidth+:DbidWidth];
    end
  end

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer group;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      if (^{control, qualified} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) begin
          for (group = 0; group < Flags; group = group + 1)
          if (^flags[group*NumTrk+:NumTrk] === 1'bx)
            $display(
                "ERROR cycle %0d: %0s unknown (%b)",
                cycle,
                flag_name[group],
                flags[group*NumTrk+:NumTrk]
            );
          if (^{reuse_alloc, qualified} === 1'bx)
            $display("ERROR cycle %0d: reuse_o or a field of a busy entry unknown", cycle);
        end
      end
    end
  end

  // =========================================================================
  // Stimulus
  // =========================================================================

  // Inputs change shortly after the rising edge, as flop outputs would
  task automatic next_cycle;
    begin
      @(posedge clk);
      #(InputDelay);
    end
  endtask

  task automatic unknown_inputs;
    begin
      disabled_i        = 'x;
      alloc_i           = 'x;
      alloc_req_i       = 'x;
      vic_alloc_i       = 'x;
      mnt_alloc_i       = 'x;
      vic_line_i        = 'x;
      resume_i          = 'x;
      self_i            = 'x;
      link_spec_i       = 1'bx;
      link_match_i      = 1'bx;
      link_wait_i       = 1'bx;
      link_iss_i        = 1'bx;
      link_tail_i       = 'x;
      link_target_i     = 'x;
      link_idx_i        = 'x;
      wake_i            = 'x;
      move_i            = 'x;
      blocked_i         = 'x;
      vic_hold_i        = 'x;
      vic_wait_i        = 'x;
      iss_i             = 'x;
      res_i             = 'x;
      res_fields_i      = 'x;
      res_fwd_i         = 1'bx;
      mbuf_free_i       = 1'bx;
      dbid_i            = 'x;
      comp_i            = 'x;
      wdata_i           = 'x;
      wdata_cancel_i    = 1'bx;
      mbuf_done_i       = 'x;
      park_i            = 'x;
      end_hold_i        = 'x;
      snp_done_i        = 'x;
      snp_done_fwded_i  = 1'bx;
      snp_done_data_i   = 1'bx;
      snp_done_poison_i = 1'bx;
      dlv_i             = 'x;
      unlock_i          = 'x;
      ack_valid_i       = 1'bx;
      ack_src_i         = 'x;
      ack_txn_i         = 'x;
      ack_sel_i         = 'x;
    end
  endtask

  // No event for any entry. The line queue reports no link, and the fields
  // that go with a valid stay unknown.
  task automatic idle;
    begin
      disabled_i        = '0;
      alloc_i           = '0;
      alloc_req_i       = 'x;
      vic_alloc_i       = '0;
      mnt_alloc_i       = '0;
      vic_line_i        = 'x;
      resume_i          = '0;
      self_i            = '0;
      link_spec_i       = 1'b0;
      link_match_i      = 1'b0;
      link_wait_i       = 1'b0;
      link_iss_i        = 1'b0;
      link_tail_i       = '0;
      link_target_i     = '0;
      link_idx_i        = 'x;
      wake_i            = '0;
      move_i            = '0;
      blocked_i         = '0;
      vic_hold_i        = '0;
      vic_wait_i        = '0;
      iss_i             = '0;
      res_i             = '0;
      res_fields_i      = 'x;
      res_fwd_i         = 1'bx;
      mbuf_free_i       = 1'b1;
      dbid_i            = '0;
      comp_i            = '0;
      wdata_i           = '0;
      wdata_cancel_i    = 1'bx;
      mbuf_done_i       = '0;
      park_i            = '0;
      end_hold_i        = '0;
      snp_done_i        = '0;
      snp_done_fwded_i  = 1'bx;
      snp_done_data_i   = 1'bx;
      snp_done_poison_i = 1'bx;
      dlv_i             = '0;
      unlock_i          = '0;
      ack_valid_i       = 1'b0;
      ack_src_i         = 'x;
      ack_txn_i         = 'x;
      ack_sel_i         = 'x;
    end
  endtask

  integer request;
  integer wait_cycle;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // A ReadShared for each entry: allocation, its link stage with no older
    // transaction of the line, one pass, and a pass result that completes it
    for (request = 0; request < Requests; request = request + 1) begin
      alloc_i[request] = 1'b1;
      alloc_req_i = {
        ReqReadShared,
        NodeWidth'(request),
        TxnWidth'(request + 1),
        LineWidth'({$urandom, $urandom}),
        {LineOffWidth{1'b0}},
        1'b0,
        3'd0,
        4'd0,
        1'b0
      };
      next_cycle();
      idle();
      link_idx_i = DbidWidth'(request);
      next_cycle();
      idle();

      wait_cycle = 0;
      @(negedge clk);
      while (queued_o[request] !== 1'b1 && wait_cycle < WaitCycles) begin
        next_cycle();
        @(negedge clk);
        wait_cycle = wait_cycle + 1;
      end
      if (queued_o[request] !== 1'b1 || busy_o[request] !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR entry %0d not ready (busy %b ready %b)", request, busy_o[request],
                 queued_o[request]);
      end
      next_cycle();

      iss_i[request] = 1'b1;
      next_cycle();
      idle();
      repeat (PassCycles) next_cycle();
      res_i[request] = 1'b1;
      res_fields_i   = {DbidWidth'(request), PassDone, {(ResWidth - DbidWidth - 2) {1'b0}}};
      res_fwd_i      = 1'b0;
      next_cycle();
      idle();
      repeat (WaitCycles) next_cycle();
    end
    if (busy_o !== '0) begin
      errors = errors + 1;
      $display("ERROR entries still busy after their pass results (%h)", busy_o);
    end
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_trk_state_gate: PASS");
    else $display("tb_crw_trk_state_gate: FAIL");
    $finish;
  end

endmodule
