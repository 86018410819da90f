// =============================================================================
// tb_crw_tag_gate.sv : reset from X on the crw_tag_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_tag_gate;

  localparam real ClockPeriod = 2.5;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Sets = 256;
  localparam int Lookups = 32;
  localparam int LookupGap = 4;
  localparam int DrainCycles = 16;

  localparam int SetWidth = 11;
  localparam int AddrWidth = 48;
  localparam int PartWidth = 3;
  localparam int NumParts = 8;
  localparam int WayWidth = 4;
  localparam int Ways = 16;
  localparam int UpdateWidth = 9;
  localparam int ErrorWidth = 78;
  localparam int ErrLostWidth = 14;
  localparam int AllocBoth = 3;
  localparam int LineOffWidth = 6;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                          clk;
  reg                          rst_n;
  reg                          init_valid;
  reg  [         SetWidth-1:0] init_set;
  reg                          lkp_valid;
  reg  [        AddrWidth-1:0] lkp_addr;
  reg  [        PartWidth-1:0] lkp_part;
  reg  [NumParts*(Ways+2)-1:0] part_cfg;
  reg                          lkp_way_valid;
  reg  [         WayWidth-1:0] lkp_way;
  reg                          lkp_flush;
  reg  [             Ways-1:0] lk_mask;
  reg                          upd_valid;
  reg  [      UpdateWidth-1:0] upd;

  wire                         p3_hit;
  wire [         WayWidth-1:0] p3_hit_way;
  wire                         p3_hit_dirty;
  wire                         p3_hit_locked;
  wire                         p3_ue;
  wire                         p3_ue_dirty;
  wire                         p4_vic_valid;
  wire [         WayWidth-1:0] p4_vic_way;
  wire                         p4_vic_line_valid;
  wire                         p4_vic_dirty;
  wire [        AddrWidth-1:0] p4_vic_addr;
  wire                         p4_more;
  wire                         err_valid;
  wire [       ErrorWidth-1:0] err;
  wire [     ErrLostWidth-1:0] err_lost;

  crw_tag_layout u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid_i       (init_valid),
      .init_set_i         (init_set),
      .lkp_valid_i        (lkp_valid),
      .lkp_addr_i         (lkp_addr),
      .lkp_part_i         (lkp_part),
      .part_cfg_i         (part_cfg),
      .lkp_way_valid_i    (lkp_way_valid),
      .lkp_way_i          (lkp_way),
      .lkp_flush_i        (lkp_flush),
      .lk_mask_i          (lk_mask),
      .p3_hit_o           (p3_hit),
      .p3_hit_way_o       (p3_hit_way),
      .p3_hit_dirty_o     (p3_hit_dirty),
      .p3_hit_locked_o    (p3_hit_locked),
      .p3_ue_o            (p3_ue),
      .p3_ue_dirty_o      (p3_ue_dirty),
      .p4_vic_valid_o     (p4_vic_valid),
      .p4_vic_way_o       (p4_vic_way),
      .p4_vic_line_valid_o(p4_vic_line_valid),
      .p4_vic_dirty_o     (p4_vic_dirty),
      .p4_vic_addr_o      (p4_vic_addr),
      .p4_more_o          (p4_more),
      .upd_valid_i        (upd_valid),
      .upd_i              (upd),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .err_lost_o         (err_lost)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Every output but the victim address and the error record, which are read
  // only with their valids. They are sampled on the falling edge once reset
  // has been asserted.
  localparam int ControlWidth = 2 * WayWidth + 10 + ErrLostWidth;

  wire [ControlWidth-1:0] control = {
    p3_hit,
    p3_hit_way,
    p3_hit_dirty,
    p3_hit_locked,
    p3_ue,
    p3_ue_dirty,
    p4_vic_valid,
    p4_vic_way,
    p4_vic_line_valid,
    p4_vic_dirty,
    p4_more,
    err_valid,
    err_lost
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 10)
        $display("ERROR cycle %0d: control outputs unknown (%b)", cycle, control);
    end
    if (checking && (p3_hit !== 1'b0 || p3_ue !== 1'b0 || err_valid !== 1'b0)) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "ERROR cycle %0d: hit %b ue %b err_valid %b on an empty cache",
            cycle,
            p3_hit,
            p3_ue,
            err_valid
        );
    end
  end

  // =========================================================================
  // Stimulus
  // =========================================================================

  // Data inputs stay unknown while their valid is low, as the flops behind
  // them would be after power-up
  task automatic idle;
    begin
      init_valid    = 1'b0;
      init_set      = {SetWidth{1'bx}};
      lkp_valid     = 1'b0;
      lkp_addr      = {AddrWidth{1'bx}};
      lkp_part      = {PartWidth{1'bx}};
      lkp_way_valid = 1'b0;
      lkp_way       = {WayWidth{1'bx}};
      lkp_flush     = 1'bx;
      upd_valid     = 1'b0;
      upd           = {UpdateWidth{1'bx}};
    end
  endtask

  integer set;
  integer lookup;
  integer gap;

  initial begin
    rst_n    = 1'b0;
    lk_mask  = '0;
    part_cfg = {NumParts{{Ways{1'b1}}, 2'(AllocBoth)}};
    idle();

    // Reset
    repeat (ResetCycles) @(negedge clk);
    checking = 1'b1;
    rst_n    = 1'b1;
    repeat (IdleCycles) @(negedge clk);

    // Init walk
    for (set = 0; set < Sets; set = set + 1) begin
      init_valid = 1'b1;
      init_set   = SetWidth'(set);
      @(negedge clk);
    end
    idle();
    repeat (IdleCycles) @(negedge clk);

    // Lookups of an empty cache
    for (lookup = 0; lookup < Lookups; lookup = lookup + 1) begin
      lkp_valid = 1'b1;
      lkp_addr = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
      lkp_part = PartWidth'(lookup);
      lkp_way_valid = 1'b0;
      lkp_flush = 1'b0;
      @(negedge clk);
      idle();
      for (gap = 1; gap < LookupGap; gap = gap + 1) @(negedge clk);
    end
    repeat (DrainCycles) @(negedge clk);

    // A lookup of a cleared set must choose an invalid way
    if (p4_vic_valid !== 1'b1 || p4_vic_line_valid !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR last victim valid %b line valid %b, expected 1 and 0", p4_vic_valid,
               p4_vic_line_valid);
    end

    $display("cycles %0d, cycles with unknown control outputs %0d, other errors %0d", cycle,
             unknown_cycles, errors);
    if (unknown_cycles == 0 && errors == 0) $display("tb_crw_tag_gate: PASS");
    else $display("tb_crw_tag_gate: FAIL");
    $finish;
  end

endmodule
