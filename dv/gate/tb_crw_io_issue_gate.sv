// =============================================================================
// tb_crw_io_issue_gate.sv : reset from X on the crw_io_issue_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_io_issue_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Reads = 4;
  localparam int ReqCredits = 12;
  localparam int DatCredits = 4;
  localparam int RspReturned = 4;
  localparam int DatReturned = 8;
  localparam int WaitCycles = 32;
  localparam int DrainCycles = 16;

  localparam int Slots = 16;
  localparam int SlotWidth = 4;
  localparam int BurstWidth = 3;
  localparam int LineWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int SliceWidth = 3;
  localparam int HashFields = 14;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int PartWidth = 3;
  localparam int BeatBytes = 32;
  localparam int ReqWidth = 74;
  localparam int SnpWidth = 77;
  localparam int RspWidth = 36;
  localparam int DatWidth = 323;

  // Flat layout of port_in_t, from its least significant field up
  localparam int InDatLsb = 3;
  localparam int InDatValid = InDatLsb + DatWidth;
  localparam int InRspLsb = InDatValid + 1;
  localparam int InRspValid = InRspLsb + RspWidth;
  localparam int InReqLsb = InRspValid + 1;
  localparam int InReqValid = InReqLsb + ReqWidth;
  localparam int InWidth = InReqValid + 1;
  localparam int OutWidth = 4 + DatWidth + 1 + RspWidth + 1 + SnpWidth + 1;

  localparam logic [NodeWidth-1:0] IoNode = 5'd16;
  localparam logic [NodeWidth-1:0] HomeNode = 5'd24;
  localparam logic [PartWidth-1:0] Part = 3'd5;
  localparam logic [3:0] ReqReadOnce = 4'd6;
  localparam logic [3:0] ReqWriteUniqueFull = 4'd7;
  localparam logic [3:0] ReqWriteUniquePtl = 4'd8;
  localparam logic [2:0] RspComp = 3'd0;
  localparam logic [2:0] RspDbid = 3'd1;
  localparam logic [1:0] DatCompData = 2'd0;
  localparam logic [1:0] DatWriteData = 2'd1;
  localparam logic [1:0] RespOk = 2'd0;
  localparam logic [1:0] RespErr = 2'd1;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                         clk;
  reg                         rst_n;
  reg  [       PartWidth-1:0] part_i;
  reg                         rd_push_valid_i;
  reg  [       SlotWidth-1:0] rd_push_entry_i;
  reg  [       LineWidth-1:0] rd_push_line_i;
  reg  [ Slots*LineWidth-1:0] rd_entry_line_i;
  wire                        rd_take_valid_o;
  wire [       SlotWidth-1:0] rd_take_entry_o;
  wire                        fill_valid_o;
  wire [       SlotWidth-1:0] fill_entry_o;
  wire                        fail_valid_o;
  wire [       SlotWidth-1:0] fail_entry_o;
  reg                         wr_push_valid_i;
  reg  [       SlotWidth-1:0] wr_push_slot_i;
  reg  [       LineWidth-1:0] wr_push_line_i;
  reg  [ Slots*LineWidth-1:0] wr_slot_line_i;
  reg  [Slots*BurstWidth-1:0] wr_slot_burst_i;
  reg  [           Slots-1:0] wr_slot_full_i;
  reg  [           Slots-1:0] wr_slot_hold_i;
  wire                        wr_take_valid_o;
  wire [       SlotWidth-1:0] wr_take_slot_o;
  wire                        comp_valid_o;
  wire [      BurstWidth-1:0] comp_burst_o;
  wire                        comp_err_o;
  wire                        drop_valid_o;
  wire                        dbid_valid_o;
  wire [       SlotWidth-1:0] dbid_slot_o;
  wire                        dat_credit_avail_o;
  reg                         dat_take_i;
  reg                         wdata_valid_i;
  reg  [        DatWidth-1:0] wdata_i;
  wire [         InWidth-1:0] port_o;
  wire [        OutWidth-1:0] port_i;

  reg                         snp_valid;
  reg  [        SnpWidth-1:0] snp;
  reg                         rsp_valid;
  reg  [        RspWidth-1:0] rsp;
  reg                         dat_valid;
  reg  [        DatWidth-1:0] dat;
  reg                         req_credit;
  reg                         dat_credit;

  assign port_i = {
    snp_valid, snp, rsp_valid, rsp, dat_valid, dat, req_credit, 1'b0, dat_credit, 1'b0
  };

  crw_io_issue_layout u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .part_i            (part_i),
      .rd_push_valid_i   (rd_push_valid_i),
      .rd_push_entry_i   (rd_push_entry_i),
      .rd_push_line_i    (rd_push_line_i),
      .rd_entry_line_i   (rd_entry_line_i),
      .rd_take_valid_o   (rd_take_valid_o),
      .rd_take_entry_o   (rd_take_entry_o),
      .fill_valid_o      (fill_valid_o),
      .fill_entry_o      (fill_entry_o),
      .fail_valid_o      (fail_valid_o),
      .fail_entry_o      (fail_entry_o),
      .wr_push_valid_i   (wr_push_valid_i),
      .wr_push_slot_i    (wr_push_slot_i),
      .wr_push_line_i    (wr_push_line_i),
      .wr_slot_line_i    (wr_slot_line_i),
      .wr_slot_burst_i   (wr_slot_burst_i),
      .wr_slot_full_i    (wr_slot_full_i),
      .wr_slot_hold_i    (wr_slot_hold_i),
      .wr_take_valid_o   (wr_take_valid_o),
      .wr_take_slot_o    (wr_take_slot_o),
      .comp_valid_o      (comp_valid_o),
      .comp_burst_o      (comp_burst_o),
      .comp_err_o        (comp_err_o),
      .drop_valid_o      (drop_valid_o),
      .dbid_valid_o      (dbid_valid_o),
      .dbid_slot_o       (dbid_slot_o),
      .dat_credit_avail_o(dat_credit_avail_o),
      .dat_take_i        (dat_take_i),
      .wdata_valid_i     (wdata_valid_i),
      .wdata_i           (wdata_i),
      .port_o            (port_o),
      .port_i            (port_i)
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

  wire req_valid_o = port_o[InReqValid];
  wire [ReqWidth-1:0] req_o = port_o[InReqLsb+:ReqWidth];
  wire rsp_valid_o = port_o[InRspValid];
  wire dat_valid_o = port_o[InDatValid];
  wire [DatWidth-1:0] dat_o = port_o[InDatLsb+:DatWidth];
  wire snp_credit_o = port_o[2];
  wire rsp_credit_o = port_o[1];
  wire dat_credit_o = port_o[0];

  wire [13:0] control = {
    rd_take_valid_o,
    fill_valid_o,
    fail_valid_o,
    wr_take_valid_o,
    comp_valid_o,
    drop_valid_o,
    dbid_valid_o,
    dat_credit_avail_o,
    req_valid_o,
    rsp_valid_o,
    dat_valid_o,
    snp_credit_o,
    rsp_credit_o,
    dat_credit_o
  };
  wire [5*SlotWidth+BurstWidth+1+ReqWidth+DatWidth-1:0] qualified = {
    rd_take_valid_o ? rd_take_entry_o : {SlotWidth{1'b0}},
    fill_valid_o ? fill_entry_o : {SlotWidth{1'b0}},
    fail_valid_o ? fail_entry_o : {SlotWidth{1'b0}},
    wr_take_valid_o ? wr_take_slot_o : {SlotWidth{1'b0}},
    comp_valid_o ? {comp_burst_o, comp_err_o} : {(BurstWidth + 1) {1'b0}},
    (dbid_valid_o || drop_valid_o) ? dbid_slot_o : {SlotWidth{1'b0}},
    req_valid_o ? req_o : {ReqWidth{1'b0}},
    dat_valid_o ? dat_o : {DatWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer requests;
  integer rsp_credits;
  integer dat_credits;
  integer rsp_sent;
  integer dat_sent;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    requests       = 0;
    rsp_credits    = 0;
    dat_credits    = 0;
    rsp_sent       = 0;
    dat_sent       = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      if (^{control, qualified} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display("ERROR cycle %0d: unknown outputs, control %b", cycle, control);
      end
      if (req_valid_o === 1'b1) requests = requests + 1;
      if (rsp_credit_o === 1'b1) rsp_credits = rsp_credits + 1;
      if (dat_credit_o === 1'b1) dat_credits = dat_credits + 1;
      if (rsp_valid === 1'b1) rsp_sent = rsp_sent + 1;
      if (dat_valid === 1'b1) dat_sent = dat_sent + 1;
    end
  end

  // =========================================================================
  // Owner model
  // =========================================================================

  // The owners stand in for crw_io_rd and crw_io_wr. The fields of an entry
  // are given from the cycle after its push until its take and stay unknown
  // otherwise, as the owners' registers for them have no reset.
  reg     [     Slots-1:0] rd_queued;
  reg     [     Slots-1:0] wr_queued;
  reg     [ LineWidth-1:0] rd_line   [Slots];
  reg     [ LineWidth-1:0] wr_line   [Slots];
  reg     [BurstWidth-1:0] wr_burst  [Slots];
  reg     [     Slots-1:0] wr_full;
  integer                  field;

  always @(*) begin
    for (field = 0; field < Slots; field = field + 1) begin
      rd_entry_line_i[slice(field, Slots)*LineWidth+:LineWidth] = rd_queued[field] ?
          rd_line[field] : {LineWidth{1'bx}};
      wr_slot_line_i[slice(field, Slots)*LineWidth+:LineWidth] = wr_queued[field] ?
          wr_line[field] : {LineWidth{1'bx}};
      wr_slot_burst_i[slice(field, Slots)*BurstWidth+:BurstWidth] = wr_queued[field] ?
          wr_burst[field] : {BurstWidth{1'bx}};
      wr_slot_full_i[field] = wr_queued[field] ? wr_full[field] : 1'bx;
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
      part_i          = 'x;
      rd_push_valid_i = 1'bx;
      rd_push_entry_i = 'x;
      rd_push_line_i  = 'x;
      wr_push_valid_i = 1'bx;
      wr_push_slot_i  = 'x;
      wr_push_line_i  = 'x;
      wr_slot_hold_i  = 'x;
      dat_take_i      = 1'bx;
      wdata_valid_i   = 1'bx;
      wdata_i         = 'x;
      snp_valid       = 1'bx;
      snp             = 'x;
      rsp_valid       = 1'bx;
      rsp             = 'x;
      dat_valid       = 1'bx;
      dat             = 'x;
      req_credit      = 1'bx;
      dat_credit      = 1'bx;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      part_i          = Part;
      rd_push_valid_i = 1'b0;
      rd_push_entry_i = 'x;
      rd_push_line_i  = 'x;
      wr_push_valid_i = 1'b0;
      wr_push_slot_i  = 'x;
      wr_push_line_i  = 'x;
      wr_slot_hold_i  = '0;
      dat_take_i      = 1'b0;
      wdata_valid_i   = 1'b0;
      wdata_i         = 'x;
      snp_valid       = 1'b0;
      snp             = 'x;
      rsp_valid       = 1'b0;
      rsp             = 'x;
      dat_valid       = 1'b0;
      dat             = 'x;
      req_credit      = 1'b0;
      dat_credit      = 1'b0;
    end
  endtask

  function automatic logic [SliceWidth-1:0] slice_of(input logic [LineWidth-1:0] line);
    integer hash_field;
    begin
      slice_of = '0;
      for (hash_field = 0; hash_field < HashFields; hash_field = hash_field + 1)
      slice_of = slice_of ^ line[hash_field*SliceWidth+:SliceWidth];
    end
  endfunction

  // A random line that the slice hash sends to the given slice
  function automatic logic [LineWidth-1:0] line_in(input integer target);
    reg [LineWidth-1:0] line;
    begin
      line = {$urandom, $urandom};
      line[SliceWidth-1:0] = line[SliceWidth-1:0] ^ slice_of(line) ^ SliceWidth'(target);
      line_in = line;
    end
  endfunction

  reg     [LineWidth-1:0] line         [Reads+8];
  reg     [ TxnWidth-1:0] txn          [Reads+8];
  reg     [ ReqWidth-1:0] req_expected;
  reg     [ DatWidth-1:0] wdata        [      2];
  integer                 read;
  integer                 beat;
  integer                 waited;

  task automatic push_read(input integer index, input integer entry);
    begin
      rd_push_valid_i = 1'b1;
      rd_push_entry_i = SlotWidth'(entry);
      rd_push_line_i  = line[index];
      next_cycle();
      rd_queued[entry] = 1'b1;
      rd_line[entry]   = line[index];
      idle();
    end
  endtask

  task automatic push_write(input integer index, input integer entry, input logic full,
                            input integer burst);
    begin
      wr_push_valid_i = 1'b1;
      wr_push_slot_i  = SlotWidth'(entry);
      wr_push_line_i  = line[index];
      next_cycle();
      wr_queued[entry] = 1'b1;
      wr_line[entry]   = line[index];
      wr_burst[entry]  = BurstWidth'(burst);
      wr_full[entry]   = full;
      idle();
    end
  endtask

  // The take of a queued entry, then its REQ with the slot of its slice
  task automatic expect_take(input integer index, input logic write, input integer entry,
                             input logic [3:0] op, input integer slot);
    begin
      waited = 0;
      @(negedge clk);
      while ((write ? wr_take_valid_o : rd_take_valid_o) !== 1'b1 && waited < WaitCycles) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WaitCycles ||
          (write ? wr_take_slot_o : rd_take_entry_o) !== SlotWidth'(entry)) begin
        errors = errors + 1;
        $display("ERROR line %0d: take of %s entry %0d, got %b %0d", index,
                 write ? "write" : "read", entry, write ? wr_take_valid_o : rd_take_valid_o,
                 write ? wr_take_slot_o : rd_take_entry_o);
      end
      next_cycle();
      if (write) wr_queued[entry] = 1'b0;
      else rd_queued[entry] = 1'b0;
      txn[index] = {4'd0, SlotWidth'(slot)};
      req_expected = {
        op, IoNode, txn[index], line[index], {LineOffWidth{1'b0}}, 1'b0, Part, 4'd0, 1'b0
      };
      @(negedge clk);
      if (req_valid_o !== 1'b1 || req_o !== req_expected) begin
        errors = errors + 1;
        $display("ERROR line %0d: REQ valid %b flit %h, expected %h", index, req_valid_o, req_o,
                 req_expected);
      end
      next_cycle();
    end
  endtask

  // No take of either side for a while
  task automatic expect_no_take(input integer step);
    begin
      for (waited = 0; waited < 4; waited = waited + 1) begin
        @(negedge clk);
        if (rd_take_valid_o !== 1'b0 || wr_take_valid_o !== 1'b0) begin
          errors = errors + 1;
          $display("ERROR step %0d: take while waiting, read %b write %b", step, rd_take_valid_o,
                   wr_take_valid_o);
        end
        next_cycle();
      end
    end
  endtask

  // Both CompData beats of a read from the home, each written to its entry
  task automatic fill(input integer index, input integer entry);
    begin
      for (beat = 0; beat < 2; beat = beat + 1) begin
        dat_valid = 1'b1;
        dat = {
          DatCompData,
          HomeNode,
          IoNode,
          txn[index],
          {DbidWidth{1'b0}},
          3'd0,
          beat[0],
          beat == 1,
          1'b0,
          1'b0,
          RespOk,
          {BeatBytes{1'b1}},
          {8{$urandom}}
        };
        @(negedge clk);
        if (fill_valid_o !== 1'b1 || fill_entry_o !== SlotWidth'(entry)) begin
          errors = errors + 1;
          $display("ERROR line %0d: fill beat %0d valid %b entry %0d, expected %0d", index, beat,
                   fill_valid_o, fill_entry_o, entry);
        end
        next_cycle();
      end
      idle();
    end
  endtask

  task automatic send_rsp(input integer index, input logic [2:0] op, input logic [1:0] err);
    begin
      rsp_valid = 1'b1;
      rsp = {op, HomeNode, IoNode, txn[index], DbidWidth'(index + 3), 3'd0, 1'b0, 1'b0, 2'd3, err};
    end
  endtask

  initial begin
    rst_n     = 1'b0;
    rd_queued = '0;
    wr_queued = '0;
    for (read = 0; read < Reads + 8; read = read + 1) begin
      line[read] = line_in(read % 8);
    end
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // REQ and WriteData credits from the crossbar
    for (waited = 0; waited < ReqCredits; waited = waited + 1) begin
      req_credit = 1'b1;
      dat_credit = waited < DatCredits;
      next_cycle();
    end
    idle();

    // Reads into four slices, each taken, sent, filled and freed
    for (read = 0; read < Reads; read = read + 1) begin
      push_read(read, read + 2);
      expect_take(read, 1'b0, read + 2, ReqReadOnce, 2 * read);
      fill(read, read + 2);
    end

    // A read of a line that a slot holds waits until that slot is freed
    line[Reads+1] = line[Reads];
    push_read(Reads, 8);
    expect_take(Reads, 1'b0, 8, ReqReadOnce, 2 * (Reads % 8));
    push_read(Reads + 1, 9);
    expect_no_take(1);
    fill(Reads, 8);
    expect_take(Reads + 1, 1'b0, 9, ReqReadOnce, 2 * (Reads % 8));
    fill(Reads + 1, 9);

    // A full-line write, given a DBID, its WriteData sent and completed
    push_write(Reads + 2, 3, 1'b1, 5);
    expect_take(Reads + 2, 1'b1, 3, ReqWriteUniqueFull, 2 * ((Reads + 2) % 8));
    send_rsp(Reads + 2, RspDbid, RespOk);
    @(negedge clk);
    if (dbid_valid_o !== 1'b1 || dbid_slot_o !== SlotWidth'(3) || comp_valid_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR write: DBID valid %b slot %0d, Comp %b", dbid_valid_o, dbid_slot_o,
               comp_valid_o);
    end
    next_cycle();
    idle();
    for (beat = 0; beat < 2; beat = beat + 1) begin
      wdata[beat] = {
        DatWriteData,
        IoNode,
        HomeNode,
        8'd0,
        DbidWidth'(Reads + 5),
        3'd0,
        beat[0],
        beat == 1,
        1'b0,
        1'b0,
        RespOk,
        {BeatBytes{1'b1}},
        {8{$urandom}}
      };
      wdata_valid_i = 1'b1;
      wdata_i = wdata[beat];
      dat_take_i = 1'b1;
      @(negedge clk);
      if (dat_valid_o !== 1'b1 || dat_o !== wdata[beat]) begin
        errors = errors + 1;
        $display("ERROR write: WriteData beat %0d valid %b", beat, dat_valid_o);
      end
      next_cycle();
    end
    idle();
    send_rsp(Reads + 2, RspComp, RespOk);
    @(negedge clk);
    if (comp_valid_o !== 1'b1 || comp_burst_o !== 3'd5 || comp_err_o !== 1'b0 ||
        drop_valid_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR write: Comp valid %b burst %0d err %b drop %b", comp_valid_o, comp_burst_o,
               comp_err_o, drop_valid_o);
    end
    next_cycle();
    idle();

    // A partial write held by its owner goes once released, and its error
    // Comp without a DBID drops its data slot
    push_write(Reads + 3, 7, 1'b0, 2);
    wr_slot_hold_i[7] = 1'b1;
    expect_no_take(2);
    idle();
    expect_take(Reads + 3, 1'b1, 7, ReqWriteUniquePtl, 2 * ((Reads + 3) % 8));
    send_rsp(Reads + 3, RspComp, RespErr);
    @(negedge clk);
    if (comp_valid_o !== 1'b1 || comp_burst_o !== 3'd2 || comp_err_o !== 1'b1 ||
        drop_valid_o !== 1'b1 || dbid_slot_o !== SlotWidth'(7)) begin
      errors = errors + 1;
      $display("ERROR partial write: Comp valid %b burst %0d err %b drop %b slot %0d",
               comp_valid_o, comp_burst_o, comp_err_o, drop_valid_o, dbid_slot_o);
    end
    next_cycle();
    idle();

    // An error Comp ends a read without data
    push_read(Reads + 4, 12);
    expect_take(Reads + 4, 1'b0, 12, ReqReadOnce, 2 * ((Reads + 4) % 8));
    send_rsp(Reads + 4, RspComp, RespErr);
    @(negedge clk);
    if (fail_valid_o !== 1'b1 || fail_entry_o !== SlotWidth'(12) || comp_valid_o !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR read error: fail valid %b entry %0d, Comp %b", fail_valid_o, fail_entry_o,
               comp_valid_o);
    end
    next_cycle();
    idle();

    // Every slot is free again, so a read of the first line takes slot 0
    push_read(0, 0);
    expect_take(0, 1'b0, 0, ReqReadOnce, 0);
    fill(0, 0);

    repeat (DrainCycles) next_cycle();
    if (requests != Reads + 6 || rsp_credits != RspReturned + rsp_sent ||
        dat_credits != DatReturned + dat_sent || dat_credit_avail_o !== 1'b1) begin
      errors = errors + 1;
      $display(
          "ERROR %0d REQs, %0d RSP and %0d DAT credits for %0d RSP and %0d DAT, WriteData credit %b",
          requests, rsp_credits, dat_credits, rsp_sent, dat_sent, dat_credit_avail_o);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_io_issue_gate: PASS");
    else $display("tb_crw_io_issue_gate: FAIL");
    $finish;
  end
endmodule
