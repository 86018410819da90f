// =============================================================================
// tb_count.sv : Port counter unit test against a reference model
// =============================================================================

module tb_count;
  import crw_pkg::*;

  localparam int Benches = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycles = 20000;
  int add_pct = 60;
  int sub_pct = 40;
  int load_pct = 1;
  int open_pct = 5;
  int same_pct = 20;
  int obey_pct = 80;
  int errors[Benches];
  int checks[Benches];
  logic done[Benches];

  always #5 clk = ~clk;

  // ===========================================================================
  // Benches
  // ===========================================================================

  // The four counters of the slice egress, and one with unused ports
  tb_count_bench #(
      .Cfg     (CrwCfgFull),
      .Name    ("dat_owe"),
      .Own     (LinkDatOwn),
      .Cap     (link_dat_cap(CrwCfgFull)),
      .Shared  (CrwCfgFull.XbarDatDepth),
      .Need    (2),
      .Width   ($clog2(link_dat_cap(CrwCfgFull) + 3)),
      .SubWidth(3),
      .AddWidth(2)
  ) u_dat_owe (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycles  (cycles),
      .add_pct (add_pct),
      .sub_pct (sub_pct),
      .load_pct(load_pct),
      .open_pct(open_pct),
      .same_pct(same_pct),
      .obey_pct(obey_pct),
      .errors  (errors[0]),
      .checks  (checks[0]),
      .done    (done[0])
  );

  tb_count_bench #(
      .Cfg     (CrwCfgFull),
      .Name    ("dat_link"),
      .Own     (LinkDatOwn),
      .Cap     (link_dat_cap(CrwCfgFull)),
      .Shared  (CrwCfgFull.XbarDatDepth),
      .Need    (1),
      .Width   ($clog2(link_dat_cap(CrwCfgFull) + 3)),
      .SubWidth(3),
      .AddWidth(2)
  ) u_dat_link (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycles  (cycles),
      .add_pct (add_pct),
      .sub_pct (sub_pct),
      .load_pct(load_pct),
      .open_pct(open_pct),
      .same_pct(same_pct),
      .obey_pct(obey_pct),
      .errors  (errors[1]),
      .checks  (checks[1]),
      .done    (done[1])
  );

  tb_count_bench #(
      .Cfg     (CrwCfgFull),
      .Name    ("rsp_owe"),
      .Own     (LinkRspOwn),
      .Cap     (link_rsp_cap(CrwCfgFull)),
      .Shared  (CrwCfgFull.XbarRspDepth),
      .Need    (2),
      .Width   ($clog2(link_rsp_cap(CrwCfgFull) + 2)),
      .SubWidth(3),
      .AddWidth(1)
  ) u_rsp_owe (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycles  (cycles),
      .add_pct (add_pct),
      .sub_pct (sub_pct),
      .load_pct(load_pct),
      .open_pct(open_pct),
      .same_pct(same_pct),
      .obey_pct(obey_pct),
      .errors  (errors[2]),
      .checks  (checks[2]),
      .done    (done[2])
  );

  tb_count_bench #(
      .Cfg     (CrwCfgSmall),
      .Name    ("rsp_link_small"),
      .Own     (LinkRspOwn),
      .Cap     (link_rsp_cap(CrwCfgSmall)),
      .Shared  (CrwCfgSmall.XbarRspDepth),
      .Need    (1),
      .Width   ($clog2(link_rsp_cap(CrwCfgSmall) + 2)),
      .SubWidth(3),
      .AddWidth(1)
  ) u_rsp_link (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycles  (cycles),
      .add_pct (add_pct),
      .sub_pct (sub_pct),
      .load_pct(load_pct),
      .open_pct(open_pct),
      .same_pct(same_pct),
      .obey_pct(obey_pct),
      .errors  (errors[3]),
      .checks  (checks[3]),
      .done    (done[3])
  );

  tb_count_bench #(
      .Cfg     (CrwCfgFormal),
      .Name    ("dat_owe_formal"),
      .Own     (LinkDatOwn),
      .Cap     (link_dat_cap(CrwCfgFormal)),
      .Shared  (CrwCfgFormal.XbarDatDepth),
      .Need    (2),
      .Width   ($clog2(link_dat_cap(CrwCfgFormal) + 3)),
      .SubWidth(3),
      .AddWidth(2)
  ) u_dat_owe_formal (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycles  (cycles),
      .add_pct (add_pct),
      .sub_pct (sub_pct),
      .load_pct(load_pct),
      .open_pct(open_pct),
      .same_pct(same_pct),
      .obey_pct(obey_pct),
      .errors  (errors[4]),
      .checks  (checks[4]),
      .done    (done[4])
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int total;

    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("add_pct=%d", add_pct));
    void'($value$plusargs("sub_pct=%d", sub_pct));
    void'($value$plusargs("load_pct=%d", load_pct));
    void'($value$plusargs("open_pct=%d", open_pct));
    void'($value$plusargs("same_pct=%d", same_pct));
    void'($value$plusargs("obey_pct=%d", obey_pct));

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int bench = 0; bench < Benches; bench++) wait (done[bench]);

    total = 0;
    for (int bench = 0; bench < Benches; bench++) begin
      total += errors[bench];
      if (checks[bench] < cycles) begin
        total++;
        $display("TEST FAILED bench %0d ran %0d of %0d checks", bench, checks[bench], cycles);
      end
    end
    if (total == 0) $display("TEST PASSED after %0d cycles in %0d benches", cycles, Benches);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (4 * cycles + 1000) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", 4 * cycles + 1000);
    $finish;
  end

endmodule
