// =============================================================================
// tb_crw_io_queue_gate.sv : reset from X on the crw_io_queue_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_io_queue_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int WaitCycles = 4;
  localparam int DrainCycles = 16;

  localparam int Entries = 16;
  localparam int EntryWidth = 4;
  localparam int Queues = 8;
  localparam int QueueWidth = 3;
  localparam int SlotWidth = 4;
  localparam int LineWidth = 42;
  localparam int Read = 0;
  localparam int Write = 1;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg                          rd_push_valid_i;
  reg  [       QueueWidth-1:0] rd_push_queue_i;
  reg  [       EntryWidth-1:0] rd_push_entry_i;
  reg  [        LineWidth-1:0] rd_push_line_i;
  reg                          rd_push_wait_i;
  reg  [        SlotWidth-1:0] rd_push_wait_slot_i;
  reg  [Entries*LineWidth-1:0] rd_entry_line_i;
  wire [           Queues-1:0] rd_pick_valid_o;
  wire [Queues*EntryWidth-1:0] rd_pick_entry_o;
  reg                          rd_pop_valid_i;
  reg  [       QueueWidth-1:0] rd_pop_queue_i;
  reg                          wr_push_valid_i;
  reg  [       QueueWidth-1:0] wr_push_queue_i;
  reg  [       EntryWidth-1:0] wr_push_entry_i;
  reg  [        LineWidth-1:0] wr_push_line_i;
  reg                          wr_push_wait_i;
  reg  [        SlotWidth-1:0] wr_push_wait_slot_i;
  reg  [Entries*LineWidth-1:0] wr_entry_line_i;
  reg  [          Entries-1:0] wr_hold_i;
  wire [           Queues-1:0] wr_pick_valid_o;
  wire [Queues*EntryWidth-1:0] wr_pick_entry_o;
  reg                          wr_pop_valid_i;
  reg  [       QueueWidth-1:0] wr_pop_queue_i;
  reg                          issue_valid_i;
  reg  [        LineWidth-1:0] issue_line_i;
  reg  [        SlotWidth-1:0] issue_slot_i;
  reg  [          Entries-1:0] free_i;

  crw_io_queue_layout u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rd_push_valid_i    (rd_push_valid_i),
      .rd_push_queue_i    (rd_push_queue_i),
      .rd_push_entry_i    (rd_push_entry_i),
      .rd_push_line_i     (rd_push_line_i),
      .rd_push_wait_i     (rd_push_wait_i),
      .rd_push_wait_slot_i(rd_push_wait_slot_i),
      .rd_entry_line_i    (rd_entry_line_i),
      .rd_pick_valid_o    (rd_pick_valid_o),
      .rd_pick_entry_o    (rd_pick_entry_o),
      .rd_pop_valid_i     (rd_pop_valid_i),
      .rd_pop_queue_i     (rd_pop_queue_i),
      .wr_push_valid_i    (wr_push_valid_i),
      .wr_push_queue_i    (wr_push_queue_i),
      .wr_push_entry_i    (wr_push_entry_i),
      .wr_push_line_i     (wr_push_line_i),
      .wr_push_wait_i     (wr_push_wait_i),
      .wr_push_wait_slot_i(wr_push_wait_slot_i),
      .wr_entry_line_i    (wr_entry_line_i),
      .wr_hold_i          (wr_hold_i),
      .wr_pick_valid_o    (wr_pick_valid_o),
      .wr_pick_entry_o    (wr_pick_entry_o),
      .wr_pop_valid_i     (wr_pop_valid_i),
      .wr_pop_queue_i     (wr_pop_queue_i),
      .issue_valid_i      (issue_valid_i),
      .issue_line_i       (issue_line_i),
      .issue_slot_i       (issue_slot_i),
      .free_i             (free_i)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Element 0 of an unpacked port array is the most significant slice of
  // its flat netlist vector
  function automatic integer slice(input integer index, input integer count);
    slice = count - 1 - index;
  endfunction

  reg [Queues*EntryWidth-1:0] rd_picked;
  reg [Queues*EntryWidth-1:0] wr_picked;
  integer queue;

  always @(*) begin
    for (queue = 0; queue < Queues; queue = queue + 1) begin
      rd_picked[queue*EntryWidth+:EntryWidth] = rd_pick_valid_o[queue] ?
          rd_pick_entry_o[slice(queue, Queues)*EntryWidth+:EntryWidth] : {EntryWidth{1'b0}};
      wr_picked[queue*EntryWidth+:EntryWidth] = wr_pick_valid_o[queue] ?
          wr_pick_entry_o[slice(queue, Queues)*EntryWidth+:EntryWidth] : {EntryWidth{1'b0}};
    end
  end

  wire [2*Queues-1:0] control = {rd_pick_valid_o, wr_pick_valid_o};
  wire [2*Queues*EntryWidth-1:0] qualified = {rd_picked, wr_picked};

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
              "ERROR cycle %0d: unknown outputs, control %b qualified %h", cycle, control, qualified
          );
      end
    end
  end

  // =========================================================================
  // Entry model
  // =========================================================================

  // The owners stand in for crw_io_rd and crw_io_wr. An entry's line is
  // given from the cycle after its push until its pop and stays unknown
  // otherwise, as the owners' line registers have no reset.
  reg     [  Entries-1:0] queued    [2];
  reg     [LineWidth-1:0] entry_line[2] [Entries];
  integer                 entry;

  always @(*) begin
    for (entry = 0; entry < Entries; entry = entry + 1) begin
      rd_entry_line_i[slice(entry, Entries)*LineWidth+:LineWidth] = queued[Read][entry] ?
          entry_line[Read][entry] : {LineWidth{1'bx}};
      wr_entry_line_i[slice(entry, Entries)*LineWidth+:LineWidth] = queued[Write][entry] ?
          entry_line[Write][entry] : {LineWidth{1'bx}};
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
      rd_push_valid_i     = 1'bx;
      rd_push_queue_i     = 'x;
      rd_push_entry_i     = 'x;
      rd_push_line_i      = 'x;
      rd_push_wait_i      = 1'bx;
      rd_push_wait_slot_i = 'x;
      rd_pop_valid_i      = 1'bx;
      rd_pop_queue_i      = 'x;
      wr_push_valid_i     = 1'bx;
      wr_push_queue_i     = 'x;
      wr_push_entry_i     = 'x;
      wr_push_line_i      = 'x;
      wr_push_wait_i      = 1'bx;
      wr_push_wait_slot_i = 'x;
      wr_hold_i           = 'x;
      wr_pop_valid_i      = 1'bx;
      wr_pop_queue_i      = 'x;
      issue_valid_i       = 1'bx;
      issue_line_i        = 'x;
      issue_slot_i        = 'x;
      free_i              = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      rd_push_valid_i     = 1'b0;
      rd_push_queue_i     = 'x;
      rd_push_entry_i     = 'x;
      rd_push_line_i      = 'x;
      rd_push_wait_i      = 1'bx;
      rd_push_wait_slot_i = 'x;
      rd_pop_valid_i      = 1'b0;
      rd_pop_queue_i      = 'x;
      wr_push_valid_i     = 1'b0;
      wr_push_queue_i     = 'x;
      wr_push_entry_i     = 'x;
      wr_push_line_i      = 'x;
      wr_push_wait_i      = 1'bx;
      wr_push_wait_slot_i = 'x;
      wr_hold_i           = '0;
      wr_pop_valid_i      = 1'b0;
      wr_pop_queue_i      = 'x;
      issue_valid_i       = 1'b0;
      issue_line_i        = 'x;
      issue_slot_i        = 'x;
      free_i              = '0;
    end
  endtask

  reg [LineWidth-1:0] line[Entries];

  task automatic push(input integer side, input integer index, input integer target,
                      input logic wait_line, input integer wait_slot);
    begin
      if (side == Read) begin
        rd_push_valid_i     = 1'b1;
        rd_push_queue_i     = QueueWidth'(target);
        rd_push_entry_i     = EntryWidth'(index);
        rd_push_line_i      = line[index];
        rd_push_wait_i      = wait_line;
        rd_push_wait_slot_i = SlotWidth'(wait_slot);
      end else begin
        wr_push_valid_i     = 1'b1;
        wr_push_queue_i     = QueueWidth'(target);
        wr_push_entry_i     = EntryWidth'(index);
        wr_push_line_i      = line[index];
        wr_push_wait_i      = wait_line;
        wr_push_wait_slot_i = SlotWidth'(wait_slot);
      end
      next_cycle();
      queued[side][index]     = 1'b1;
      entry_line[side][index] = line[index];
      idle();
    end
  endtask

  // A pop of a queue's offer, with the request that the bridge issues for it
  task automatic pop(input integer side, input integer target, input integer index,
                     input integer slot);
    begin
      if (side == Read) begin
        rd_pop_valid_i = 1'b1;
        rd_pop_queue_i = QueueWidth'(target);
      end else begin
        wr_pop_valid_i = 1'b1;
        wr_pop_queue_i = QueueWidth'(target);
      end
      issue_valid_i = 1'b1;
      issue_line_i  = line[index];
      issue_slot_i  = SlotWidth'(slot);
      next_cycle();
      queued[side][index] = 1'b0;
      idle();
    end
  endtask

  // The offers of one side against the expected queues and entries, with
  // the inputs of the cycle held
  task automatic expect_picks(input integer side, input logic [Queues-1:0] valid,
                              input logic [Queues*EntryWidth-1:0] picks, input integer step);
    begin
      @(negedge clk);
      if (side == Read ? (rd_pick_valid_o !== valid || rd_picked !== picks) :
                         (wr_pick_valid_o !== valid || wr_picked !== picks)) begin
        errors = errors + 1;
        $display("ERROR step %0d: %s offers %b entries %h, expected %b entries %h", step,
                 side == Read ? "read" : "write", side == Read ? rd_pick_valid_o : wr_pick_valid_o,
                 side == Read ? rd_picked : wr_picked, valid, picks);
      end
      next_cycle();
    end
  endtask

  function automatic logic [Queues*EntryWidth-1:0] pick_of(input integer target,
                                                           input integer index);
    reg [Queues*EntryWidth-1:0] value;
    begin
      value   = index;
      pick_of = value << (target * EntryWidth);
    end
  endfunction

  integer index;
  integer waited;

  initial begin
    rst_n         = 1'b0;
    queued[Read]  = '0;
    queued[Write] = '0;
    for (index = 0; index < Entries; index = index + 1) begin
      line[index] = {$urandom, $urandom} + LineWidth'(index);
    end
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Four reads into four slice queues, each offered at once
    for (index = 0; index < 4; index = index + 1) push(Read, index, index, 1'b0, 0);
    expect_picks(Read, 8'h0f, pick_of(1, 1) | pick_of(2, 2) | pick_of(3, 3), 1);
    expect_picks(Write, 8'h00, '0, 1);

    // A younger read of slice 0 waits behind the older one
    push(Read, 4, 0, 1'b0, 0);
    expect_picks(Read, 8'h0f, pick_of(1, 1) | pick_of(2, 2) | pick_of(3, 3), 2);
    pop(Read, 0, 0, 0);
    expect_picks(Read, 8'h0f, pick_of(0, 4) | pick_of(1, 1) | pick_of(2, 2) | pick_of(3, 3), 3);
    for (index = 1; index < 4; index = index + 1) pop(Read, index, index, 2 * index);
    pop(Read, 0, 4, 1);
    expect_picks(Read, 8'h00, '0, 4);
    free_i = 16'h0057;
    next_cycle();
    idle();

    // A write that waits on the slot of its line is offered once the slot is
    // freed, and not while its owner holds it back
    push(Write, 5, 4, 1'b1, 8);
    for (waited = 0; waited < WaitCycles; waited = waited + 1) expect_picks(Write, 8'h00, '0, 5);
    free_i[8] = 1'b1;
    next_cycle();
    idle();
    expect_picks(Write, 8'h10, pick_of(4, 5), 6);
    wr_hold_i[5] = 1'b1;
    expect_picks(Write, 8'h00, '0, 7);
    idle();
    expect_picks(Write, 8'h10, pick_of(4, 5), 8);

    // A read issued for the line of a queued write makes the write wait
    push(Write, 6, 5, 1'b0, 0);
    line[7] = line[6];
    push(Read, 7, 5, 1'b0, 0);
    expect_picks(Write, 8'h30, pick_of(4, 5) | pick_of(5, 6), 9);
    expect_picks(Read, 8'h20, pick_of(5, 7), 9);
    pop(Read, 5, 7, 10);
    expect_picks(Write, 8'h10, pick_of(4, 5), 10);
    free_i[10] = 1'b1;
    next_cycle();
    idle();
    expect_picks(Write, 8'h30, pick_of(4, 5) | pick_of(5, 6), 11);
    pop(Write, 4, 5, 8);
    pop(Write, 5, 6, 11);
    expect_picks(Write, 8'h00, '0, 12);
    expect_picks(Read, 8'h00, '0, 12);

    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_io_queue_gate: PASS");
    else $display("tb_crw_io_queue_gate: FAIL");
    $finish;
  end

endmodule
