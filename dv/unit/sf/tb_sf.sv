// =============================================================================
// tb_sf.sv : Snoop filter error record and lookup tests
// =============================================================================

module tb_sf;
  import crw_pkg::*;

  localparam int MaxCycles = 2000000;

  logic  clk = 1'b0;
  logic  start_small = 1'b0;
  logic  start_full = 1'b0;
  logic  start_dup = 1'b0;
  logic  done_small;
  logic  done_full;
  logic  done_dup;
  int    errors_small;
  int    errors_full;
  int    errors_dup;
  string name_small;
  string name_full;
  string name_dup;
  string cfg;
  int    passes;
  int    flip_pct;
  int    flip_burst;
  int    min_lost;
  int    cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  tb_sf_bench #(
      .Cfg(CrwCfgSmall)
  ) u_small (
      .clk         (clk),
      .start_i     (start_small),
      .passes_i    (passes),
      .flip_pct_i  (flip_pct),
      .flip_burst_i(flip_burst),
      .min_lost_i  (min_lost),
      .done_o      (done_small),
      .errors_o    (errors_small),
      .name_o      (name_small)
  );

  tb_sf_bench #(
      .Cfg(CrwCfgFull)
  ) u_full (
      .clk         (clk),
      .start_i     (start_full),
      .passes_i    (passes),
      .flip_pct_i  (flip_pct),
      .flip_burst_i(flip_burst),
      .min_lost_i  (min_lost),
      .done_o      (done_full),
      .errors_o    (errors_full),
      .name_o      (name_full)
  );

  tb_sf_dup_bench #(
      .Cfg(CrwCfgSmall)
  ) u_dup (
      .clk     (clk),
      .start_i (start_dup),
      .done_o  (done_dup),
      .errors_o(errors_dup),
      .name_o  (name_dup)
  );

  initial begin
    int errors;
    if (!$value$plusargs("cfg=%s", cfg)) cfg = "small";
    if (!$value$plusargs("passes=%d", passes)) passes = 5000;
    if (!$value$plusargs("flip_pct=%d", flip_pct)) flip_pct = 0;
    if (!$value$plusargs("flip_burst=%d", flip_burst)) flip_burst = 1;
    if (!$value$plusargs("min_lost=%d", min_lost)) min_lost = 0;

    // The benches clear their done flags at time zero
    repeat (2) @(posedge clk);
    if (cfg == "dup") begin
      start_dup = 1'b1;
      wait (done_dup);
      errors = errors_dup;
    end else if (cfg == "full") begin
      start_full = 1'b1;
      wait (done_full);
      errors = errors_full;
    end else if (cfg == "small") begin
      start_small = 1'b1;
      wait (done_small);
      errors = errors_small;
    end else begin
      $display("TEST FAILED: unknown cfg %s", cfg);
      $fatal(1, "bad cfg");
    end
    if (errors == 0 && cfg == "dup") begin
      $display("TEST PASSED %s", cfg);
    end else if (errors == 0) begin
      $display("TEST PASSED %s passes=%0d flip_pct=%0d flip_burst=%0d", cfg, passes, flip_pct,
               flip_burst);
    end else begin
      $display("TEST FAILED %s: %0d errors", cfg, errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
