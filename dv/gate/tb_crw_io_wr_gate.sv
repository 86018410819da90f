// =============================================================================
// tb_crw_io_wr_gate.sv : reset from X on the crw_io_wr_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_io_wr_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Writes = 4;
  localparam int WaitCycles = 32;
  localparam int DrainCycles = 16;

  localparam int Slots = 16;
  localparam int SlotWidth = 4;
  localparam int BurstWidth = 3;
  localparam int LineWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int AxiIdWidth = 6;
  localparam int BeatWidth = 256;
  localparam int BeatBytes = 32;
  localparam int AxWidth = 79;
  localparam int WWidth = 290;
  localparam int BWidth = 8;
  localparam int DatWidth = 323;

  localparam logic [NodeWidth-1:0] IoNode = 5'd16;
  localparam logic [NodeWidth-1:0] HomeNode = 5'd24;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32 = 3'd5;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] DatWriteData = 2'd1;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                         clk;
  reg                         rst_n;
  reg  [       NodeWidth-1:0] node_i;
  reg                         aw_valid_i;
  reg  [         AxWidth-1:0] aw_i;
  wire                        aw_ready_o;
  reg                         w_valid_i;
  reg  [          WWidth-1:0] w_i;
  wire                        w_ready_o;
  wire                        b_valid_o;
  wire [          BWidth-1:0] b_o;
  reg                         b_ready_i;
  wire                        push_valid_o;
  wire [       SlotWidth-1:0] push_slot_o;
  wire [       LineWidth-1:0] push_line_o;
  wire [ Slots*LineWidth-1:0] slot_line_o;
  wire [Slots*BurstWidth-1:0] slot_burst_o;
  wire [           Slots-1:0] slot_full_o;
  wire [           Slots-1:0] slot_hold_o;
  reg                         take_valid_i;
  reg  [       SlotWidth-1:0] take_slot_i;
  reg                         comp_valid_i;
  reg  [      BurstWidth-1:0] comp_burst_i;
  reg                         comp_err_i;
  reg                         drop_valid_i;
  reg  [       SlotWidth-1:0] drop_slot_i;
  reg                         dbid_valid_i;
  reg  [       SlotWidth-1:0] dbid_slot_i;
  reg  [       DbidWidth-1:0] dbid_i;
  reg  [       NodeWidth-1:0] dbid_src_i;
  reg  [        TxnWidth-1:0] dbid_txn_i;
  reg                         dat_credit_i;
  wire                        dat_take_o;
  wire                        dat_valid_o;
  wire [        DatWidth-1:0] dat_o;

  crw_io_wr_layout u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (node_i),
      .aw_valid_i  (aw_valid_i),
      .aw_i        (aw_i),
      .aw_ready_o  (aw_ready_o),
      .w_valid_i   (w_valid_i),
      .w_i         (w_i),
      .w_ready_o   (w_ready_o),
      .b_valid_o   (b_valid_o),
      .b_o         (b_o),
      .b_ready_i   (b_ready_i),
      .push_valid_o(push_valid_o),
      .push_slot_o (push_slot_o),
      .push_line_o (push_line_o),
      .slot_line_o (slot_line_o),
      .slot_burst_o(slot_burst_o),
      .slot_full_o (slot_full_o),
      .slot_hold_o (slot_hold_o),
      .take_valid_i(take_valid_i),
      .take_slot_i (take_slot_i),
      .comp_valid_i(comp_valid_i),
      .comp_burst_i(comp_burst_i),
      .comp_err_i  (comp_err_i),
      .drop_valid_i(drop_valid_i),
      .drop_slot_i (drop_slot_i),
      .dbid_valid_i(dbid_valid_i),
      .dbid_slot_i (dbid_slot_i),
      .dbid_i      (dbid_i),
      .dbid_src_i  (dbid_src_i),
      .dbid_txn_i  (dbid_txn_i),
      .dat_credit_i(dat_credit_i),
      .dat_take_o  (dat_take_o),
      .dat_valid_o (dat_valid_o),
      .dat_o       (dat_o)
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

  // The fields of a slot are read by the bridge only while its line is
  // queued, from the cycle after its push to its take
  reg [Slots-1:0] slot_queued;
  reg [Slots*(LineWidth+BurstWidth+2)-1:0] slot_fields;
  integer field_slot;

  always @(*) begin
    for (field_slot = 0; field_slot < Slots; field_slot = field_slot + 1) begin
      slot_fields[field_slot*(LineWidth+BurstWidth+2)+:LineWidth+BurstWidth+2] =
          slot_queued[field_slot] ? {
        slot_line_o[slice(field_slot, Slots)*LineWidth+:LineWidth],
          slot_burst_o[slice(field_slot, Slots)*BurstWidth+:BurstWidth], slot_full_o[field_slot],
          slot_hold_o[field_slot]} : {(LineWidth + BurstWidth + 2) {1'b0}};
    end
  end

  wire [5:0] control = {aw_ready_o, w_ready_o, b_valid_o, push_valid_o, dat_take_o, dat_valid_o};

  wire [BWidth+SlotWidth+LineWidth+DatWidth+Slots*(LineWidth+BurstWidth+2)-1:0] qualified = {
    b_valid_o ? b_o : {BWidth{1'b0}},
    push_valid_o ? {push_slot_o, push_line_o} : {(SlotWidth + LineWidth) {1'b0}},
    dat_valid_o ? dat_o : {DatWidth{1'b0}},
    slot_fields
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer pushes;
  integer beats;
  integer responses;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    pushes         = 0;
    beats          = 0;
    responses      = 0;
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
      if (push_valid_o === 1'b1) pushes = pushes + 1;
      if (dat_valid_o === 1'b1) beats = beats + 1;
      if (b_valid_o === 1'b1) responses = responses + 1;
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
      aw_valid_i   = 1'bx;
      aw_i         = 'x;
      w_valid_i    = 1'bx;
      w_i          = 'x;
      b_ready_i    = 1'bx;
      take_valid_i = 1'bx;
      take_slot_i  = 'x;
      comp_valid_i = 1'bx;
      comp_burst_i = 'x;
      comp_err_i   = 1'bx;
      drop_valid_i = 1'bx;
      drop_slot_i  = 'x;
      dbid_valid_i = 1'bx;
      dbid_slot_i  = 'x;
      dbid_i       = 'x;
      dbid_src_i   = 'x;
      dbid_txn_i   = 'x;
      dat_credit_i = 1'bx;
    end
  endtask

  // Data inputs stay unknown while their valid is low. The DAT credit is
  // always available and B is always taken.
  task automatic idle;
    begin
      aw_valid_i   = 1'b0;
      aw_i         = 'x;
      w_valid_i    = 1'b0;
      w_i          = 'x;
      b_ready_i    = 1'b1;
      take_valid_i = 1'b0;
      take_slot_i  = 'x;
      comp_valid_i = 1'b0;
      comp_burst_i = 'x;
      comp_err_i   = 1'bx;
      drop_valid_i = 1'b0;
      drop_slot_i  = 'x;
      dbid_valid_i = 1'b0;
      dbid_slot_i  = 'x;
      dbid_i       = 'x;
      dbid_src_i   = 'x;
      dbid_txn_i   = 'x;
      dat_credit_i = 1'b1;
    end
  endtask

  reg     [ LineWidth-1:0] line   [Writes+2];
  reg     [ BeatWidth-1:0] data   [       2];
  reg     [ SlotWidth-1:0] slot;
  reg     [BurstWidth-1:0] burst;
  reg     [  DatWidth-1:0] flit;
  integer                  write;
  integer                  beat;
  integer                  waited;

  // One burst of two 32-byte beats to one line, W beats sent as soon as
  // they are taken
  task automatic send_burst(input integer index, input logic [BeatBytes-1:0] strb);
    begin
      line[index] = {$urandom, $urandom} + LineWidth'(index);
      aw_valid_i = 1'b1;
      aw_i = {
        AxiIdWidth'(index + 1),
        {line[index], {LineOffWidth{1'b0}}},
        8'd1,
        AxiSize32,
        AxiBurstIncr,
        1'b0,
        4'd0,
        3'd0,
        4'd0
      };
      @(negedge clk);
      if (aw_ready_o !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR write %0d: AW not ready", index);
      end
      next_cycle();
      aw_valid_i = 1'b0;
      aw_i       = 'x;
      for (beat = 0; beat < 2; beat = beat + 1) begin
        data[beat] = {8{$urandom}};
        w_valid_i  = 1'b1;
        w_i        = {data[beat], strb, beat == 1, 1'b0};
        waited     = 0;
        @(negedge clk);
        while (w_ready_o !== 1'b1 && waited < WaitCycles) begin
          waited = waited + 1;
          @(negedge clk);
        end
        if (waited == WaitCycles) begin
          errors = errors + 1;
          $display("ERROR write %0d: W beat %0d not taken", index, beat);
        end
        next_cycle();
      end
      w_valid_i = 1'b0;
      w_i       = 'x;
    end
  endtask

  // The slot's line and burst, once its line has been pushed and queued
  task automatic take_push(input integer index);
    begin
      waited = 0;
      @(negedge clk);
      while (push_valid_o !== 1'b1 && waited < WaitCycles) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WaitCycles) begin
        errors = errors + 1;
        $display("ERROR write %0d: line not pushed", index);
      end
      slot = push_slot_o;
      if (push_line_o !== line[index]) begin
        errors = errors + 1;
        $display("ERROR write %0d: pushed line %h, expected %h", index, push_line_o, line[index]);
      end
      next_cycle();
      slot_queued[slot] = 1'b1;
      @(negedge clk);
      burst = slot_burst_o[slice(slot, Slots)*BurstWidth+:BurstWidth];
      if (slot_line_o[slice(
              slot, Slots
          )*LineWidth+:LineWidth] !== line[index] || slot_full_o[slot] !== 1'b1 ||
              slot_hold_o[slot] !== 1'b0) begin
        errors = errors + 1;
        $display("ERROR write %0d: slot %0d line %h full %b hold %b", index, slot,
                 slot_line_o[slice(slot, Slots)*LineWidth+:LineWidth], slot_full_o[slot],
                 slot_hold_o[slot]);
      end
      next_cycle();
      take_valid_i = 1'b1;
      take_slot_i  = slot;
      next_cycle();
      slot_queued[slot] = 1'b0;
      idle();
    end
  endtask

  task automatic expect_b(input integer index, input logic [1:0] resp);
    begin
      waited = 0;
      @(negedge clk);
      while (b_valid_o !== 1'b1 && waited < WaitCycles) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WaitCycles || b_o !== {AxiIdWidth'(index + 1), resp}) begin
        errors = errors + 1;
        $display("ERROR write %0d: B valid %b response %h, expected %h", index, b_valid_o, b_o, {
                 AxiIdWidth'(index + 1), resp});
      end
      next_cycle();
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    node_i      = IoNode;
    slot_queued = '0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Full-line writes, each taken, given a DBID, sent and completed
    for (write = 0; write < Writes; write = write + 1) begin
      send_burst(write, '1);
      take_push(write);
      dbid_valid_i = 1'b1;
      dbid_slot_i  = slot;
      dbid_i       = DbidWidth'(write + 8);
      dbid_src_i   = HomeNode;
      dbid_txn_i   = TxnWidth'(slot);
      next_cycle();
      idle();
      for (beat = 0; beat < 2; beat = beat + 1) begin
        waited = 0;
        @(negedge clk);
        while (dat_valid_o !== 1'b1 && waited < WaitCycles) begin
          waited = waited + 1;
          @(negedge clk);
        end
        flit = {
          DatWriteData,
          IoNode,
          HomeNode,
          TxnWidth'(slot),
          DbidWidth'(write + 8),
          3'd0,
          beat == 1,
          beat == 1,
          1'b0,
          1'b0,
          2'd0,
          {BeatBytes{1'b1}},
          data[beat]
        };
        if (waited == WaitCycles || dat_o !== flit) begin
          errors = errors + 1;
          $display("ERROR write %0d: WriteData beat %0d valid %b flit %h, expected %h", write,
                   beat, dat_valid_o, dat_o, flit);
        end
        next_cycle();
      end
      comp_valid_i = 1'b1;
      comp_burst_i = burst;
      comp_err_i   = 1'b0;
      next_cycle();
      idle();
      expect_b(write, AxiRespOkay);
    end

    // An error Comp without a DBID drops the slot and fails the burst
    send_burst(Writes, '1);
    take_push(Writes);
    comp_valid_i = 1'b1;
    comp_burst_i = burst;
    comp_err_i   = 1'b1;
    drop_valid_i = 1'b1;
    drop_slot_i  = slot;
    next_cycle();
    idle();
    expect_b(Writes, AxiRespSlvErr);

    // A burst without strobes makes no request and completes at once
    send_burst(Writes + 1, '0);
    expect_b(Writes + 1, AxiRespOkay);

    repeat (DrainCycles) next_cycle();
    if (aw_ready_o !== 1'b1 || w_ready_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR at the end AW ready %b, W ready %b", aw_ready_o, w_ready_o);
    end
    if (pushes != Writes + 1 || beats != 2 * Writes || responses != Writes + 2) begin
      errors = errors + 1;
      $display("ERROR %0d pushes, %0d WriteData beats and %0d B, expected %0d, %0d and %0d",
               pushes, beats, responses, Writes + 1, 2 * Writes, Writes + 2);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_io_wr_gate: PASS");
    else $display("tb_crw_io_wr_gate: FAIL");
    $finish;
  end

endmodule
