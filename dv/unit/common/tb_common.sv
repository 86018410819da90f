// =============================================================================
// tb_common.sv : Common library unit tests
// =============================================================================

module tb_common;

  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned ArbN = 5;
  localparam int unsigned CreditWidth = 3;
  localparam int unsigned InitDepth = 3;
  localparam int unsigned SpDepth = 40;
  localparam int unsigned SpWidth = 70;
  localparam int unsigned RfDepth = 24;
  localparam int unsigned RfWidth = 37;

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

  // The simulator stops at the first $error, so the verdict line goes first
  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s: %s", test, message);
    $error("%s", message);
  endtask

  // ===========================================================================
  // SECDED
  // ===========================================================================

  logic secded_start [3];
  logic secded_done  [3];
  int   secded_errors[3];

  tb_secded_check #(
      .DataWidth    (64),
      .ExpectedCheck(8)
  ) u_secded64 (
      .start_i (secded_start[0]),
      .done_o  (secded_done[0]),
      .errors_o(secded_errors[0])
  );

  tb_secded_check #(
      .DataWidth    (33),
      .ExpectedCheck(7)
  ) u_secded33 (
      .start_i (secded_start[1]),
      .done_o  (secded_done[1]),
      .errors_o(secded_errors[1])
  );

  tb_secded_check #(
      .DataWidth    (12),
      .ExpectedCheck(6)
  ) u_secded12 (
      .start_i (secded_start[2]),
      .done_o  (secded_done[2]),
      .errors_o(secded_errors[2])
  );

  task automatic run_secded(int index);
    secded_start[index] = 1'b1;
    wait (secded_done[index]);
    errors += secded_errors[index];
  endtask

  // ===========================================================================
  // FIFO
  // ===========================================================================

  typedef logic [15:0] fifo_data_t;

  logic             fifo_push;
  fifo_data_t       fifo_push_data;
  logic             fifo_full;
  logic             fifo_pop;
  fifo_data_t       fifo_pop_data;
  logic             fifo_empty;
  logic       [1:0] fifo_count;

  crw_fifo #(
      .data_t(fifo_data_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (fifo_push),
      .push_data_i(fifo_push_data),
      .full_o     (fifo_full),
      .pop_i      (fifo_pop),
      .pop_data_o (fifo_pop_data),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );

  task automatic run_fifo();
    fifo_data_t model    [$];
    int         pops = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      if (fifo_count !== 2'(model.size()) || fifo_empty !== (model.size() == 0) ||
          fifo_full !== (model.size() == FifoDepth)) begin
        fail($sformatf(
             "fifo count %0d empty %b full %b, model %0d",
             fifo_count,
             fifo_empty,
             fifo_full,
             model.size()
             ));
      end
      if (model.size() != 0 && fifo_pop_data !== model[0]) begin
        fail($sformatf("fifo head %h, model %h", fifo_pop_data, model[0]));
      end
      fifo_pop       = (model.size() != 0) && ($urandom_range(99) < 50);
      fifo_push      = (model.size() < FifoDepth || fifo_pop) && ($urandom_range(99) < 55);
      fifo_push_data = 16'($urandom());
      @(posedge clk);
      if (fifo_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (fifo_push) model.push_back(fifo_push_data);
    end
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    $display("fifo: %0d pops checked", pops);
  endtask

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  logic [ArbN-1:0] arb_req;
  logic            arb_advance;
  logic [ArbN-1:0] arb_gnt;
  logic [     2:0] arb_gnt_idx;
  logic            arb_gnt_valid;

  crw_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (arb_req),
      .advance_i  (arb_advance),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  task automatic run_rr_arb();
    int pointer = 0;
    int expected;
    int waited[ArbN];
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      arb_req = ArbN'($urandom());
      if (cycle % 7 == 0) arb_req = '1;
      #1;
      expected = -1;
      for (int step = 0; step < ArbN; step++) begin
        if (expected < 0 && arb_req[(pointer+step)%ArbN]) expected = (pointer + step) % ArbN;
      end
      if (arb_gnt_valid !== (expected >= 0)) fail($sformatf("arb valid %b", arb_gnt_valid));
      if (expected >= 0 && (arb_gnt_idx !== 3'(expected) || arb_gnt !== ArbN'(1 << expected)))
        fail($sformatf(
             "arb req %b pointer %0d gnt %b idx %0d, expected %0d",
             arb_req,
             pointer,
             arb_gnt,
             arb_gnt_idx,
             expected
             ));
      arb_advance = (expected >= 0) && ($urandom_range(99) < 70);
      @(posedge clk);
      if (arb_advance) pointer = (expected + 1) % ArbN;
    end
    arb_advance = 1'b0;
    arb_req     = '0;
    $display("arb: done, pointer %0d", pointer);
  endtask

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic                   credit_take;
  logic                   credit_give;
  logic                   credit_avail;
  logic [CreditWidth-1:0] credit_count;
  logic                   init_enable;
  logic                   init_consumed;
  logic                   init_credit;

  crw_credit #(
      .Width(CreditWidth)
  ) u_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (credit_take),
      .give_i (credit_give),
      .avail_o(credit_avail),
      .count_o(credit_count)
  );

  crw_credit_init #(
      .Depth(InitDepth)
  ) u_credit_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (init_enable),
      .consumed_i(init_consumed),
      .credit_o  (init_credit)
  );

  // The sender counter takes the receiver's credits and the testbench
  // keeps the receiver buffer as a count.
  task automatic run_credit();
    int model_count = 0;
    int buffered = 0;
    int owed = InitDepth;
    int returned = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      init_enable = (cycle >= 5);
      #1;
      if (init_credit !== (init_enable && owed > 0))
        fail($sformatf("init credit %b owed %0d", init_credit, owed));
      if (credit_count !== CreditWidth'(model_count) || credit_avail !== (model_count > 0))
        fail($sformatf("credit count %0d, model %0d", credit_count, model_count));
      credit_give   = init_credit;
      credit_take   = credit_avail && ($urandom_range(99) < 40);
      init_consumed = (buffered > 0) && ($urandom_range(99) < 35);
      @(posedge clk);
      model_count += int'(credit_give) - int'(credit_take);
      owed += int'(init_consumed) - int'(init_credit);
      returned += int'(init_credit);
      buffered += int'(credit_take) - int'(init_consumed);
      if (buffered + model_count + owed != InitDepth) fail("credit loop total");
    end
    credit_take   = 1'b0;
    credit_give   = 1'b0;
    init_consumed = 1'b0;
    $display("credit: %0d credits returned", returned);
  endtask

  // ===========================================================================
  // RAM wrappers
  // ===========================================================================

  logic                       sp_req;
  logic                       sp_we;
  logic [$clog2(SpDepth)-1:0] sp_addr;
  logic [        SpWidth-1:0] sp_wdata;
  logic [        SpWidth-1:0] sp_rdata;
  logic                       rf_rd_req;
  logic [$clog2(RfDepth)-1:0] rf_rd_addr;
  logic [        RfWidth-1:0] rf_rd_data;
  logic                       rf_wr_req;
  logic [$clog2(RfDepth)-1:0] rf_wr_addr;
  logic [        RfWidth-1:0] rf_wr_data;
  logic [        RfWidth-1:0] rf_wr_mask;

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

  function automatic logic [127:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Rows are written before they are read, then reads are compared two
  // cycles later. With injection on, a read may differ in one bit exactly
  // when the model's flip counter moved, and the flip is kept in the array.
  task automatic run_ram_sp(bit expect_flips);
    logic        [SpWidth-1:0] model          [SpDepth];
    logic        [SpWidth-1:0] expected       [      $];
    logic                      pending        [      $];
    int unsigned               flips_seen = 0;
    int unsigned               last_flips;
    int unsigned               reads = 0;
    int                        pending_addr   [      $];
    int                        addr;
    for (int cycle = 0; cycle < SpDepth + 8000; cycle++) begin
      @(negedge clk);
      last_flips = u_ram_sp.gen_model.u_model.flip_count;
      sp_req     = (cycle < SpDepth) || ($urandom_range(99) < 80);
      sp_we      = (cycle < SpDepth) || ($urandom_range(99) < 30);
      addr       = (cycle < SpDepth) ? cycle : $urandom_range(SpDepth - 1);
      sp_addr    = $clog2(SpDepth)'(addr);
      sp_wdata   = SpWidth'(random_bits());
      if (cycle == SpDepth + 100 && !expect_flips) begin
        u_ram_sp.gen_model.u_model.flip_bit(sp_addr, 7'(3));
        model[addr][3] = ~model[addr][3];
      end
      @(posedge clk);
      #1;
      if (sp_req && !sp_we) begin
        if (u_ram_sp.gen_model.u_model.flip_count != last_flips) begin
          flips_seen++;
          expected.push_back(model[addr]);
          pending.push_back(1'b1);
        end else begin
          expected.push_back(model[addr]);
          pending.push_back(1'b0);
        end
        pending_addr.push_back(addr);
      end else begin
        expected.push_back('x);
        pending.push_back(1'b0);
        pending_addr.push_back(-1);
      end
      if (sp_req && sp_we) model[addr] = sp_wdata;
      if (expected.size() == 2) begin
        logic [SpWidth-1:0] row;
        logic               flipped;
        int                 row_addr;
        row      = expected.pop_front();
        flipped  = pending.pop_front();
        row_addr = pending_addr.pop_front();
        if (row_addr >= 0) begin
          reads++;
          if (flipped) begin
            if ($countones(sp_rdata ^ row) != 1) begin
              fail($sformatf("ram_sp flipped read %h, model %h", sp_rdata, row));
            end
          end else if (sp_rdata !== row) begin
            fail($sformatf("ram_sp read %h, model %h", sp_rdata, row));
          end
        end
      end
      // A flip stays in the array until the row is written again
      if (u_ram_sp.gen_model.u_model.flip_count != last_flips && sp_req && !sp_we) begin
        model[addr] = u_ram_sp.gen_model.u_model.mem[addr];
      end
    end
    sp_req = 1'b0;
    if (expect_flips && (flips_seen < 200 || flips_seen != u_ram_sp.gen_model.u_model.flip_count))
      fail($sformatf(
           "ram_sp flips seen %0d, counter %0d", flips_seen, u_ram_sp.gen_model.u_model.flip_count
           ));
    if (!expect_flips && u_ram_sp.gen_model.u_model.flip_count != 1)
      fail($sformatf(
           "ram_sp flip counter %0d after one flip_bit", u_ram_sp.gen_model.u_model.flip_count));
    $display("ram_sp: %0d reads checked, %0d injected flips", reads, flips_seen);
  endtask

  task automatic run_ram_1r1w(bit expect_flips);
    logic        [RfWidth-1:0] model          [RfDepth];
    logic        [RfWidth-1:0] expected       [      $];
    logic                      valid          [      $];
    logic                      flipped        [      $];
    int unsigned               flips_seen = 0;
    int unsigned               last_flips;
    int unsigned               reads = 0;
    int                        rd_addr;
    int                        wr_addr;
    for (int cycle = 0; cycle < RfDepth + 8000; cycle++) begin
      @(negedge clk);
      last_flips = u_ram_1r1w.gen_model.u_model.flip_count;
      rf_wr_req  = 1'b1;
      wr_addr    = (cycle < RfDepth) ? cycle : $urandom_range(RfDepth - 1);
      rf_wr_mask = (cycle < RfDepth) ? '1 : RfWidth'(random_bits());
      rf_wr_req  = (cycle < RfDepth) || ($urandom_range(99) < 50);
      rf_wr_addr = $clog2(RfDepth)'(wr_addr);
      rf_wr_data = RfWidth'(random_bits());
      rf_rd_req  = (cycle >= RfDepth) && ($urandom_range(99) < 70);
      rd_addr    = (cycle % 5 == 0) ? wr_addr : $urandom_range(RfDepth - 1);
      rf_rd_addr = $clog2(RfDepth)'(rd_addr);
      @(posedge clk);
      #1;
      valid.push_back(rf_rd_req);
      flipped.push_back(u_ram_1r1w.gen_model.u_model.flip_count != last_flips);
      expected.push_back(model[rd_addr]);
      if (u_ram_1r1w.gen_model.u_model.flip_count != last_flips) begin
        flips_seen++;
        model[rd_addr] = u_ram_1r1w.gen_model.u_model.mem[rd_addr];
      end
      if (rf_wr_req) model[wr_addr] = (model[wr_addr] & ~rf_wr_mask) | (rf_wr_data & rf_wr_mask);
      if (expected.size() == 2) begin
        logic [RfWidth-1:0] row;
        row = expected.pop_front();
        if (valid.pop_front()) begin
          reads++;
          if (flipped.pop_front()) begin
            if ($countones(rf_rd_data ^ row) != 1)
              fail($sformatf("ram_1r1w flipped read %h, model %h", rf_rd_data, row));
          end else if (rf_rd_data !== row) begin
            fail($sformatf("ram_1r1w read %h, model %h", rf_rd_data, row));
          end
        end else begin
          void'(flipped.pop_front());
        end
      end
    end
    rf_rd_req = 1'b0;
    rf_wr_req = 1'b0;
    if (expect_flips && (flips_seen < 200 || flips_seen != u_ram_1r1w.gen_model.u_model.flip_count))
      fail($sformatf(
           "ram_1r1w flips seen %0d, counter %0d",
           flips_seen,
           u_ram_1r1w.gen_model.u_model.flip_count
           ));
    $display("ram_1r1w: %0d reads checked, %0d injected flips", reads, flips_seen);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    secded_start   = '{default: 1'b0};
    fifo_push      = 1'b0;
    fifo_pop       = 1'b0;
    fifo_push_data = '0;
    arb_req        = '0;
    arb_advance    = 1'b0;
    credit_take    = 1'b0;
    credit_give    = 1'b0;
    init_enable    = 1'b0;
    init_consumed  = 1'b0;
    sp_req         = 1'b0;
    sp_we          = 1'b0;
    sp_addr        = '0;
    sp_wdata       = '0;
    rf_rd_req      = 1'b0;
    rf_rd_addr     = '0;
    rf_wr_req      = 1'b0;
    rf_wr_addr     = '0;
    rf_wr_data     = '0;
    rf_wr_mask     = '0;
    rst_n          = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "";
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "secded64": run_secded(0);
      "secded33": run_secded(1);
      "secded12": run_secded(2);
      "fifo":     run_fifo();
      "rr_arb":   run_rr_arb();
      "credit":   run_credit();
      "ram_sp":   run_ram_sp(1'b0);
      "ram_1r1w": run_ram_1r1w(1'b0);
      "ram_flip": begin
        run_ram_sp(1'b1);
        run_ram_1r1w(1'b1);
      end
      default:    fail($sformatf("unknown test '%s'", test));
    endcase

    repeat (2) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED %s", test);
    end else begin
      $display("TEST FAILED %s: %0d errors", test, errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
