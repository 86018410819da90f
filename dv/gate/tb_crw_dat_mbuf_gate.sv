// =============================================================================
// tb_crw_dat_mbuf_gate.sv : reset from X on the crw_dat_mbuf_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_dat_mbuf_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Entries = 4;
  localparam int HoldCycles = 4;
  localparam int DrainCycles = 16;

  localparam int DbidWidth = 6;
  localparam int Trackers = 64;
  localparam int ReqWidth = 74;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int LineAddrWidth = 42;
  localparam int LineOffWidth = 6;
  localparam int BeatWidth = 256;
  localparam int BeatBytes = 32;
  localparam int LineWidth = 512;
  localparam int LineBytes = 64;
  localparam int EgrLineWidth = 838;
  localparam int ErrorWidth = 78;

  localparam logic [3:0] ReqWriteUniquePtl = 4'd8;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                     clk;
  reg                     rst_n;
  reg  [             2:0] slice_id_i;
  wire                    free_o;
  reg                     alloc_i;
  reg  [   DbidWidth-1:0] alloc_trk_i;
  reg  [    ReqWidth-1:0] alloc_req_i;
  reg                     alloc_poison_i;
  reg  [    Trackers-1:0] release_i;
  reg                     wr_valid_i;
  reg                     wr_wdata_i;
  reg  [   DbidWidth-1:0] wr_idx_i;
  reg                     wr_beat_i;
  reg  [   BeatWidth-1:0] wr_data_i;
  reg  [   BeatBytes-1:0] wr_be_i;
  reg                     wr_poison_i;
  wire                    wr_claim_o;
  reg                     egr_push_i;
  reg  [EgrLineWidth-1:0] egr_line_i;
  wire                    egr_claim_o;
  reg                     rd_valid_i;
  reg  [   DbidWidth-1:0] rd_idx_i;
  wire                    rd_pass_o;
  reg                     ibuf_valid_i;
  reg  [   LineWidth-1:0] ibuf_data_i;
  reg  [   LineBytes-1:0] ibuf_be_i;
  reg                     ibuf_poison_i;
  reg                     fetch_poison_i;
  wire                    rd_valid_o;
  wire [   LineWidth-1:0] rd_data_o;
  wire [   LineBytes-1:0] rd_be_o;
  wire                    rd_poison_o;
  reg                     push_i;
  reg  [   DbidWidth-1:0] push_trk_i;
  wire [EgrLineWidth-1:0] push_line_o;
  wire                    done_valid_o;
  wire [   DbidWidth-1:0] done_trk_o;
  wire                    err_valid_o;
  wire [  ErrorWidth-1:0] err_o;

  crw_dat_mbuf_layout u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id_i    (slice_id_i),
      .free_o        (free_o),
      .alloc_i       (alloc_i),
      .alloc_trk_i   (alloc_trk_i),
      .alloc_req_i   (alloc_req_i),
      .alloc_poison_i(alloc_poison_i),
      .release_i     (release_i),
      .wr_valid_i    (wr_valid_i),
      .wr_wdata_i    (wr_wdata_i),
      .wr_idx_i      (wr_idx_i),
      .wr_beat_i     (wr_beat_i),
      .wr_data_i     (wr_data_i),
      .wr_be_i       (wr_be_i),
      .wr_poison_i   (wr_poison_i),
      .wr_claim_o    (wr_claim_o),
      .egr_push_i    (egr_push_i),
      .egr_line_i    (egr_line_i),
      .egr_claim_o   (egr_claim_o),
      .rd_valid_i    (rd_valid_i),
      .rd_idx_i      (rd_idx_i),
      .rd_pass_o     (rd_pass_o),
      .ibuf_valid_i  (ibuf_valid_i),
      .ibuf_data_i   (ibuf_data_i),
      .ibuf_be_i     (ibuf_be_i),
      .ibuf_poison_i (ibuf_poison_i),
      .fetch_poison_i(fetch_poison_i),
      .rd_valid_o    (rd_valid_o),
      .rd_data_o     (rd_data_o),
      .rd_be_o       (rd_be_o),
      .rd_poison_o   (rd_poison_o),
      .push_i        (push_i),
      .push_trk_i    (push_trk_i),
      .push_line_o   (push_line_o),
      .done_valid_o  (done_valid_o),
      .done_trk_o    (done_trk_o),
      .err_valid_o   (err_valid_o),
      .err_o         (err_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Outputs that must be known on every falling edge after reset
  wire [5:0] control = {free_o, wr_claim_o, egr_claim_o, rd_valid_o, done_valid_o, err_valid_o};

  // Fields read only with their valids
  wire [1+LineWidth+LineBytes+1+EgrLineWidth+DbidWidth+ErrorWidth-1:0] qualified = {
    rd_valid_i ? rd_pass_o : 1'b0,
    rd_valid_o ? {rd_data_o, rd_be_o, rd_poison_o} : {(LineWidth + LineBytes + 1) {1'b0}},
    push_i ? push_line_o : {EgrLineWidth{1'b0}},
    done_valid_o ? done_trk_o : {DbidWidth{1'b0}},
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
    end
  end

  // Count a wrong value of a flag as an error
  task automatic expect_bit(input [8*32-1:0] name, input value, input expected);
    begin
      if (value !== expected) begin
        errors = errors + 1;
        $display("ERROR %0s is %b, expected %b", name, value, expected);
      end
    end
  endtask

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
      slice_id_i     = 'x;
      alloc_i        = 1'bx;
      alloc_trk_i    = 'x;
      alloc_req_i    = 'x;
      alloc_poison_i = 1'bx;
      release_i      = 'x;
      wr_valid_i     = 1'bx;
      wr_wdata_i     = 1'bx;
      wr_idx_i       = 'x;
      wr_beat_i      = 1'bx;
      wr_data_i      = 'x;
      wr_be_i        = 'x;
      wr_poison_i    = 1'bx;
      egr_push_i     = 1'bx;
      egr_line_i     = 'x;
      rd_valid_i     = 1'bx;
      rd_idx_i       = 'x;
      ibuf_valid_i   = 1'bx;
      ibuf_data_i    = 'x;
      ibuf_be_i      = 'x;
      ibuf_poison_i  = 1'bx;
      fetch_poison_i = 1'bx;
      push_i         = 1'bx;
      push_trk_i     = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      alloc_i        = 1'b0;
      alloc_trk_i    = 'x;
      alloc_req_i    = 'x;
      alloc_poison_i = 1'bx;
      release_i      = '0;
      wr_valid_i     = 1'b0;
      wr_wdata_i     = 1'bx;
      wr_idx_i       = 'x;
      wr_beat_i      = 1'bx;
      wr_data_i      = 'x;
      wr_be_i        = 'x;
      wr_poison_i    = 1'bx;
      egr_push_i     = 1'b0;
      egr_line_i     = 'x;
      rd_valid_i     = 1'b0;
      rd_idx_i       = 'x;
      ibuf_valid_i   = 1'b0;
      ibuf_data_i    = 'x;
      ibuf_be_i      = 'x;
      ibuf_poison_i  = 1'bx;
      fetch_poison_i = 1'b0;
      push_i         = 1'b0;
      push_trk_i     = 'x;
    end
  endtask

  // One WriteData beat from the link
  task automatic write_beat(input [DbidWidth-1:0] index, input beat);
    begin
      wr_valid_i  = 1'b1;
      wr_wdata_i  = 1'b1;
      wr_idx_i    = index;
      wr_beat_i   = beat;
      wr_data_i   = {8{$urandom}};
      wr_be_i     = {$urandom};
      wr_poison_i = 1'b0;
    end
  endtask

  integer                 entry;
  reg     [DbidWidth-1:0] tracker;
  reg     [LineWidth-1:0] line_data;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n      = 1'b1;
    slice_id_i = 3'd0;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // A partial write takes each entry, and its WriteData is claimed
    for (entry = 0; entry < Entries; entry = entry + 1) begin
      tracker = DbidWidth'(entry * 5 + 1);
      @(negedge clk);
      expect_bit("free before an allocation", free_o, 1'b1);
      alloc_i = 1'b1;
      alloc_trk_i = tracker;
      alloc_req_i = {
        ReqWriteUniquePtl,
        NodeWidth'(entry),
        TxnWidth'(entry + 1),
        LineAddrWidth'({$urandom, $urandom}),
        {LineOffWidth{1'b0}},
        1'b0,
        3'd0,
        4'd0,
        1'b0
      };
      alloc_poison_i = 1'b0;
      next_cycle();
      idle();
      repeat (HoldCycles) next_cycle();
      write_beat(tracker, 1'b0);
      @(negedge clk);
      expect_bit("claim of beat 0", wr_claim_o, 1'b1);
      next_cycle();
      write_beat(tracker, 1'b1);
      @(negedge clk);
      expect_bit("claim of beat 1", wr_claim_o, 1'b1);
      next_cycle();
      idle();
    end
    @(negedge clk);
    expect_bit("free with every entry taken", free_o, 1'b0);
    next_cycle();

    // WriteData of a tracker with no entry goes to the ingress line
    write_beat(DbidWidth'(40), 1'b0);
    @(negedge clk);
    expect_bit("claim without an entry", wr_claim_o, 1'b0);
    next_cycle();
    idle();

    // An ingress line read passes through while no merge result is held
    rd_valid_i = 1'b1;
    rd_idx_i   = DbidWidth'(1);
    @(negedge clk);
    expect_bit("pass of an unmerged entry", rd_pass_o, 1'b1);
    next_cycle();
    idle();
    line_data     = {16{$urandom}};
    ibuf_valid_i  = 1'b1;
    ibuf_data_i   = line_data;
    ibuf_be_i     = '1;
    ibuf_poison_i = 1'b0;
    @(negedge clk);
    if (rd_valid_o !== 1'b1 || rd_data_o !== line_data) begin
      errors = errors + 1;
      $display("ERROR ingress line not passed through");
    end
    next_cycle();
    idle();

    // The trackers free and release their entries
    for (entry = 0; entry < Entries; entry = entry + 1) begin
      release_i[entry*5+1] = 1'b1;
    end
    next_cycle();
    idle();
    repeat (HoldCycles) next_cycle();
    @(negedge clk);
    expect_bit("free after the releases", free_o, 1'b1);
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_dat_mbuf_gate: PASS");
    else $display("tb_crw_dat_mbuf_gate: FAIL");
    $finish;
  end

endmodule
