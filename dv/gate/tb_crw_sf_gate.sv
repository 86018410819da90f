// =============================================================================
// tb_crw_sf_gate.sv : reset from X on the crw_sf_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_sf_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Sets = 256;
  localparam int Lookups = 32;
  localparam int LookupGap = 4;
  localparam int DrainCycles = 16;

  localparam int SetWidth = 12;
  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int StateWidth = 22;
  localparam int UpdateWidth = 25;
  localparam int Cores = 16;
  localparam int OwnWidth = 2;
  localparam int CoreIdxWidth = 4;
  localparam int ErrorWidth = 78;
  localparam int ErrLostWidth = 14;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                     clk;
  reg                     rst_n;
  reg  [             2:0] slice_id_i;
  reg                     init_valid_i;
  reg  [    SetWidth-1:0] init_set_i;
  reg                     lkp_valid_i;
  reg  [   AddrWidth-1:0] lkp_addr_i;
  reg                     lkp_walk_i;
  wire                    p3_hit_o;
  wire [  StateWidth-1:0] p3_state_o;
  wire                    p3_unknown_o;
  wire                    p3_ue_o;
  wire                    p3_full_o;
  wire                    p4_par_other_o;
  wire                    p4_par_own_o;
  wire                    p4_more_o;
  reg                     handoff_i;
  reg                     handoff_own_i;
  reg                     upd_valid_i;
  reg  [ UpdateWidth-1:0] upd_i;
  wire                    p5_vic_valid_o;
  wire [   AddrWidth-1:0] p5_vic_addr_o;
  wire [       Cores-1:0] p5_vic_targets_o;
  wire [    OwnWidth-1:0] p5_vic_own_o;
  wire [CoreIdxWidth-1:0] p5_vic_owner_o;
  wire                    err_valid_o;
  wire [  ErrorWidth-1:0] err_o;
  wire [ErrLostWidth-1:0] err_lost_o;

  crw_sf_layout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .init_valid_i    (init_valid_i),
      .init_set_i      (init_set_i),
      .lkp_valid_i     (lkp_valid_i),
      .lkp_addr_i      (lkp_addr_i),
      .lkp_walk_i      (lkp_walk_i),
      .p3_hit_o        (p3_hit_o),
      .p3_state_o      (p3_state_o),
      .p3_unknown_o    (p3_unknown_o),
      .p3_ue_o         (p3_ue_o),
      .p3_full_o       (p3_full_o),
      .p4_par_other_o  (p4_par_other_o),
      .p4_par_own_o    (p4_par_own_o),
      .p4_more_o       (p4_more_o),
      .handoff_i       (handoff_i),
      .handoff_own_i   (handoff_own_i),
      .upd_valid_i     (upd_valid_i),
      .upd_i           (upd_i),
      .p5_vic_valid_o  (p5_vic_valid_o),
      .p5_vic_addr_o   (p5_vic_addr_o),
      .p5_vic_targets_o(p5_vic_targets_o),
      .p5_vic_own_o    (p5_vic_own_o),
      .p5_vic_owner_o  (p5_vic_owner_o),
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
  wire [9+ErrLostWidth-1:0] control = {
    p3_hit_o,
    p3_unknown_o,
    p3_ue_o,
    p3_full_o,
    p4_par_other_o,
    p4_par_own_o,
    p4_more_o,
    p5_vic_valid_o,
    err_valid_o,
    err_lost_o
  };

  // Fields read only with their valids
  wire [StateWidth+AddrWidth+Cores+OwnWidth+CoreIdxWidth+ErrorWidth-1:0] qualified = {
    p3_hit_o ? p3_state_o : {StateWidth{1'b0}},
    p5_vic_valid_o ? {p5_vic_addr_o, p5_vic_targets_o, p5_vic_own_o, p5_vic_owner_o} :
                     {(AddrWidth + Cores + OwnWidth + CoreIdxWidth) {1'b0}},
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
          $display(
              "ERROR cycle %0d: unknown outputs, control %b qualified %h", cycle, control, qualified
          );
      end
      if (p3_hit_o !== 1'b0 || p3_ue_o !== 1'b0 || p3_full_o !== 1'b0 || err_valid_o !== 1'b0) begin
        errors = errors + 1;
        if (errors <= 10)
          $display(
              "ERROR cycle %0d: hit %b ue %b full %b err_valid %b on an empty filter",
              cycle,
              p3_hit_o,
              p3_ue_o,
              p3_full_o,
              err_valid_o
          );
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
      slice_id_i    = 'x;
      init_valid_i  = 1'bx;
      init_set_i    = 'x;
      lkp_valid_i   = 1'bx;
      lkp_addr_i    = 'x;
      lkp_walk_i    = 1'bx;
      handoff_i     = 1'bx;
      handoff_own_i = 1'bx;
      upd_valid_i   = 1'bx;
      upd_i         = 'x;
    end
  endtask

  // Data inputs stay unknown while their valid is low
  task automatic idle;
    begin
      init_valid_i  = 1'b0;
      init_set_i    = 'x;
      lkp_valid_i   = 1'b0;
      lkp_addr_i    = 'x;
      lkp_walk_i    = 1'bx;
      handoff_i     = 1'b0;
      handoff_own_i = 1'b0;
      upd_valid_i   = 1'b0;
      upd_i         = 'x;
    end
  endtask

  integer set;
  integer lookup;
  integer gap;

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

    // Init walk
    for (set = 0; set < Sets; set = set + 1) begin
      init_valid_i = 1'b1;
      init_set_i   = SetWidth'(set);
      next_cycle();
    end
    idle();
    repeat (IdleCycles) next_cycle();

    // Lookups of an empty filter, each followed by its row write with no update
    for (lookup = 0; lookup < Lookups; lookup = lookup + 1) begin
      lkp_valid_i = 1'b1;
      lkp_addr_i = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
      lkp_walk_i = 1'b0;
      next_cycle();
      idle();
      for (gap = 1; gap < LookupGap; gap = gap + 1) next_cycle();
    end
    repeat (DrainCycles) next_cycle();

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_sf_gate: PASS");
    else $display("tb_crw_sf_gate: FAIL");
    $finish;
  end

endmodule
