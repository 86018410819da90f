// =============================================================================
// tb_ram_synth.sv : RAM wrappers in their synthesized form
// =============================================================================

module tb_ram_synth;

  localparam int unsigned MaxCycles = 100000;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned SpDepth = 24;
  localparam int unsigned SpWidth = 45;
  localparam int unsigned RfDepth = 20;
  localparam int unsigned RfWidth = 61;
  localparam int unsigned BankDepth = 1024;
  localparam int unsigned BankWidth = 579;
  localparam int unsigned SpAddrWidth = $clog2(SpDepth);
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned RfAddrWidth = $clog2(RfDepth);

  logic  clk = 1'b0;
  logic  rst_n;
  string test;
  int    errors = 0;
  int    cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR %0d: %s", cycles, message);
  endtask

  function automatic logic [127:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic                   sp_req;
  logic                   sp_we;
  logic [SpAddrWidth-1:0] sp_addr;
  logic [    SpWidth-1:0] sp_wdata;
  logic [    SpWidth-1:0] sp_rdata;

  logic                   rf_rd_req;
  logic [RfAddrWidth-1:0] rf_rd_addr;
  logic [    RfWidth-1:0] rf_rd_data;
  logic                   rf_wr_req;
  logic [RfAddrWidth-1:0] rf_wr_addr;
  logic [    RfWidth-1:0] rf_wr_data;
  logic [    RfWidth-1:0] rf_wr_mask;

  crw_ram_sp #(
      .Depth(SpDepth),
      .Width(SpWidth)
  ) u_ram_sp (
      .clk    (clk),
      .req_i  (sp_req),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  // Data bank shape at layout size, 12 fakeram7_256x256 without the output register
  logic                     bank_req;
  logic                     bank_we;
  logic [BankAddrWidth-1:0] bank_addr;
  logic [    BankWidth-1:0] bank_wdata;
  logic [    BankWidth-1:0] bank_rdata;

  crw_ram_sp #(
      .Depth    (BankDepth),
      .Width    (BankWidth),
      .OutputReg(1'b0)
  ) u_ram_bank (
      .clk    (clk),
      .req_i  (bank_req),
      .we_i   (bank_we),
      .addr_i (bank_addr),
      .wdata_i(bank_wdata),
      .rdata_o(bank_rdata)
  );

  crw_ram_1r1w #(
      .Depth(RfDepth),
      .Width(RfWidth)
  ) u_ram_1r1w (
      .clk      (clk),
      .rd_req_i (rf_rd_req),
      .rd_addr_i(rf_rd_addr),
      .rd_data_o(rf_rd_data),
      .wr_req_i (rf_wr_req),
      .wr_addr_i(rf_wr_addr),
      .wr_data_i(rf_wr_data),
      .wr_mask_i(rf_wr_mask)
  );

  // ===========================================================================
  // One-port RAM
  // ===========================================================================

  // Write enable is also raised without a request, which must leave the row
  // unchanged. Every read is compared two cycles later.
  task automatic run_ram_sp();
    logic        [SpWidth-1:0] model      [SpDepth];
    logic        [SpWidth-1:0] expected   [       $];
    bit                        checked    [       $];
    int unsigned               reads = 0;
    int unsigned               idle_writes = 0;
    int                        addr;
    for (int cycle = 0; cycle < SpDepth + Cycles; cycle++) begin
      @(negedge clk);
      sp_req   = (cycle < SpDepth) || ($urandom_range(99) < 70);
      sp_we    = (cycle < SpDepth) || ($urandom_range(99) < 40);
      addr     = (cycle < SpDepth) ? cycle : $urandom_range(SpDepth - 1);
      sp_addr  = SpAddrWidth'(addr);
      sp_wdata = SpWidth'(random_bits());
      @(posedge clk);
      #1;
      expected.push_back(model[addr]);
      checked.push_back(sp_req && !sp_we);
      if (sp_req && sp_we) model[addr] = sp_wdata;
      if (!sp_req && sp_we) idle_writes++;
      if (expected.size() == 2) begin
        logic [SpWidth-1:0] row;
        row = expected.pop_front();
        if (checked.pop_front()) begin
          reads++;
          if (sp_rdata !== row) fail($sformatf("ram_sp read %h, model %h", sp_rdata, row));
        end
      end
    end
    sp_req = 1'b0;
    if (reads < Cycles / 4 || idle_writes < Cycles / 10) begin
      fail($sformatf("ram_sp ran %0d reads and %0d writes without a request", reads, idle_writes));
    end
    $display("ram_sp: %0d reads checked, %0d writes without a request", reads, idle_writes);
  endtask

  // ===========================================================================
  // One-port RAM on macros, one-cycle read
  // ===========================================================================

  // Reads spread over every macro row, and each is compared right after its
  // clock edge through the row mux
  task automatic run_ram_sp_macros();
    logic        [BankWidth-1:0] model      [int unsigned];
    int unsigned                 reads = 0;
    int unsigned                 rows_read  [4] = '{default: 0};
    int                          addr;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      addr       = $urandom_range(63) + 256 * $urandom_range(3);
      bank_req   = ($urandom_range(99) < 70);
      bank_we    = !model.exists(addr) || ($urandom_range(99) < 40);
      bank_addr  = BankAddrWidth'(addr);
      bank_wdata = BankWidth'({random_bits(), random_bits(), random_bits(), random_bits(),
                               random_bits()});
      @(posedge clk);
      #1;
      if (bank_req && !bank_we) begin
        reads++;
        rows_read[addr/256]++;
        if (bank_rdata !== model[addr])
          fail($sformatf("bank read %h, model %h", bank_rdata, model[addr]));
      end
      if (bank_req && bank_we) model[addr] = bank_wdata;
    end
    bank_req = 1'b0;
    if (reads < Cycles / 8) fail($sformatf("bank ran %0d reads", reads));
    foreach (rows_read[row]) begin
      if (rows_read[row] == 0) fail($sformatf("bank read nothing from macro row %0d", row));
    end
    $display("ram_sp bank: %0d reads checked", reads);
  endtask

  // ===========================================================================
  // 1R1W RAM
  // ===========================================================================

  // A read and a write of one row in the same cycle are left out, because the
  // wrapper does not define which value the read returns.
  task automatic run_ram_1r1w();
    logic        [RfWidth-1:0] model      [RfDepth];
    logic        [RfWidth-1:0] expected   [       $];
    bit                        checked    [       $];
    int unsigned               reads = 0;
    int                        rd_addr;
    int                        wr_addr;
    for (int cycle = 0; cycle < RfDepth + Cycles; cycle++) begin
      @(negedge clk);
      wr_addr    = (cycle < RfDepth) ? cycle : $urandom_range(RfDepth - 1);
      rd_addr    = $urandom_range(RfDepth - 1);
      rf_wr_req  = (cycle < RfDepth) || ($urandom_range(99) < 50);
      rf_rd_req  = (cycle >= RfDepth) && ($urandom_range(99) < 60) && !(rf_wr_req && rd_addr == wr_addr);
      rf_wr_mask = (cycle < RfDepth) ? '1 : RfWidth'(random_bits());
      rf_wr_data = RfWidth'(random_bits());
      rf_wr_addr = RfAddrWidth'(wr_addr);
      rf_rd_addr = RfAddrWidth'(rd_addr);
      @(posedge clk);
      #1;
      expected.push_back(model[rd_addr]);
      checked.push_back(rf_rd_req);
      if (rf_wr_req) model[wr_addr] = (model[wr_addr] & ~rf_wr_mask) | (rf_wr_data & rf_wr_mask);
      if (expected.size() == 2) begin
        logic [RfWidth-1:0] row;
        row = expected.pop_front();
        if (checked.pop_front()) begin
          reads++;
          if (rf_rd_data !== row) fail($sformatf("ram_1r1w read %h, model %h", rf_rd_data, row));
        end
      end
    end
    rf_rd_req = 1'b0;
    rf_wr_req = 1'b0;
    if (reads < Cycles / 4) fail($sformatf("ram_1r1w ran %0d reads", reads));
    $display("ram_1r1w: %0d reads checked", reads);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    sp_req    = 1'b0;
    sp_we     = 1'b0;
    bank_req  = 1'b0;
    rf_rd_req = 1'b0;
    rf_wr_req = 1'b0;
    rst_n     = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "ram_sp_flops";
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    case (test)
      "ram_sp_flops":   run_ram_sp();
      "ram_sp_macros":  run_ram_sp_macros();
      "ram_1r1w_flops": run_ram_1r1w();
      default:          fail($sformatf("unknown test %s", test));
    endcase
    repeat (4) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
