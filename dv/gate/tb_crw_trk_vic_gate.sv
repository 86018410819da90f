// =============================================================================
// tb_crw_trk_vic_gate.sv : reset from X on the crw_trk_vic_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_trk_vic_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Commands = 3;
  localparam int HoldCycles = 8;
  localparam int DrainCycles = 16;

  localparam int NumTrk = 48;
  localparam int NumAck = 8;
  localparam int NumNode = NumTrk + NumAck;
  localparam int NumVic = 4;
  localparam int VicBase = 44;
  localparam int VicIdxWidth = 2;
  localparam int LineWidth = 42;
  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int DbidWidth = 6;
  localparam int ResWidth = 43;
  localparam int MntReqWidth = 56;
  localparam int KindWidth = 4;
  localparam int WayWidth = 4;
  localparam int Cores = 16;
  localparam int OwnWidth = 2;
  localparam int CoreIdxWidth = 4;

  localparam logic [KindWidth-1:0] MntPassClean = 4'd1;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg  [           NumTrk-1:0] busy_i;
  reg  [           NumTrk-1:0] pass_i;
  reg  [           NumTrk-1:0] passed_i;
  reg  [           NumTrk-1:0] dbid_sent_i;
  reg  [           NumTrk-1:0] done_i;
  reg  [          NumNode-1:0] node_live_i;
  reg  [NumNode*LineWidth-1:0] node_line_i;
  reg  [           NumAck-1:0] ackw_live_i;
  reg                          iss_fire_i;
  reg                          res_valid_i;
  reg  [         ResWidth-1:0] res_i;
  reg  [        AddrWidth-1:0] vic_addr_i;
  reg  [            Cores-1:0] vic_targets_i;
  reg  [         OwnWidth-1:0] vic_own_i;
  reg  [     CoreIdxWidth-1:0] vic_owner_i;
  wire                         vic_free_o;
  wire [        DbidWidth-1:0] vic_trk_o;
  reg                          mnt_valid_i;
  reg  [      MntReqWidth-1:0] mnt_req_i;
  wire                         mnt_ready_o;
  wire                         mnt_live_o;
  wire [           NumTrk-1:0] vic_alloc_o;
  wire [           NumTrk-1:0] mnt_alloc_o;
  wire [ NumVic*LineWidth-1:0] alloc_line_o;
  wire [           NumTrk-1:0] self_o;
  wire [           NumTrk-1:0] resume_o;
  wire [        KindWidth-1:0] res_kind_o;
  wire [           NumTrk-1:0] vic_wait_o;
  wire [           NumTrk-1:0] blocked_o;
  wire [           NumTrk-1:0] vic_hold_o;
  wire [           NumTrk-1:0] line_vic_o;
  wire [           NumVic-1:0] vic_live_o;
  wire [ NumVic*LineWidth-1:0] vic_line_o;
  wire [           NumTrk-1:0] vic_first_o;
  reg  [      VicIdxWidth-1:0] sel_i;
  wire [     LineOffWidth-1:0] sel_offset_o;
  wire [            Cores-1:0] sel_targets_o;
  wire [         OwnWidth-1:0] sel_own_o;
  wire [     CoreIdxWidth-1:0] sel_owner_o;
  wire [        KindWidth-1:0] sel_kind_o;
  wire [         WayWidth-1:0] sel_way_o;
  wire                         claim_o;

  crw_trk_vic_layout u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy_i       (busy_i),
      .pass_i       (pass_i),
      .passed_i     (passed_i),
      .dbid_sent_i  (dbid_sent_i),
      .done_i       (done_i),
      .node_live_i  (node_live_i),
      .node_line_i  (node_line_i),
      .ackw_live_i  (ackw_live_i),
      .iss_fire_i   (iss_fire_i),
      .res_valid_i  (res_valid_i),
      .res_i        (res_i),
      .vic_addr_i   (vic_addr_i),
      .vic_targets_i(vic_targets_i),
      .vic_own_i    (vic_own_i),
      .vic_owner_i  (vic_owner_i),
      .vic_free_o   (vic_free_o),
      .vic_trk_o    (vic_trk_o),
      .mnt_valid_i  (mnt_valid_i),
      .mnt_req_i    (mnt_req_i),
      .mnt_ready_o  (mnt_ready_o),
      .mnt_live_o   (mnt_live_o),
      .vic_alloc_o  (vic_alloc_o),
      .mnt_alloc_o  (mnt_alloc_o),
      .alloc_line_o (alloc_line_o),
      .self_o       (self_o),
      .resume_o     (resume_o),
      .res_kind_o   (res_kind_o),
      .vic_wait_o   (vic_wait_o),
      .blocked_o    (blocked_o),
      .vic_hold_o   (vic_hold_o),
      .line_vic_o   (line_vic_o),
      .vic_live_o   (vic_live_o),
      .vic_line_o   (vic_line_o),
      .vic_first_o  (vic_first_o),
      .sel_i        (sel_i),
      .sel_offset_o (sel_offset_o),
      .sel_targets_o(sel_targets_o),
      .sel_own_o    (sel_own_o),
      .sel_owner_o  (sel_owner_o),
      .sel_kind_o   (sel_kind_o),
      .sel_way_o    (sel_way_o),
      .claim_o      (claim_o)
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
  wire [NumTrk*10+NumVic+4-1:0] control = {
    vic_free_o,
    mnt_ready_o,
    mnt_live_o,
    vic_alloc_o,
    mnt_alloc_o,
    self_o,
    resume_o,
    vic_wait_o,
    blocked_o,
    vic_hold_o,
    line_vic_o,
    vic_live_o,
    vic_first_o,
    claim_o
  };

  // Fields read only with their valids: the free tracker, the line of a live
  // victim tracker and the fields of the tracker that sel_i names while busy
  reg [NumVic*LineWidth-1:0] live_lines;
  integer vic;

  always @(*) begin
    for (vic = 0; vic < NumVic; vic = vic + 1) begin
      live_lines[slot(vic, NumVic)*LineWidth+:LineWidth] = vic_live_o[vic] ?
          vic_line_o[slot(vic, NumVic)*LineWidth+:LineWidth] : {LineWidth{1'b0}};
    end
  end

  wire sel_busy = busy_i[VicBase+sel_i];

  wire [DbidWidth+NumVic*LineWidth+KindWidth+WayWidth+LineOffWidth-1:0] qualified = {
    vic_free_o ? vic_trk_o : {DbidWidth{1'b0}},
    live_lines,
    sel_busy ? {sel_kind_o, sel_way_o, sel_offset_o} : {(KindWidth + WayWidth + LineOffWidth) {1'b0}}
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
      busy_i        = 'x;
      pass_i        = 'x;
      passed_i      = 'x;
      dbid_sent_i   = 'x;
      done_i        = 'x;
      node_live_i   = 'x;
      ackw_live_i   = 'x;
      iss_fire_i    = 1'bx;
      res_valid_i   = 1'bx;
      res_i         = 'x;
      vic_addr_i    = 'x;
      vic_targets_i = 'x;
      vic_own_i     = 'x;
      vic_owner_i   = 'x;
      mnt_valid_i   = 1'bx;
      mnt_req_i     = 'x;
      sel_i         = 'x;
    end
  endtask

  // The victim trackers' lines come back through the line queue's node
  // lines, which crw_trk_state fills from alloc_line_o
  reg     [LineWidth-1:0] node_line[NumVic];
  integer                 node;

  always @(*) begin
    node_line_i = 'x;
    for (node = 0; node < NumVic; node = node + 1) begin
      if (busy_i[VicBase+node] === 1'b1)
        node_line_i[slot(VicBase+node, NumNode)*LineWidth+:LineWidth] = node_line[node];
    end
  end

  // No tracker busy and no line queue node live; the data inputs stay unknown
  task automatic idle;
    begin
      pass_i        = '0;
      passed_i      = '0;
      dbid_sent_i   = '0;
      done_i        = '0;
      node_live_i   = '0;
      ackw_live_i   = '0;
      iss_fire_i    = 1'b0;
      res_valid_i   = 1'b0;
      res_i         = 'x;
      vic_addr_i    = 'x;
      vic_targets_i = 'x;
      vic_own_i     = 'x;
      vic_owner_i   = 'x;
      mnt_valid_i   = 1'b0;
      mnt_req_i     = 'x;
    end
  endtask

  reg     [LineWidth-1:0] command_line[Commands];
  integer                 command;
  integer                 taken       [Commands];
  integer                 slot_used;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n  = 1'b1;
    busy_i = '0;
    sel_i  = '0;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Clean-by-range commands to distinct lines. The entries' busy bits stand
    // in for crw_trk_state from the cycle after each allocation.
    for (command = 0; command < Commands; command = command + 1) begin
      mnt_valid_i = 1'b1;
      command_line[command] = LineWidth'({$urandom, $urandom});
      mnt_req_i = {MntPassClean, command_line[command], {LineOffWidth{1'b0}}, WayWidth'(0)};
      @(negedge clk);
      taken[command] = -1;
      for (slot_used = 0; slot_used < NumVic; slot_used = slot_used + 1)
      if (mnt_alloc_o[VicBase+slot_used] === 1'b1) taken[command] = slot_used;
      if (mnt_ready_o !== 1'b1 || taken[command] < 0) begin
        errors = errors + 1;
        $display("ERROR command %0d not taken (ready %b alloc %h)", command, mnt_ready_o,
                 mnt_alloc_o);
      end
      next_cycle();
      if (taken[command] >= 0) begin
        busy_i[VicBase+taken[command]] = 1'b1;
        node_line[taken[command]] = command_line[command];
      end
      idle();
      repeat (HoldCycles) next_cycle();
    end

    // Each tracker's fields, then its completion
    for (command = 0; command < Commands; command = command + 1) begin
      if (taken[command] >= 0) begin
        sel_i = VicIdxWidth'(taken[command]);
        @(negedge clk);
        if (sel_kind_o !== MntPassClean || mnt_live_o !== 1'b1) begin
          errors = errors + 1;
          $display("ERROR tracker %0d kind %h live %b", taken[command], sel_kind_o, mnt_live_o);
        end
        next_cycle();
        done_i[VicBase+taken[command]] = 1'b1;
        next_cycle();
        busy_i[VicBase+taken[command]] = 1'b0;
        idle();
        repeat (HoldCycles) next_cycle();
      end
    end
    if (mnt_live_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR maintenance still live after the last completion");
    end
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_trk_vic_gate: PASS");
    else $display("tb_crw_trk_vic_gate: FAIL");
    $finish;
  end

endmodule
