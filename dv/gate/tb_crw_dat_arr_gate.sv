// =============================================================================
// tb_crw_dat_arr_gate.sv : reset from X on the crw_dat_arr_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_dat_arr_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Lines = 16;
  localparam int AccessGap = 2;
  localparam int ReadLatency = 3;
  localparam int DrainCycles = 16;

  localparam int SetWidth = 11;
  localparam int WayWidth = 4;
  localparam int DbidWidth = 6;
  localparam int LineAddrWidth = 42;
  localparam int LineWidth = 512;
  localparam int AccWidth = 579;
  localparam int RdWidth = 538;
  localparam int ErrorWidth = 78;

  localparam logic [1:0] DatUseHit = 2'd0;
  localparam logic [1:0] DatUseWrite = 2'd2;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                   clk;
  reg                   rst_n;
  reg                   acc_valid_i;
  reg  [  AccWidth-1:0] acc_i;
  wire                  rd_valid_o;
  wire [   RdWidth-1:0] rd_o;
  wire                  corr_req_o;
  reg                   corr_gnt_i;
  wire                  corr_done_o;
  wire [ DbidWidth-1:0] corr_done_trk_o;
  wire                  err_valid_o;
  wire [ErrorWidth-1:0] err_o;

  crw_dat_arr_layout u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_valid_i    (acc_valid_i),
      .acc_i          (acc_i),
      .rd_valid_o     (rd_valid_o),
      .rd_o           (rd_o),
      .corr_req_o     (corr_req_o),
      .corr_gnt_i     (corr_gnt_i),
      .corr_done_o    (corr_done_o),
      .corr_done_trk_o(corr_done_trk_o),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Read result fields, from the most significant bit
  wire [SetWidth-1:0] rd_set = rd_o[RdWidth-1-:SetWidth];
  wire [WayWidth-1:0] rd_way = rd_o[RdWidth-1-SetWidth-:WayWidth];
  wire rd_poison = rd_o[LineWidth+2];
  wire rd_ce = rd_o[LineWidth+1];
  wire rd_ue = rd_o[LineWidth];
  wire [LineWidth-1:0] rd_data = rd_o[LineWidth-1:0];

  // Outputs that must be known on every falling edge after reset
  wire [3:0] control = {rd_valid_o, corr_req_o, corr_done_o, err_valid_o};

  // Fields read only with their valids
  wire [RdWidth+DbidWidth+ErrorWidth-1:0] qualified = {
    rd_valid_o ? rd_o : {RdWidth{1'b0}},
    corr_done_o ? corr_done_trk_o : {DbidWidth{1'b0}},
    err_valid_o ? err_o : {ErrorWidth{1'b0}}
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
          $display("ERROR cycle %0d: unknown outputs, control %b", cycle, control);
      end
      if (err_valid_o === 1'b1 || corr_req_o === 1'b1) begin
        errors = errors + 1;
        if (errors <= 10) $display("ERROR cycle %0d: error or correction on clean rows", cycle);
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

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      acc_valid_i = 1'b0;
      acc_i       = 'x;
      corr_gnt_i  = 1'b0;
    end
  endtask

  reg     [LineWidth-1:0] line_data  [Lines];
  reg     [ SetWidth-1:0] line_set   [Lines];
  reg     [ WayWidth-1:0] line_way   [Lines];
  integer                 line;
  integer                 wait_cycle;

  initial begin
    rst_n       = 1'b0;
    acc_valid_i = 1'bx;
    acc_i       = 'x;
    corr_gnt_i  = 1'bx;

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Row writes over every bank, then the reads of the same rows
    for (line = 0; line < Lines; line = line + 1) begin
      line_data[line] = {16{$urandom}};
      line_set[line] = SetWidth'(line * 5);
      line_way[line] = WayWidth'(line * 3);
      acc_valid_i = 1'b1;
      acc_i = {
        1'b1,
        line_set[line],
        line_way[line],
        DbidWidth'(line),
        DatUseWrite,
        LineAddrWidth'(line),
        1'b0,
        line_data[line]
      };
      next_cycle();
      idle();
      repeat (AccessGap - 1) next_cycle();
    end
    for (line = 0; line < Lines; line = line + 1) begin
      acc_valid_i = 1'b1;
      acc_i = {
        1'b0,
        line_set[line],
        line_way[line],
        DbidWidth'(line),
        DatUseHit,
        LineAddrWidth'(line),
        1'b0,
        {LineWidth{1'bx}}
      };
      next_cycle();
      idle();
      wait_cycle = 0;
      @(negedge clk);
      while (rd_valid_o !== 1'b1 && wait_cycle < ReadLatency + 2) begin
        next_cycle();
        @(negedge clk);
        wait_cycle = wait_cycle + 1;
      end
      if (rd_valid_o !== 1'b1 || rd_data !== line_data[line] || rd_set !== line_set[line] ||
          rd_way !== line_way[line] || rd_poison !== 1'b0 || rd_ce !== 1'b0 || rd_ue !== 1'b0)
      begin
        errors = errors + 1;
        $display("ERROR read %0d: valid %b set %h way %h poison %b ce %b ue %b data match %b", line,
                 rd_valid_o, rd_set, rd_way, rd_poison, rd_ce, rd_ue, rd_data === line_data[line]);
      end
      next_cycle();
    end
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_dat_arr_gate: PASS");
    else $display("tb_crw_dat_arr_gate: FAIL");
    $finish;
  end

endmodule
