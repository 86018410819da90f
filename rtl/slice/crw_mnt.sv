// =============================================================================
// crw_mnt.sv : Slice maintenance, reset-time array walk
// =============================================================================

module crw_mnt
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic    clk,
    input  logic    rst_n,
    output logic    init_valid_o,
    output logic    init_tag_valid_o,
    output sf_set_t init_set_o,
    output logic    init_done_o
);

  // The walk covers the LLC tag sets and the filter sets together
  localparam int unsigned Sets = (Cfg.SfSets > Cfg.LlcSets) ? Cfg.SfSets : Cfg.LlcSets;
  localparam int unsigned SetWidth = $clog2(Sets);

  typedef enum logic [0:0] {
    MntWalkTag = 1'b0,
    MntIdle    = 1'b1
  } mnt_state_e;

  mnt_state_e                state_q;
  logic       [SetWidth-1:0] set_q;
  logic                      last_set;

  assign last_set = (set_q == SetWidth'(Sets - 1));

  // Reset-time walk, one set per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MntWalkTag;
      set_q   <= '0;
    end else if (state_q == MntWalkTag) begin
      set_q <= set_q + 1'b1;
      if (last_set) begin
        state_q <= MntIdle;
      end
    end
  end

  assign init_valid_o = (state_q == MntWalkTag);
  assign init_set_o = sf_set_t'(set_q);
  assign init_tag_valid_o = init_valid_o && (int'(set_q) < Cfg.LlcSets);
  assign init_done_o = (state_q == MntIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_o && !last_set |=> init_valid_o && init_set_o == $past(
      init_set_o
  ) + 1'b1);
  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_o |=> init_done_o);
  a_walk_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid_o != init_done_o);

endmodule
