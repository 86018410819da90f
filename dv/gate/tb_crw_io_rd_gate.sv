// =============================================================================
// tb_crw_io_rd_gate.sv : reset from X on the crw_io_rd_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_io_rd_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Reads = 4;
  localparam int WaitCycles = 32;
  localparam int DrainCycles = 16;

  localparam int Entries = 16;
  localparam int EntryWidth = 4;
  localparam int LineWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int AxiIdWidth = 6;
  localparam int BeatWidth = 256;
  localparam int AxWidth = 79;
  localparam int RWidth = 266;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstReserved = 2'b11;
  localparam logic [2:0] AxiSize32 = 3'd5;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg                          ar_valid_i;
  reg  [          AxWidth-1:0] ar_i;
  wire                         ar_ready_o;
  wire                         r_valid_o;
  wire [           RWidth-1:0] r_o;
  reg                          r_ready_i;
  wire                         push_valid_o;
  wire [       EntryWidth-1:0] push_entry_o;
  wire [        LineWidth-1:0] push_line_o;
  wire [Entries*LineWidth-1:0] entry_line_o;
  reg                          take_valid_i;
  reg  [       EntryWidth-1:0] take_entry_i;
  reg                          fill_valid_i;
  reg  [       EntryWidth-1:0] fill_entry_i;
  reg                          fill_beat_i;
  reg  [        BeatWidth-1:0] fill_data_i;
  reg                          fill_poison_i;
  reg                          fail_valid_i;
  reg  [       EntryWidth-1:0] fail_entry_i;

  crw_io_rd_layout u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_valid_i   (ar_valid_i),
      .ar_i         (ar_i),
      .ar_ready_o   (ar_ready_o),
      .r_valid_o    (r_valid_o),
      .r_o          (r_o),
      .r_ready_i    (r_ready_i),
      .push_valid_o (push_valid_o),
      .push_entry_o (push_entry_o),
      .push_line_o  (push_line_o),
      .entry_line_o (entry_line_o),
      .take_valid_i (take_valid_i),
      .take_entry_i (take_entry_i),
      .fill_valid_i (fill_valid_i),
      .fill_entry_i (fill_entry_i),
      .fill_beat_i  (fill_beat_i),
      .fill_data_i  (fill_data_i),
      .fill_poison_i(fill_poison_i),
      .fail_valid_i (fail_valid_i),
      .fail_entry_i (fail_entry_i)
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

  // The line of an entry is read by the bridge from the cycle after its push
  // until its last R beat. The data of an error beat carries nothing, so it
  // is left out of the check.
  reg [Entries-1:0] entry_used;
  reg [Entries*LineWidth-1:0] entry_fields;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < Entries; entry = entry + 1) begin
      entry_fields[entry*LineWidth+:LineWidth] = entry_used[entry] ?
          entry_line_o[slice(entry, Entries)*LineWidth+:LineWidth] : {LineWidth{1'b0}};
    end
  end

  wire [RWidth-1:0] r_checked = {
    r_o[RWidth-1-:AxiIdWidth],
    (r_o[3:2] == AxiRespOkay) ? r_o[4+:BeatWidth] : {BeatWidth{1'b0}},
    r_o[3:0]
  };

  wire [2:0] control = {ar_ready_o, r_valid_o, push_valid_o};

  wire [RWidth+EntryWidth+LineWidth+Entries*LineWidth-1:0] qualified = {
    r_valid_o ? r_checked : {RWidth{1'b0}},
    push_valid_o ? {push_entry_o, push_line_o} : {(EntryWidth + LineWidth) {1'b0}},
    entry_fields
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer pushes;
  integer beats;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    pushes         = 0;
    beats          = 0;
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
      if (r_valid_o === 1'b1) beats = beats + 1;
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
      ar_valid_i    = 1'bx;
      ar_i          = 'x;
      r_ready_i     = 1'bx;
      take_valid_i  = 1'bx;
      take_entry_i  = 'x;
      fill_valid_i  = 1'bx;
      fill_entry_i  = 'x;
      fill_beat_i   = 1'bx;
      fill_data_i   = 'x;
      fill_poison_i = 1'bx;
      fail_valid_i  = 1'bx;
      fail_entry_i  = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low, and R is always taken
  task automatic idle;
    begin
      ar_valid_i    = 1'b0;
      ar_i          = 'x;
      r_ready_i     = 1'b1;
      take_valid_i  = 1'b0;
      take_entry_i  = 'x;
      fill_valid_i  = 1'b0;
      fill_entry_i  = 'x;
      fill_beat_i   = 1'bx;
      fill_data_i   = 'x;
      fill_poison_i = 1'bx;
      fail_valid_i  = 1'b0;
      fail_entry_i  = 'x;
    end
  endtask

  reg     [ LineWidth-1:0] line      [Reads+4];
  reg     [EntryWidth-1:0] line_entry[Reads+4];
  reg     [ BeatWidth-1:0] data      [Reads+4] [2];
  reg     [AxiIdWidth-1:0] id        [Reads+4];
  reg     [    RWidth-1:0] beat_out;
  reg     [ BeatWidth-1:0] beat_data;
  integer                  read;
  integer                  beat;
  integer                  waited;

  // One AR of two 32-byte beats to one line, or one beat of a malformed burst
  task automatic send_ar(input integer index, input logic [AxiIdWidth-1:0] read_id,
                         input logic malformed);
    begin
      line[index] = {$urandom, $urandom} + LineWidth'(index);
      id[index] = read_id;
      ar_valid_i = 1'b1;
      ar_i = {
        read_id,
        {line[index], {LineOffWidth{1'b0}}},
        malformed ? 8'd0 : 8'd1,
        AxiSize32,
        malformed ? AxiBurstReserved : AxiBurstIncr,
        1'b0,
        4'd0,
        3'd0,
        4'd0
      };
      @(negedge clk);
      if (ar_ready_o !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR read %0d: AR not ready", index);
      end
      next_cycle();
      idle();
    end
  endtask

  // The walker pushes the line, and the bridge takes it for its request
  task automatic take_line(input integer index);
    begin
      waited = 0;
      @(negedge clk);
      while (push_valid_o !== 1'b1 && waited < WaitCycles) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WaitCycles || push_line_o !== line[index]) begin
        errors = errors + 1;
        $display("ERROR read %0d: push valid %b line %h, expected %h", index, push_valid_o,
                 push_line_o, line[index]);
      end
      line_entry[index] = push_entry_o;
      next_cycle();
      entry_used[line_entry[index]] = 1'b1;
      take_valid_i = 1'b1;
      take_entry_i = line_entry[index];
      next_cycle();
      idle();
      if (entry_line_o[slice(
              line_entry[index], Entries
          )*LineWidth+:LineWidth] !== line[index]) begin
        errors = errors + 1;
        $display("ERROR read %0d: entry %0d holds line %h", index, line_entry[index],
                 entry_line_o[slice(line_entry[index], Entries)*LineWidth+:LineWidth]);
      end
    end
  endtask

  task automatic fill_line(input integer index);
    begin
      for (beat = 0; beat < 2; beat = beat + 1) begin
        data[index][beat] = {8{$urandom}};
        fill_valid_i      = 1'b1;
        fill_entry_i      = line_entry[index];
        fill_beat_i       = beat[0];
        fill_data_i       = data[index][beat];
        fill_poison_i     = 1'b0;
        next_cycle();
      end
      idle();
    end
  endtask

  // Each R beat against its read. The data of an error beat is not compared.
  task automatic expect_r(input integer index, input integer count, input logic [1:0] resp,
                          input logic user, input logic zero_data);
    begin
      for (beat = 0; beat < count; beat = beat + 1) begin
        waited = 0;
        @(negedge clk);
        while (r_valid_o !== 1'b1 && waited < WaitCycles) begin
          waited = waited + 1;
          @(negedge clk);
        end
        if (resp == AxiRespOkay) beat_data = data[index][beat];
        else if (zero_data) beat_data = '0;
        else beat_data = r_o[4+:BeatWidth];
        beat_out = {id[index], beat_data, resp, beat == count - 1, user};
        if (waited == WaitCycles || r_o !== beat_out) begin
          errors = errors + 1;
          $display("ERROR read %0d: R beat %0d valid %b beat %h, expected %h", index, beat,
                   r_valid_o, r_o, beat_out);
        end
        next_cycle();
      end
      if (count == 2) entry_used[line_entry[index]] = 1'b0;
    end
  endtask

  initial begin
    rst_n      = 1'b0;
    entry_used = '0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Line reads of distinct IDs, each filled and returned
    for (read = 0; read < Reads; read = read + 1) begin
      send_ar(read, AxiIdWidth'(read + 1), 1'b0);
      take_line(read);
      fill_line(read);
      expect_r(read, 2, AxiRespOkay, 1'b0, 1'b0);
    end

    // Two reads of one ID return in AR order when the younger one fills first
    send_ar(Reads, AxiIdWidth'(9), 1'b0);
    take_line(Reads);
    send_ar(Reads + 1, AxiIdWidth'(9), 1'b0);
    take_line(Reads + 1);
    fill_line(Reads + 1);
    repeat (4) next_cycle();
    fill_line(Reads);
    expect_r(Reads, 2, AxiRespOkay, 1'b0, 1'b0);
    expect_r(Reads + 1, 2, AxiRespOkay, 1'b0, 1'b0);

    // An error completion ends a read with poisoned error beats
    send_ar(Reads + 2, AxiIdWidth'(12), 1'b0);
    take_line(Reads + 2);
    fail_valid_i = 1'b1;
    fail_entry_i = line_entry[Reads+2];
    next_cycle();
    idle();
    expect_r(Reads + 2, 2, AxiRespSlvErr, 1'b1, 1'b0);

    // A malformed burst pushes no line and answers one error beat of zeros
    send_ar(Reads + 3, AxiIdWidth'(13), 1'b1);
    expect_r(Reads + 3, 1, AxiRespSlvErr, 1'b0, 1'b1);

    repeat (DrainCycles) next_cycle();
    if (ar_ready_o !== 1'b1 || r_valid_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR at the end AR ready %b, R valid %b", ar_ready_o, r_valid_o);
    end
    if (pushes != Reads + 3 || beats != 2 * (Reads + 3) + 1) begin
      errors = errors + 1;
      $display("ERROR %0d pushes and %0d R beats, expected %0d and %0d", pushes, beats, Reads + 3,
               2 * (Reads + 3) + 1);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_io_rd_gate: PASS");
    else $display("tb_crw_io_rd_gate: FAIL");
    $finish;
  end

endmodule
