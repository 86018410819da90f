// =============================================================================
// tb_crw_snp_gate.sv : reset from X on the crw_snp_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_snp_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Credits = 4;
  localparam int Snoops = 4;
  localparam int WaitCycles = 16;
  localparam int TimeoutCycles = 5000;
  localparam int SilentTracker = 7;
  localparam int SilentCore = 9;
  localparam int DrainCycles = 16;

  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int DbidWidth = 6;
  localparam int NodeWidth = 5;
  localparam int Cores = 16;
  localparam int SnpReqWidth = 40;
  localparam int SnpLinkWidth = 93;
  localparam int RspWidth = 36;
  localparam int DatWidth = 323;
  localparam int ErrorWidth = 78;

  localparam logic [2:0] SnpShared = 3'd0;
  localparam logic [2:0] RspSnpResp = 3'd4;
  localparam logic [2:0] StI = 3'd0;
  localparam logic [NodeWidth-1:0] SliceNode = 5'd24;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                     clk;
  reg                     rst_n;
  reg  [             2:0] slice_id_i;
  reg  [       Cores-1:0] disabled_i;
  reg                     push_i;
  reg  [   DbidWidth-1:0] push_trk_i;
  reg  [   AddrWidth-1:0] push_addr_i;
  reg  [ SnpReqWidth-1:0] push_req_i;
  wire                    ok_o;
  wire                    snp_valid_o;
  wire [SnpLinkWidth-1:0] snp_o;
  reg                     snp_credit_i;
  reg                     rsp_valid_i;
  reg  [    RspWidth-1:0] rsp_i;
  reg                     dat_valid_i;
  reg  [    DatWidth-1:0] dat_i;
  wire                    dat_accept_o;
  wire                    done_valid_o;
  wire [   DbidWidth-1:0] done_trk_o;
  wire                    done_fwded_o;
  wire                    done_data_o;
  wire                    done_poison_o;
  wire [       Cores-1:0] disable_set_o;
  wire                    err_valid_o;
  wire [  ErrorWidth-1:0] err_o;
  wire                    prot_rsp_o;
  wire                    prot_dat_o;

  crw_snp_layout u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   (slice_id_i),
      .disabled_i   (disabled_i),
      .push_i       (push_i),
      .push_trk_i   (push_trk_i),
      .push_addr_i  (push_addr_i),
      .push_req_i   (push_req_i),
      .ok_o         (ok_o),
      .snp_valid_o  (snp_valid_o),
      .snp_o        (snp_o),
      .snp_credit_i (snp_credit_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .dat_valid_i  (dat_valid_i),
      .dat_i        (dat_i),
      .dat_accept_o (dat_accept_o),
      .done_valid_o (done_valid_o),
      .done_trk_o   (done_trk_o),
      .done_fwded_o (done_fwded_o),
      .done_data_o  (done_data_o),
      .done_poison_o(done_poison_o),
      .disable_set_o(disable_set_o),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o),
      .prot_rsp_o   (prot_rsp_o),
      .prot_dat_o   (prot_dat_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Outputs that must be known on every falling edge after reset
  wire [Cores+7-1:0] control = {
    ok_o,
    snp_valid_o,
    dat_accept_o,
    done_valid_o,
    disable_set_o,
    err_valid_o,
    prot_rsp_o,
    prot_dat_o
  };

  // Fields read only with their valids
  wire [SnpLinkWidth+DbidWidth+3+ErrorWidth-1:0] qualified = {
    snp_valid_o ? snp_o : {SnpLinkWidth{1'b0}},
    done_valid_o ? {done_trk_o, done_fwded_o, done_data_o, done_poison_o} :
                   {(DbidWidth + 3) {1'b0}},
    err_valid_o ? err_o : {ErrorWidth{1'b0}}
  };

  reg checking;
  reg timing_out;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;

  initial begin
    checking       = 1'b0;
    timing_out     = 1'b0;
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
          $display(
              "ERROR cycle %0d: unknown outputs, control %h qualified %h", cycle, control, qualified
          );
      end
      if ((err_valid_o === 1'b1 && !timing_out) || prot_rsp_o === 1'b1 || prot_dat_o === 1'b1) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: error event on legal traffic", cycle);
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

  task automatic unknown_inputs;
    begin
      slice_id_i   = 'x;
      disabled_i   = 'x;
      push_i       = 1'bx;
      push_trk_i   = 'x;
      push_addr_i  = 'x;
      push_req_i   = 'x;
      snp_credit_i = 1'bx;
      rsp_valid_i  = 1'bx;
      rsp_i        = 'x;
      dat_valid_i  = 1'bx;
      dat_i        = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      disabled_i   = '0;
      push_i       = 1'b0;
      push_trk_i   = 'x;
      push_addr_i  = 'x;
      push_req_i   = 'x;
      snp_credit_i = 1'b0;
      rsp_valid_i  = 1'b0;
      rsp_i        = 'x;
      dat_valid_i  = 1'b0;
      dat_i        = 'x;
    end
  endtask

  integer snoop;
  reg     timeout_logged;
  reg     core_disabled;
  integer wait_cycle;
  reg     seen;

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

    // Snoop credits from the crossbar
    repeat (Credits) begin
      snp_credit_i = 1'b1;
      next_cycle();
    end
    idle();
    next_cycle();

    // SnpShared to one core each, answered invalid without data
    for (snoop = 0; snoop < Snoops; snoop = snoop + 1) begin
      @(negedge clk);
      if (ok_o !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR snoop %0d: queue not ready", snoop);
      end
      next_cycle();
      push_i = 1'b1;
      push_trk_i = DbidWidth'(snoop);
      push_addr_i = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
      push_req_i = {SnpShared, Cores'(1) << snoop, 1'b0, 1'b0, 5'd0, 8'd0, 1'b0, 4'd0, 1'b0};
      next_cycle();
      idle();

      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        seen = snp_valid_o === 1'b1;
        next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR snoop %0d not sent", snoop);
      end
      snp_credit_i = 1'b1;
      next_cycle();
      idle();

      rsp_valid_i = 1'b1;
      rsp_i = {
        RspSnpResp,
        NodeWidth'(snoop),
        SliceNode,
        8'd0,
        DbidWidth'(snoop),
        StI,
        1'b0,
        1'b0,
        2'd0,
        2'd0
      };
      next_cycle();
      idle();

      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        seen = done_valid_o === 1'b1 && done_trk_o === DbidWidth'(snoop);
        next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR snoop %0d: no completion", snoop);
      end
    end

    // A snoop that its core never answers times out, which logs an error,
    // reports the core for disabling and completes the tracker poisoned
    timing_out = 1'b1;
    push_i = 1'b1;
    push_trk_i = DbidWidth'(SilentTracker);
    push_addr_i = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
    push_req_i = {SnpShared, Cores'(1) << SilentCore, 1'b0, 1'b0, 5'd0, 8'd0, 1'b0, 4'd0, 1'b0};
    next_cycle();
    idle();
    seen = 1'b0;
    timeout_logged = 1'b0;
    core_disabled = 1'b0;
    for (wait_cycle = 0; wait_cycle < TimeoutCycles && !seen; wait_cycle = wait_cycle + 1) begin
      @(negedge clk);
      if (err_valid_o === 1'b1) timeout_logged = 1'b1;
      if (disable_set_o[SilentCore] === 1'b1) core_disabled = 1'b1;
      seen = done_valid_o === 1'b1 && done_trk_o === DbidWidth'(SilentTracker);
      if (seen && done_poison_o !== 1'b0) begin
        errors = errors + 1;
        $display("ERROR timed-out snoop completed poisoned without an owner");
      end
      next_cycle();
    end
    if (!seen || !timeout_logged || !core_disabled) begin
      errors = errors + 1;
      $display("ERROR timeout: completion %b, error event %b, core reported %b", seen,
               timeout_logged, core_disabled);
    end
    repeat (DrainCycles) next_cycle();
    timing_out = 1'b0;

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_snp_gate: PASS");
    else $display("tb_crw_snp_gate: FAIL");
    $finish;
  end

endmodule
