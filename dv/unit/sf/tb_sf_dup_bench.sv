// =============================================================================
// tb_sf_dup_bench.sv : Filter lookups of a line beside a stale entry
// =============================================================================

module tb_sf_dup_bench
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgSmall
) (
    input  logic  clk,
    input  logic  start_i,
    output logic  done_o,
    output int    errors_o,
    output string name_o
);

  // ===========================================================================
  // Geometry and entry layout
  // ===========================================================================

  localparam int Sets = Cfg.SfSets;
  localparam int Ways = Cfg.SfWays;
  localparam int SetWidth = $clog2(Sets);
  localparam int TagWidth = AddrWidth - LineOffWidth - SetWidth;
  localparam int CheckWidth = crw_ecc_pkg::secded_check_bits(TagWidth);
  localparam int CodeWidth = TagWidth + CheckWidth;
  localparam int StateWidth = $bits(sf_state_t);
  localparam int EntryWidth = CodeWidth + StateWidth + 1;

  localparam int TestSet = 5;
  localparam int PassGap = 8;

  typedef logic [TagWidth-1:0] tag_t;

  typedef struct {
    bit        hit;
    sf_state_t state;
    bit        unknown;
    bit        par_other;
    bit        par_own;
  } result_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic      rst_n;
  logic      init_valid;
  sf_set_t   init_set;
  logic      lkp_valid;
  addr_t     lkp_addr;
  logic      p3_hit;
  sf_state_t p3_state;
  logic      p3_unknown;
  logic      p4_par_other;
  logic      p4_par_own;
  logic      upd_valid;
  sf_upd_t   upd;
  logic      vic_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  crw_sf #(
      .Cfg(Cfg)
  ) u_sf (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      ('0),
      .init_valid_i    (init_valid),
      .init_set_i      (init_set),
      .lkp_valid_i     (lkp_valid),
      .lkp_addr_i      (lkp_addr),
      .lkp_walk_i      (1'b0),
      .p3_hit_o        (p3_hit),
      .p3_state_o      (p3_state),
      .p3_unknown_o    (p3_unknown),
      .p3_ue_o         (),
      .p3_full_o       (),
      .p4_par_other_o  (p4_par_other),
      .p4_par_own_o    (p4_par_own),
      .p4_more_o       (),
      .handoff_i       (1'b0),
      .handoff_own_i   (1'b0),
      .upd_valid_i     (upd_valid),
      .upd_i           (upd),
      .p5_vic_valid_o  (vic_valid),
      .p5_vic_addr_o   (),
      .p5_vic_targets_o(),
      .p5_vic_own_o    (),
      .p5_vic_owner_o  (),
      .err_valid_o     (),
      .err_o           (),
      .err_lost_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Passes
  // ===========================================================================

  function automatic void fail(string message);
    errors_o++;
    $display("TEST FAILED %s: %s", name_o, message);
    $error("%s", message);
  endfunction

  // A line of the test set whose address hashes to this slice, so that a
  // safe-form entry of it is offered for a hand-off
  function automatic addr_t line_of(int index);
    tag_t tag;
    tag = tag_t'(index * 16);
    while (slice_hash(addr_t'({tag, SetWidth'(TestSet), LineOffWidth'(0)})) != '0) tag++;
    return addr_t'({tag, SetWidth'(TestSet), LineOffWidth'(0)});
  endfunction

  function automatic sf_state_t held_by(int core);
    sf_state_t state;
    state          = '0;
    state.presence = core_vec_t'(1) << core;
    state.own      = SfOwnNone;
    return state;
  endfunction

  // One pass, with an optional P4 update, and its P3 and P4 results
  task automatic run_pass(input addr_t addr, input sf_upd_op_e op, input sf_sel_e sel,
                          input sf_state_t state, output result_t result);
    lkp_valid = 1'b1;
    lkp_addr  = addr;
    @(negedge clk);
    lkp_valid = 1'b0;
    repeat (2) @(negedge clk);
    result.hit     = p3_hit;
    result.state   = p3_state;
    result.unknown = p3_unknown;
    @(negedge clk);
    result.par_other = p4_par_other;
    result.par_own   = p4_par_own;
    upd_valid        = (op != SfNone);
    upd              = '{op: op, sel: sel, state: state};
    @(negedge clk);
    upd_valid = 1'b0;
    if (vic_valid) fail($sformatf("pass of %h evicted an entry of a set with a free way", addr));
    repeat (PassGap - 5) @(negedge clk);
  endtask

  task automatic write_new(addr_t addr, int core);
    result_t result;
    run_pass(addr, SfWrite, SfSelNew, held_by(core), result);
    if (result.hit) fail($sformatf("line %h hit before its entry was written", addr));
  endtask

  task automatic clear_hit(addr_t addr);
    result_t result;
    run_pass(addr, SfClear, SfSelHit, '0, result);
    if (!result.hit) fail($sformatf("line %h missed before its clear", addr));
  endtask

  // Flip the parity bit of one way of the test set
  task automatic flip_state(int way);
    u_sf.u_set.u_ram.gen_model.u_model.flip_bit(TestSet, way * EntryWidth + CodeWidth);
  endtask

  // Way 1 keeps the tag of the line after its clear, and the line is then
  // written again into way 0, the lowest free way.
  task automatic stale_beside_live(addr_t line, addr_t other);
    write_new(other, 3);
    write_new(line, 2);
    clear_hit(line);
    clear_hit(other);
    write_new(line, 2);
  endtask

  // The line's own entry holds exactly one core and is never reported in
  // its safe form, and a later pass of another line of the set finds no
  // safe-form entry of it
  task automatic check_live(string step, addr_t line, addr_t other);
    result_t result;
    run_pass(line, SfNone, SfSelHit, '0, result);
    if (!result.hit || result.state != held_by(2) || result.unknown || result.par_own) begin
      fail($sformatf(
           "%s: line %h hit %0d presence %h own %s unknown %0d, expected its entry of core 2",
           step,
           line,
           result.hit,
           result.state.presence,
           result.state.own.name(),
           result.unknown
           ));
    end
    run_pass(other, SfNone, SfSelHit, '0, result);
    if (result.hit || result.par_other) begin
      fail($sformatf(
           "%s: line %h hit %0d, safe-form entry of another line %0d after the line's own pass",
           step,
           other,
           result.hit,
           result.par_other
           ));
    end
  endtask

  task automatic reset_and_init();
    rst_n      = 1'b0;
    lkp_valid  = 1'b0;
    init_valid = 1'b0;
    upd_valid  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int set = 0; set < Sets; set++) begin
      init_valid = 1'b1;
      init_set   = sf_set_t'(set);
      @(negedge clk);
    end
    init_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    addr_t   line;
    addr_t   other;
    addr_t   third;
    result_t result;
    name_o     = "dup";
    done_o     = 0;
    errors_o   = 0;
    rst_n      = 1'b0;
    init_valid = 1'b0;
    init_set   = '0;
    lkp_valid  = 1'b0;
    lkp_addr   = '0;
    upd_valid  = 1'b0;
    upd        = '0;
    line       = line_of(1);
    other      = line_of(2);
    third      = line_of(3);
    wait (start_i);
    @(negedge clk);

    // Stale entry read with a parity error in a pass of its own line
    reset_and_init();
    stale_beside_live(line, other);
    flip_state(1);
    check_live("parity error in the line's pass", line, other);

    // Stale entry read with a parity error by a pass of another line, which
    // offers it for a hand-off and, with none taken, writes it back in its
    // safe form with good parity
    reset_and_init();
    stale_beside_live(line, other);
    flip_state(1);
    run_pass(third, SfNone, SfSelHit, '0, result);
    if (result.hit || !result.par_other) begin
      fail($sformatf(
           "pass of %h hit %0d, safe-form entry of another line %0d, expected the stale way offered",
           third,
           result.hit,
           result.par_other
           ));
    end
    check_live("safe form written back", line, other);

    // A safe-form entry alone stays the line's hit
    reset_and_init();
    write_new(line, 2);
    flip_state(0);
    run_pass(line, SfNone, SfSelHit, '0, result);
    if (!result.hit || !result.unknown || !result.par_own) begin
      fail($sformatf(
           "line %h with a parity error in its only entry: hit %0d unknown %0d own %0d",
           line,
           result.hit,
           result.unknown,
           result.par_own
           ));
    end
    run_pass(line, SfNone, SfSelHit, '0, result);
    if (!result.hit || !result.unknown || result.state.presence != '1) begin
      fail($sformatf("line %h lost its safe form after the write-back", line));
    end

    done_o = 1;
  end

endmodule
