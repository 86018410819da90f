// =============================================================================
// tb_crw_trk_queue_gate.sv : reset from X on the crw_trk_queue_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_trk_queue_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Requests = 6;
  localparam int HoldCycles = 8;
  localparam int DrainCycles = 16;

  localparam int NumTrk = 48;
  localparam int NumAck = 8;
  localparam int NumNode = NumTrk + NumAck;
  localparam int LineWidth = 42;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int AckIdxWidth = 3;
  localparam int ReqWidth = 74;
  localparam int RejWidth = 15;
  localparam int Pools = 2;
  localparam int Cores = 16;
  localparam int UnreserveWidth = 3;
  localparam int LineOffWidth = 6;

  localparam logic [3:0] ReqReadShared = 4'd0;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                             clk;
  reg                             rst_n;
  reg  [                    15:0] disabled_i;
  reg                             req_valid_i;
  reg  [            ReqWidth-1:0] req_i;
  wire                            rej_valid_o;
  wire [            RejWidth-1:0] rej_o;
  wire                            grant_unres_o;
  reg  [               Pools-1:0] grant_pend_i;
  wire [               Pools-1:0] reserve_o;
  reg  [Pools*UnreserveWidth-1:0] unreserve_i;
  wire [         Pools*Cores-1:0] share_held_o;
  reg  [                    17:0] dat_room_i;
  reg  [                    17:0] rsp_room_i;
  reg                             ack_valid_i;
  reg  [           NodeWidth-1:0] ack_src_i;
  reg  [            TxnWidth-1:0] ack_txn_i;
  reg  [           DbidWidth-1:0] ack_dbid_i;
  wire                            ackw_match_o;
  reg  [              NumTrk-1:0] busy_i;
  reg  [    NumTrk*LineWidth-1:0] line_i;
  reg  [    NumTrk*NodeWidth-1:0] src_i;
  reg  [     NumTrk*TxnWidth-1:0] txn_i;
  reg  [              NumTrk-1:0] has_succ_i;
  reg  [    NumTrk*DbidWidth-1:0] succ_i;
  reg  [              NumTrk-1:0] done_i;
  reg  [              NumTrk-1:0] move_cand_i;
  reg  [              NumTrk-1:0] hold_want_i;
  reg                             spec_iss_i;
  wire                            acc_valid_o;
  wire [           DbidWidth-1:0] acc_idx_o;
  wire [              NumTrk-1:0] alloc_o;
  wire                            link_valid_o;
  wire [           DbidWidth-1:0] link_idx_o;
  wire [            ReqWidth-1:0] link_req_o;
  wire                            link_spec_o;
  wire                            link_match_o;
  wire                            link_wait_o;
  wire [              NumTrk-1:0] link_tail_o;
  wire [              NumTrk-1:0] link_target_o;
  wire                            kill_valid_o;
  wire [           DbidWidth-1:0] kill_trk_o;
  wire [              NumTrk-1:0] wake_o;
  wire [              NumTrk-1:0] move_o;
  wire [             NumNode-1:0] node_live_o;
  wire [   NumNode*LineWidth-1:0] node_line_o;
  wire [              NumAck-1:0] ackw_live_o;
  reg  [              NumAck-1:0] ackw_hold_i;
  wire [              NumAck-1:0] ackw_end_o;
  wire [    NumTrk*DbidWidth-1:0] hold_o;
  wire                            hold_set_o;
  wire [         AckIdxWidth-1:0] hold_idx_o;

  crw_trk_queue_layout u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .disabled_i   (disabled_i),
      .req_valid_i  (req_valid_i),
      .req_i        (req_i),
      .rej_valid_o  (rej_valid_o),
      .rej_o        (rej_o),
      .grant_unres_o(grant_unres_o),
      .grant_pend_i (grant_pend_i),
      .reserve_o    (reserve_o),
      .unreserve_i  (unreserve_i),
      .share_held_o (share_held_o),
      .ackw_hold_i  (ackw_hold_i),
      .ackw_end_o   (ackw_end_o),
      .dat_room_i   (dat_room_i),
      .rsp_room_i   (rsp_room_i),
      .ack_valid_i  (ack_valid_i),
      .ack_src_i    (ack_src_i),
      .ack_txn_i    (ack_txn_i),
      .ack_dbid_i   (ack_dbid_i),
      .ackw_match_o (ackw_match_o),
      .busy_i       (busy_i),
      .line_i       (line_i),
      .src_i        (src_i),
      .txn_i        (txn_i),
      .has_succ_i   (has_succ_i),
      .succ_i       (succ_i),
      .done_i       (done_i),
      .move_cand_i  (move_cand_i),
      .hold_want_i  (hold_want_i),
      .spec_iss_i   (spec_iss_i),
      .acc_valid_o  (acc_valid_o),
      .acc_idx_o    (acc_idx_o),
      .alloc_o      (alloc_o),
      .link_valid_o (link_valid_o),
      .link_idx_o   (link_idx_o),
      .link_req_o   (link_req_o),
      .link_spec_o  (link_spec_o),
      .link_match_o (link_match_o),
      .link_wait_o  (link_wait_o),
      .link_tail_o  (link_tail_o),
      .link_target_o(link_target_o),
      .kill_valid_o (kill_valid_o),
      .kill_trk_o   (kill_trk_o),
      .wake_o       (wake_o),
      .move_o       (move_o),
      .node_live_o  (node_live_o),
      .node_line_o  (node_line_o),
      .ackw_live_o  (ackw_live_o),
      .hold_o       (hold_o),
      .hold_set_o   (hold_set_o),
      .hold_idx_o   (hold_idx_o)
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

  // Outputs that must be known on every falling edge after reset, and the
  // fields that are read only with their valids
  wire [NumTrk*4+NumAck+NumNode+Pools*Cores+10-1:0] control = {
    rej_valid_o,
    grant_unres_o,
    reserve_o,
    share_held_o,
    acc_valid_o,
    alloc_o,
    link_valid_o,
    kill_valid_o,
    ackw_match_o,
    wake_o,
    move_o,
    node_live_o,
    ackw_live_o,
    hold_set_o
  };

  reg [NumTrk*DbidWidth-1:0] hold_busy;

  wire [RejWidth+3*DbidWidth+ReqWidth+2*NumTrk+3+AckIdxWidth+NumTrk*DbidWidth-1:0] qualified = {
    rej_valid_o ? rej_o : {RejWidth{1'b0}},
    acc_valid_o ? acc_idx_o : {DbidWidth{1'b0}},
    kill_valid_o ? kill_trk_o : {DbidWidth{1'b0}},
    link_valid_o ? {link_idx_o, link_req_o, link_spec_o, link_match_o, link_wait_o, link_tail_o,
                    link_target_o} : {(DbidWidth + ReqWidth + 3 + 2 * NumTrk) {1'b0}},
    hold_set_o ? hold_idx_o : {AckIdxWidth{1'b0}},
    hold_busy
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer match_cycles;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    match_cycles   = 0;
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
      if (ackw_match_o === 1'b1) match_cycles = match_cycles + 1;
    end
  end

  // =========================================================================
  // Entry model
  // =========================================================================

  // The entries' state stands in for crw_trk_state. An entry is busy from the
  // cycle after its allocation until the cycle after its completion, and the
  // fields of a free entry stay unknown.
  reg     [   NumTrk-1:0] entry_busy;
  reg     [LineWidth-1:0] entry_line [NumTrk];
  reg     [NodeWidth-1:0] entry_src  [NumTrk];
  reg     [ TxnWidth-1:0] entry_txn  [NumTrk];

  integer                 entry;

  always @(*) begin
    busy_i     = entry_busy;
    has_succ_i = '0;
    for (entry = 0; entry < NumTrk; entry = entry + 1) begin
      line_i[slot(entry, NumTrk)*LineWidth+:LineWidth] = entry_busy[entry] ?
          entry_line[entry] : {LineWidth{1'bx}};
      src_i[slot(entry, NumTrk)*NodeWidth+:NodeWidth] = entry_busy[entry] ?
          entry_src[entry] : {NodeWidth{1'bx}};
      txn_i[slot(entry, NumTrk)*TxnWidth+:TxnWidth] = entry_busy[entry] ?
          entry_txn[entry] : {TxnWidth{1'bx}};
      succ_i[slot(entry, NumTrk)*DbidWidth+:DbidWidth] = {DbidWidth{1'bx}};
      hold_busy[slot(entry, NumTrk)*DbidWidth+:DbidWidth] = entry_busy[entry] ?
          hold_o[slot(entry, NumTrk)*DbidWidth+:DbidWidth] : {DbidWidth{1'b0}};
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
      disabled_i   = 'x;
      req_valid_i  = 1'bx;
      req_i        = 'x;
      grant_pend_i = 'x;
      unreserve_i  = 'x;
      ackw_hold_i  = 'x;
      dat_room_i   = 'x;
      rsp_room_i   = 'x;
      ack_valid_i  = 1'bx;
      ack_src_i    = 'x;
      ack_txn_i    = 'x;
      ack_dbid_i   = 'x;
      hold_want_i  = 'x;
      done_i       = 'x;
      move_cand_i  = 'x;
      spec_iss_i   = 1'bx;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      disabled_i   = '0;
      req_valid_i  = 1'b0;
      req_i        = 'x;
      grant_pend_i = '0;
      unreserve_i  = '0;
      ackw_hold_i  = '0;
      dat_room_i   = '1;
      rsp_room_i   = '1;
      ack_valid_i  = 1'b0;
      ack_src_i    = 'x;
      ack_txn_i    = 'x;
      ack_dbid_i   = 'x;
      hold_want_i  = '0;
      done_i       = '0;
      move_cand_i  = '0;
      spec_iss_i   = 1'b0;
    end
  endtask

  reg     [  LineWidth-1:0] req_line [Requests];
  integer                   req_index[Requests];
  integer                   request;
  integer                   moved;
  reg     [AckIdxWidth-1:0] held;

  initial begin
    rst_n      = 1'b0;
    entry_busy = '0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // ReadShared requests to distinct lines, one every other cycle
    for (request = 0; request < Requests; request = request + 1) begin
      req_line[request] = {$urandom, $urandom} + LineWidth'(request);
      req_valid_i = 1'b1;
      req_i = {
        ReqReadShared,
        NodeWidth'(request),
        TxnWidth'(request + 1),
        {req_line[request], {LineOffWidth{1'b0}}},
        1'b0,
        3'd0,
        4'd0,
        1'b0
      };
      @(negedge clk);
      if (acc_valid_o !== 1'b1 || alloc_o !== (48'd1 << acc_idx_o)) begin
        errors = errors + 1;
        $display("ERROR request %0d not accepted (acc_valid %b alloc %h)", request, acc_valid_o,
                 alloc_o);
      end
      req_index[request] = acc_idx_o;
      next_cycle();
      entry_busy[req_index[request]] = 1'b1;
      entry_line[req_index[request]] = req_line[request];
      entry_src[req_index[request]]  = NodeWidth'(request);
      entry_txn[req_index[request]]  = TxnWidth'(request + 1);
      idle();
      next_cycle();
    end
    repeat (HoldCycles) next_cycle();

    // The first read reserves a CompAck-wait entry, then moves into it
    moved = req_index[0];
    hold_want_i[moved] = 1'b1;
    @(negedge clk);
    if (hold_set_o !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR entry %0d reserved no CompAck-wait entry", moved);
    end
    held = hold_idx_o;
    next_cycle();
    idle();
    next_cycle();
    if (hold_o[slot(moved, NumTrk)*DbidWidth+:DbidWidth] !== DbidWidth'(NumTrk + held)) begin
      errors = errors + 1;
      $display("ERROR entry %0d holds index %0d, not %0d", moved, hold_o[slot(moved, NumTrk
               )*DbidWidth+:DbidWidth], NumTrk + held);
    end
    move_cand_i[moved] = 1'b1;
    @(negedge clk);
    if (move_o[moved] !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR entry %0d did not move (move %h)", moved, move_o);
    end
    next_cycle();
    entry_busy[moved] = 1'b0;
    idle();
    repeat (HoldCycles) next_cycle();
    if (ackw_live_o === '0) begin
      errors = errors + 1;
      $display("ERROR no CompAck-wait entry live after the move");
    end

    // Its CompAck frees the entry
    ack_valid_i = 1'b1;
    ack_src_i   = NodeWidth'(0);
    ack_txn_i   = TxnWidth'(1);
    ack_dbid_i  = DbidWidth'(NumTrk + held);
    @(negedge clk);
    if (ackw_match_o !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR CompAck for index %0d matched no CompAck-wait entry", NumTrk + held);
    end
    next_cycle();
    idle();
    repeat (HoldCycles) next_cycle();
    if (ackw_live_o !== '0) begin
      errors = errors + 1;
      $display("ERROR CompAck-wait entries still live (%b)", ackw_live_o);
    end

    // The other requests complete
    for (request = 1; request < Requests; request = request + 1) begin
      done_i[req_index[request]] = 1'b1;
      next_cycle();
      entry_busy[req_index[request]] = 1'b0;
      idle();
      next_cycle();
    end
    repeat (DrainCycles) next_cycle();
    if (match_cycles != 1) begin
      errors = errors + 1;
      $display("ERROR %0d cycles with a CompAck match, expected one", match_cycles);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_trk_queue_gate: PASS");
    else $display("tb_crw_trk_queue_gate: FAIL");
    $finish;
  end

endmodule
