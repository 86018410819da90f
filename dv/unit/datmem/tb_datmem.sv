// =============================================================================
// tb_datmem.sv : Data array and memory master unit tests
// =============================================================================

module tb_datmem;

  localparam longint unsigned DefaultWatchdog = 200000;

  logic                  clk = 1'b0;
  logic                  rst_n;
  string                 test;
  longint unsigned       watchdog;
  longint unsigned       cycle;
  longint unsigned       reset_at;
  logic            [3:0] run;
  logic            [3:0] done;
  int unsigned           bench;

  always #5 clk = ~clk;

  tb_datmem_dat #(
      .Cfg(crw_pkg::CrwCfgFull)
  ) u_dat (
      .clk   (clk),
      .rst_n (rst_n),
      .run_i (run[0]),
      .done_o(done[0])
  );

  tb_datmem_mem #(
      .Cfg(crw_pkg::CrwCfgFull)
  ) u_mem (
      .clk   (clk),
      .rst_n (rst_n),
      .run_i (run[1]),
      .done_o(done[1])
  );

  // Reduced build of the formal and small simulation configuration
  tb_datmem_dat #(
      .Cfg(crw_pkg::CrwCfgSmall)
  ) u_dat_small (
      .clk   (clk),
      .rst_n (rst_n),
      .run_i (run[2]),
      .done_o(done[2])
  );

  tb_datmem_mem #(
      .Cfg(crw_pkg::CrwCfgSmall)
  ) u_mem_small (
      .clk   (clk),
      .rst_n (rst_n),
      .run_i (run[3]),
      .done_o(done[3])
  );

  function automatic int unsigned bench_errors(int unsigned index);
    case (index)
      0: return u_dat.errors;
      1: return u_mem.errors;
      2: return u_dat_small.errors;
      default: return u_mem_small.errors;
    endcase
  endfunction

  // Reset under traffic, asserted between clock edges
  initial begin
    if ($value$plusargs("reset_at=%d", reset_at) && reset_at != 0) begin
      wait (cycle == reset_at);
      #2 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #2 rst_n = 1'b1;
      $display("reset under traffic at cycle %0d", reset_at);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    cycle    = 0;
    watchdog = DefaultWatchdog;
    run      = '0;
    rst_n    = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "";
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;
    @(posedge clk);

    if (test.substr(0, 3) == "dat_") bench = 0;
    else if (test.substr(0, 3) == "mem_") bench = 1;
    else if (test.substr(0, 9) == "small_dat_") bench = 2;
    else if (test.substr(0, 9) == "small_mem_") bench = 3;
    else begin
      $display("TEST FAILED: unknown test '%s'", test);
      $fatal(1, "unknown test");
    end
    run[bench] = 1'b1;
    wait (done[bench]);
    @(posedge clk);
    if (bench_errors(bench) == 0) $display("TEST PASSED: %s", test);
    else $display("TEST FAILED: %s with %0d errors", test, bench_errors(bench));
    $finish;
  end

endmodule
