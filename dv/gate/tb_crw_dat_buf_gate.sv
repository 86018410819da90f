// =============================================================================
// tb_crw_dat_buf_gate.sv : reset from X on the crw_dat_buf_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_dat_buf_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Lines = 4;
  localparam int WaitCycles = 16;
  localparam int DrainCycles = 16;

  localparam int DbidWidth = 6;
  localparam int BeatWidth = 256;
  localparam int BeatBytes = 32;
  localparam int LineWidth = 512;
  localparam int LineBytes = 64;
  localparam int DatWidth = 323;
  localparam int EgrLineWidth = 838;
  localparam int FreeWidth = 4;
  localparam int EgrLines = 6;
  localparam int NodeWidth = 5;
  localparam int ErrorWidth = 78;
  localparam int ErrLostWidth = 14;

  localparam logic [1:0] DatCompData = 2'd0;
  localparam logic [NodeWidth-1:0] SliceNode = 5'd24;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                     clk;
  reg                     rst_n;
  reg                     ibuf_wr_valid_i;
  reg  [   DbidWidth-1:0] ibuf_wr_idx_i;
  reg                     ibuf_wr_beat_i;
  reg  [   BeatWidth-1:0] ibuf_wr_data_i;
  reg  [   BeatBytes-1:0] ibuf_wr_be_i;
  reg                     ibuf_wr_poison_i;
  reg                     ibuf_rd_valid_i;
  reg  [   DbidWidth-1:0] ibuf_rd_idx_i;
  wire                    ibuf_rd_valid_o;
  wire [   LineWidth-1:0] ibuf_rd_data_o;
  wire [   LineBytes-1:0] ibuf_rd_be_o;
  wire                    ibuf_rd_poison_o;
  reg                     egr_push_i;
  reg  [EgrLineWidth-1:0] egr_line_i;
  wire [   FreeWidth-1:0] egr_free_o;
  wire                    egr_valid_o;
  wire [    DatWidth-1:0] egr_beat_o;
  reg                     egr_ready_i;
  wire                    egr_last_o;
  wire [   DbidWidth-1:0] egr_last_trk_o;
  reg                     arr_err_valid_i;
  reg  [  ErrorWidth-1:0] arr_err_i;
  reg                     mbuf_err_valid_i;
  reg  [  ErrorWidth-1:0] mbuf_err_i;
  wire                    err_valid_o;
  wire [  ErrorWidth-1:0] err_o;
  wire [ErrLostWidth-1:0] err_lost_o;

  crw_dat_buf_layout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ibuf_wr_valid_i (ibuf_wr_valid_i),
      .ibuf_wr_idx_i   (ibuf_wr_idx_i),
      .ibuf_wr_beat_i  (ibuf_wr_beat_i),
      .ibuf_wr_data_i  (ibuf_wr_data_i),
      .ibuf_wr_be_i    (ibuf_wr_be_i),
      .ibuf_wr_poison_i(ibuf_wr_poison_i),
      .ibuf_rd_valid_i (ibuf_rd_valid_i),
      .ibuf_rd_idx_i   (ibuf_rd_idx_i),
      .ibuf_rd_valid_o (ibuf_rd_valid_o),
      .ibuf_rd_data_o  (ibuf_rd_data_o),
      .ibuf_rd_be_o    (ibuf_rd_be_o),
      .ibuf_rd_poison_o(ibuf_rd_poison_o),
      .egr_push_i      (egr_push_i),
      .egr_line_i      (egr_line_i),
      .egr_free_o      (egr_free_o),
      .egr_valid_o     (egr_valid_o),
      .egr_beat_o      (egr_beat_o),
      .egr_ready_i     (egr_ready_i),
      .egr_last_o      (egr_last_o),
      .egr_last_trk_o  (egr_last_trk_o),
      .arr_err_valid_i (arr_err_valid_i),
      .arr_err_i       (arr_err_i),
      .mbuf_err_valid_i(mbuf_err_valid_i),
      .mbuf_err_i      (mbuf_err_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_lost_o      (err_lost_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Outputs that must be known on every falling edge after reset
  wire [FreeWidth+4+ErrLostWidth-1:0] control = {
    ibuf_rd_valid_o, egr_free_o, egr_valid_o, egr_last_o, err_valid_o, err_lost_o
  };

  // Fields read only with their valids
  wire [LineWidth+LineBytes+1+DatWidth+DbidWidth+ErrorWidth-1:0] qualified = {
    ibuf_rd_valid_o ? {ibuf_rd_data_o, ibuf_rd_be_o, ibuf_rd_poison_o} :
                      {(LineWidth + LineBytes + 1) {1'b0}},
    egr_valid_o ? egr_beat_o : {DatWidth{1'b0}},
    egr_last_o ? egr_last_trk_o : {DbidWidth{1'b0}},
    err_valid_o ? err_o : {ErrorWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer beats;
  integer lasts;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    beats          = 0;
    lasts          = 0;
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
      if (err_valid_o === 1'b1) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: error event on clean lines", cycle);
      end
      if (egr_valid_o === 1'b1 && egr_ready_i === 1'b1) beats = beats + 1;
      if (egr_last_o === 1'b1) lasts = lasts + 1;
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
      ibuf_wr_valid_i  = 1'bx;
      ibuf_wr_idx_i    = 'x;
      ibuf_wr_beat_i   = 1'bx;
      ibuf_wr_data_i   = 'x;
      ibuf_wr_be_i     = 'x;
      ibuf_wr_poison_i = 1'bx;
      ibuf_rd_valid_i  = 1'bx;
      ibuf_rd_idx_i    = 'x;
      egr_push_i       = 1'bx;
      egr_line_i       = 'x;
      egr_ready_i      = 1'bx;
      arr_err_valid_i  = 1'bx;
      arr_err_i        = 'x;
      mbuf_err_valid_i = 1'bx;
      mbuf_err_i       = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low, and the link takes a
  // beat in every cycle
  task automatic idle;
    begin
      ibuf_wr_valid_i  = 1'b0;
      ibuf_wr_idx_i    = 'x;
      ibuf_wr_beat_i   = 1'bx;
      ibuf_wr_data_i   = 'x;
      ibuf_wr_be_i     = 'x;
      ibuf_wr_poison_i = 1'bx;
      ibuf_rd_valid_i  = 1'b0;
      ibuf_rd_idx_i    = 'x;
      egr_push_i       = 1'b0;
      egr_line_i       = 'x;
      egr_ready_i      = 1'b1;
      arr_err_valid_i  = 1'b0;
      arr_err_i        = 'x;
      mbuf_err_valid_i = 1'b0;
      mbuf_err_i       = 'x;
    end
  endtask

  reg     [LineWidth-1:0] line_data  [Lines];
  integer                 line;
  integer                 beat;
  integer                 wait_cycle;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Two-beat lines into the ingress buffer, each read back whole
    for (line = 0; line < Lines; line = line + 1) begin
      line_data[line] = {16{$urandom}};
      for (beat = 0; beat < 2; beat = beat + 1) begin
        ibuf_wr_valid_i  = 1'b1;
        ibuf_wr_idx_i    = DbidWidth'(line * 7);
        ibuf_wr_beat_i   = beat;
        ibuf_wr_data_i   = line_data[line][beat*BeatWidth+:BeatWidth];
        ibuf_wr_be_i     = '1;
        ibuf_wr_poison_i = 1'b0;
        next_cycle();
      end
      idle();
      next_cycle();
    end
    for (line = 0; line < Lines; line = line + 1) begin
      ibuf_rd_valid_i = 1'b1;
      ibuf_rd_idx_i   = DbidWidth'(line * 7);
      next_cycle();
      idle();
      wait_cycle = 0;
      @(negedge clk);
      while (ibuf_rd_valid_o !== 1'b1 && wait_cycle < WaitCycles) begin
        next_cycle();
        @(negedge clk);
        wait_cycle = wait_cycle + 1;
      end
      if (ibuf_rd_valid_o !== 1'b1 || ibuf_rd_data_o !== line_data[line] || ibuf_rd_be_o !== '1 ||
          ibuf_rd_poison_o !== 1'b0) begin
        errors = errors + 1;
        $display("ERROR ingress line %0d: valid %b be %h poison %b data match %b", line,
                 ibuf_rd_valid_o, ibuf_rd_be_o, ibuf_rd_poison_o,
                 ibuf_rd_data_o === line_data[line]);
      end
      next_cycle();
    end

    // Two-beat CompData lines through the egress
    for (line = 0; line < Lines; line = line + 1) begin
      egr_push_i = 1'b1;
      egr_line_i = {
        DatCompData,
        SliceNode,
        NodeWidth'(line),
        8'(line),
        DbidWidth'(line),
        3'd1,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        2'd0,
        {BeatBytes{1'b1}},
        {BeatWidth{1'b0}},
        1'b0,
        1'b0,
        1'b0,
        line_data[line]
      };
      next_cycle();
      idle();
      repeat (3) next_cycle();
    end
    repeat (DrainCycles) next_cycle();
    if (beats != 2 * Lines || lasts != Lines || egr_free_o !== FreeWidth'(EgrLines)) begin
      errors = errors + 1;
      $display("ERROR egress: %0d beats, %0d last beats, %0d lines free", beats, lasts, egr_free_o);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_dat_buf_gate: PASS");
    else $display("tb_crw_dat_buf_gate: FAIL");
    $finish;
  end

endmodule
