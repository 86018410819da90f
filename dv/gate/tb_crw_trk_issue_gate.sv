// =============================================================================
// tb_crw_trk_issue_gate.sv : reset from X on the crw_trk_issue_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_trk_issue_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Requests = 4;
  localparam int HoldCycles = 8;
  localparam int DrainCycles = 16;

  localparam int NumTrk = 48;
  localparam int NumVic = 4;
  localparam int VicIdxWidth = 2;
  localparam int SetWidth = 8;
  localparam int LlcSetWidth = 11;
  localparam int LineWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int OpWidth = 4;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int PhaseWidth = 2;
  localparam int StateWidth = 3;
  localparam int WayWidth = 4;
  localparam int Ways = 16;
  localparam int Cores = 16;
  localparam int OwnWidth = 2;
  localparam int CoreIdxWidth = 4;
  localparam int KindWidth = 4;
  localparam int ReqWidth = 74;
  localparam int PassWidth = 123;
  localparam int RspWidth = 36;
  localparam int CountWidth = 8;
  localparam int Ports = 18;

  localparam logic [OpWidth-1:0] ReqReadShared = 4'd0;
  localparam logic [NumTrk-1:0] VicMask = {NumVic{1'b1}} << (NumTrk - NumVic);

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg  [                  2:0] slice_id_i;
  reg  [         ReqWidth-1:0] req_i;
  reg                          acc_valid_i;
  reg  [        DbidWidth-1:0] acc_idx_i;
  reg                          link_valid_i;
  reg  [        DbidWidth-1:0] link_idx_i;
  reg  [         ReqWidth-1:0] link_req_i;
  reg                          link_spec_i;
  reg                          link_match_i;
  reg  [                  1:0] busy_valid_i;
  reg  [       2*SetWidth-1:0] busy_set_i;
  reg  [           NumTrk-1:0] busy_i;
  reg  [           NumTrk-1:0] queued_i;
  reg  [ NumTrk*LineWidth-1:0] line_i;
  reg  [   NumTrk*OpWidth-1:0] op_i;
  reg  [ NumTrk*NodeWidth-1:0] src_i;
  reg  [  NumTrk*TxnWidth-1:0] txn_i;
  reg  [NumTrk*PhaseWidth-1:0] phase_i;
  reg  [NumTrk*StateWidth-1:0] grant_i;
  reg  [           NumTrk-1:0] merge_i;
  reg  [           NumTrk-1:0] replay_i;
  reg  [           NumTrk-1:0] wdata_i;
  reg  [           NumTrk-1:0] cancel_i;
  reg  [           NumTrk-1:0] as_read_i;
  reg  [           NumTrk-1:0] poison_i;
  reg  [           NumTrk-1:0] gone_i;
  reg  [           NumTrk-1:0] dbid_req_i;
  reg  [           NumTrk-1:0] comp_req_i;
  reg  [           NumTrk-1:0] lock_i;
  reg  [  NumTrk*SetWidth-1:0] lock_set_i;
  reg  [  NumTrk*WayWidth-1:0] lock_way_i;
  reg  [           NumVic-1:0] vic_live_i;
  reg  [ NumVic*LineWidth-1:0] vic_line_i;
  reg  [           NumTrk-1:0] vic_first_i;
  wire [      VicIdxWidth-1:0] vic_sel_o;
  reg  [     LineOffWidth-1:0] vic_offset_i;
  reg  [            Cores-1:0] vic_targets_i;
  reg  [         OwnWidth-1:0] vic_own_i;
  reg  [     CoreIdxWidth-1:0] vic_owner_i;
  reg  [        KindWidth-1:0] vic_kind_i;
  reg  [         WayWidth-1:0] vic_way_i;
  wire                         iss_valid_o;
  wire [        PassWidth-1:0] iss_o;
  reg                          iss_ready_i;
  reg                          iss_egr_ok_i;
  reg                          iss_rsp_ok_i;
  wire                         iss_fire_o;
  wire                         link_iss_o;
  wire                         spec_iss_o;
  wire [           NumTrk-1:0] stored_iss_o;
  reg  [            Ports-1:0] dat_room_i;
  reg  [            Ports-1:0] rsp_room_i;
  reg  [        DbidWidth-1:0] fill_trk_i;
  wire [        NodeWidth-1:0] fill_src_o;
  wire [           NumTrk-1:0] fill_room_o;
  wire [           NumTrk-1:0] dbid_o;
  wire [           NumTrk-1:0] comp_o;
  wire                         mbuf_alloc_o;
  wire [        DbidWidth-1:0] mbuf_alloc_trk_o;
  wire [         ReqWidth-1:0] mbuf_alloc_req_o;
  wire                         mbuf_poison_o;
  wire                         rsp_valid_o;
  wire [         RspWidth-1:0] rsp_o;
  reg                          rsp_ready_i;
  reg  [      LlcSetWidth-1:0] lk_set_i;
  wire [             Ways-1:0] lk_mask_o;
  wire [       CountWidth-1:0] live_count_o;

  crw_trk_issue_layout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .req_i           (req_i),
      .acc_valid_i     (acc_valid_i),
      .acc_idx_i       (acc_idx_i),
      .link_valid_i    (link_valid_i),
      .link_idx_i      (link_idx_i),
      .link_req_i      (link_req_i),
      .link_spec_i     (link_spec_i),
      .link_match_i    (link_match_i),
      .busy_valid_i    (busy_valid_i),
      .busy_set_i      (busy_set_i),
      .busy_i          (busy_i),
      .queued_i        (queued_i),
      .line_i          (line_i),
      .op_i            (op_i),
      .src_i           (src_i),
      .txn_i           (txn_i),
      .phase_i         (phase_i),
      .grant_i         (grant_i),
      .merge_i         (merge_i),
      .replay_i        (replay_i),
      .wdata_i         (wdata_i),
      .cancel_i        (cancel_i),
      .as_read_i       (as_read_i),
      .poison_i        (poison_i),
      .gone_i          (gone_i),
      .dbid_req_i      (dbid_req_i),
      .comp_req_i      (comp_req_i),
      .lock_i          (lock_i),
      .lock_set_i      (lock_set_i),
      .lock_way_i      (lock_way_i),
      .vic_live_i      (vic_live_i),
      .vic_line_i      (vic_line_i),
      .vic_first_i     (vic_first_i),
      .vic_sel_o       (vic_sel_o),
      .vic_offset_i    (vic_offset_i),
      .vic_targets_i   (vic_targets_i),
      .vic_own_i       (vic_own_i),
      .vic_owner_i     (vic_owner_i),
      .vic_kind_i      (vic_kind_i),
      .vic_way_i       (vic_way_i),
      .iss_valid_o     (iss_valid_o),
      .iss_o           (iss_o),
      .iss_ready_i     (iss_ready_i),
      .iss_egr_ok_i    (iss_egr_ok_i),
      .iss_rsp_ok_i    (iss_rsp_ok_i),
      .iss_fire_o      (iss_fire_o),
      .link_iss_o      (link_iss_o),
      .spec_iss_o      (spec_iss_o),
      .stored_iss_o    (stored_iss_o),
      .dat_room_i      (dat_room_i),
      .rsp_room_i      (rsp_room_i),
      .fill_trk_i      (fill_trk_i),
      .fill_src_o      (fill_src_o),
      .fill_room_o     (fill_room_o),
      .dbid_o          (dbid_o),
      .comp_o          (comp_o),
      .mbuf_alloc_o    (mbuf_alloc_o),
      .mbuf_alloc_trk_o(mbuf_alloc_trk_o),
      .mbuf_alloc_req_o(mbuf_alloc_req_o),
      .mbuf_poison_o   (mbuf_poison_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .rsp_ready_i     (rsp_ready_i),
      .lk_set_i        (lk_set_i),
      .lk_mask_o       (lk_mask_o),
      .live_count_o    (live_count_o)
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

  // Outputs that must be known on every falling edge after reset
  wire [VicIdxWidth+5+3*NumTrk+2+Ways+CountWidth-1:0] control = {
    vic_sel_o,
    iss_valid_o,
    iss_fire_o,
    link_iss_o,
    spec_iss_o,
    stored_iss_o,
    dbid_o,
    comp_o,
    mbuf_alloc_o,
    rsp_valid_o,
    lk_mask_o,
    live_count_o
  };

  // Fields read only with their valids, and the fill outputs of live entries
  wire [PassWidth+DbidWidth+ReqWidth+1+RspWidth+NodeWidth+NumTrk-1:0] qualified = {
    busy_i[fill_trk_i] ? fill_src_o : {NodeWidth{1'b0}},
    fill_room_o & (busy_i | VicMask),
    iss_valid_o ? iss_o : {PassWidth{1'b0}},
    mbuf_alloc_o ? {mbuf_alloc_trk_o, mbuf_alloc_req_o, mbuf_poison_o} :
                   {(DbidWidth + ReqWidth + 1) {1'b0}},
    rsp_valid_o ? rsp_o : {RspWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;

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
        if (unknown_cycles <= 10)
          $display(
              "ERROR cycle %0d: unknown outputs, control %h qualified %h", cycle, control, qualified
          );
      end
    end
  end

  // =========================================================================
  // Entry model
  // =========================================================================

  // crw_trk_state is modelled by the busy bits and fields of the entries. An
  // entry is busy from the cycle after its request and never ready, because
  // its only pass is the speculative one. The fields of a free entry are
  // unknown.
  reg     [   NumTrk-1:0] entry_busy;
  reg     [LineWidth-1:0] entry_line [NumTrk];
  reg     [NodeWidth-1:0] entry_src  [NumTrk];
  reg     [ TxnWidth-1:0] entry_txn  [NumTrk];

  integer                 entry;

  always @(*) begin
    busy_i = entry_busy;
    for (entry = 0; entry < NumTrk; entry = entry + 1) begin
      line_i[slot(entry, NumTrk)*LineWidth+:LineWidth] = entry_busy[entry] ?
          entry_line[entry] : {LineWidth{1'bx}};
      op_i[slot(entry, NumTrk)*OpWidth+:OpWidth] = entry_busy[entry] ?
          ReqReadShared : {OpWidth{1'bx}};
      src_i[slot(entry, NumTrk)*NodeWidth+:NodeWidth] = entry_busy[entry] ?
          entry_src[entry] : {NodeWidth{1'bx}};
      txn_i[slot(entry, NumTrk)*TxnWidth+:TxnWidth] = entry_busy[entry] ?
          entry_txn[entry] : {TxnWidth{1'bx}};
      phase_i[slot(entry, NumTrk)*PhaseWidth+:PhaseWidth] = entry_busy[entry] ?
          {PhaseWidth{1'b0}} : {PhaseWidth{1'bx}};
      grant_i[slot(entry, NumTrk)*StateWidth+:StateWidth] = entry_busy[entry] ?
          {StateWidth{1'b0}} : {StateWidth{1'bx}};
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
      slice_id_i    = 'x;
      req_i         = 'x;
      acc_valid_i   = 1'bx;
      acc_idx_i     = 'x;
      link_valid_i  = 1'bx;
      link_idx_i    = 'x;
      link_req_i    = 'x;
      link_spec_i   = 1'bx;
      link_match_i  = 1'bx;
      busy_valid_i  = 'x;
      busy_set_i    = 'x;
      queued_i      = 'x;
      merge_i       = 'x;
      replay_i      = 'x;
      wdata_i       = 'x;
      cancel_i      = 'x;
      as_read_i     = 'x;
      poison_i      = 'x;
      gone_i        = 'x;
      dbid_req_i    = 'x;
      comp_req_i    = 'x;
      lock_i        = 'x;
      lock_set_i    = 'x;
      lock_way_i    = 'x;
      vic_live_i    = 'x;
      vic_line_i    = 'x;
      vic_first_i   = 'x;
      vic_offset_i  = 'x;
      vic_targets_i = 'x;
      vic_own_i     = 'x;
      vic_owner_i   = 'x;
      vic_kind_i    = 'x;
      vic_way_i     = 'x;
      iss_ready_i   = 1'bx;
      iss_egr_ok_i  = 1'bx;
      iss_rsp_ok_i  = 1'bx;
      dat_room_i    = 'x;
      rsp_room_i    = 'x;
      fill_trk_i    = 'x;
      rsp_ready_i   = 1'bx;
      lk_set_i      = 'x;
    end
  endtask

  // No request, no set busy in the pipe, no entry ready or locked and no
  // victim tracker live. The pipe takes a pass in every cycle.
  task automatic idle;
    begin
      req_i         = 'x;
      acc_valid_i   = 1'b0;
      acc_idx_i     = 'x;
      link_valid_i  = 1'b0;
      link_idx_i    = 'x;
      link_req_i    = 'x;
      link_spec_i   = 1'bx;
      link_match_i  = 1'bx;
      busy_valid_i  = '0;
      busy_set_i    = 'x;
      queued_i      = '0;
      merge_i       = '0;
      replay_i      = '0;
      wdata_i       = '0;
      cancel_i      = '0;
      as_read_i     = '0;
      poison_i      = '0;
      gone_i        = '0;
      dbid_req_i    = '0;
      comp_req_i    = '0;
      lock_i        = '0;
      lock_set_i    = 'x;
      lock_way_i    = 'x;
      vic_live_i    = '0;
      vic_line_i    = 'x;
      vic_first_i   = '0;
      vic_offset_i  = 'x;
      vic_targets_i = 'x;
      vic_own_i     = 'x;
      vic_owner_i   = 'x;
      vic_kind_i    = 'x;
      vic_way_i     = 'x;
      iss_ready_i   = 1'b1;
      iss_egr_ok_i  = 1'b1;
      iss_rsp_ok_i  = 1'b1;
      dat_room_i    = '1;
      rsp_room_i    = '1;
      fill_trk_i    = '0;
      rsp_ready_i   = 1'b1;
    end
  endtask

  reg     [ReqWidth-1:0] request_flit;
  integer                request;
  integer                issued;

  initial begin
    rst_n      = 1'b0;
    entry_busy = '0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n      = 1'b1;
    slice_id_i = 3'd0;
    lk_set_i   = '0;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // ReadShared requests to distinct lines, each offered speculatively in
    // its arrival cycle and seen in its link stage in the next
    issued = 0;
    for (request = 0; request < Requests; request = request + 1) begin
      entry_line[request] = LineWidth'({$urandom, $urandom});
      entry_src[request] = NodeWidth'(request);
      entry_txn[request] = TxnWidth'(request + 1);
      request_flit = {
        ReqReadShared,
        entry_src[request],
        entry_txn[request],
        entry_line[request],
        {LineOffWidth{1'b0}},
        1'b0,
        3'd0,
        4'd0,
        1'b0
      };
      req_i = request_flit;
      acc_valid_i = 1'b1;
      acc_idx_i = DbidWidth'(request);
      @(negedge clk);
      if (spec_iss_o === 1'b1 && iss_fire_o === 1'b1) issued = issued + 1;
      next_cycle();
      idle();
      entry_busy[request] = 1'b1;
      link_valid_i = 1'b1;
      link_idx_i = DbidWidth'(request);
      link_req_i = request_flit;
      link_spec_i = 1'b1;
      link_match_i = 1'b0;
      next_cycle();
      idle();
      repeat (HoldCycles) next_cycle();
    end
    if (issued != Requests) begin
      errors = errors + 1;
      $display("ERROR %0d of %0d requests issued speculatively", issued, Requests);
    end
    if (live_count_o !== CountWidth'(Requests)) begin
      errors = errors + 1;
      $display("ERROR live count %0d with %0d entries busy", live_count_o, Requests);
    end

    // The entries complete
    for (request = 0; request < Requests; request = request + 1) begin
      entry_busy[request] = 1'b0;
      next_cycle();
    end
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_trk_issue_gate: PASS");
    else $display("tb_crw_trk_issue_gate: FAIL");
    $finish;
  end

endmodule
