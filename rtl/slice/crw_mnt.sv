// =============================================================================
// crw_mnt.sv : Slice maintenance, reset walk, commands and scrubber
// =============================================================================

module crw_mnt
  import crw_pkg::*;
#(
    parameter cfg_t Cfg       = CrwCfgFull,
    parameter type  mnt_req_t = crw_pkg::mnt_req_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [SliceIdWidth-1:0] slice_id_i,
    input  ras_ctl_t                ras_ctl_i,
    // reset-time walk
    output logic                    init_valid_o,
    output logic                    init_tag_valid_o,
    output sf_set_t                 init_set_o,
    output logic                    init_done_o,
    // victim-pool trackers
    output logic                    req_valid_o,
    output mnt_req_t                req_o,
    input  logic                    req_ready_i,
    input  logic                    live_i,
    // command status
    output logic                    busy_o,
    output logic                    done_o
);

  // ===========================================================================
  // Reset-time walk
  // ===========================================================================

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

  // One set per cycle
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
  // Commands and scrubber
  // ===========================================================================

  logic     cmd_valid;
  mnt_req_t cmd_req;
  logic     cmd_ready;
  logic     scrub_valid;
  mnt_req_t scrub_req;
  logic     scrub_ready;

  crw_mnt_cmd #(
      .Cfg      (Cfg),
      .mnt_req_t(mnt_req_t)
  ) u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_id_i (slice_id_i),
      .start_i    (ras_ctl_i.mnt_start),
      .op_i       (ras_ctl_i.mnt_op),
      .first_i    (ras_ctl_i.mnt_first),
      .last_i     (ras_ctl_i.mnt_last),
      .slice_i    (ras_ctl_i.mnt_slice),
      .set_i      (ras_ctl_i.mnt_set),
      .way_i      (ras_ctl_i.mnt_way),
      .req_valid_o(cmd_valid),
      .req_o      (cmd_req),
      .req_ready_i(cmd_ready),
      .live_i     (live_i),
      .busy_o     (busy_o),
      .done_o     (done_o)
  );

  crw_mnt_scrub #(
      .Cfg      (Cfg),
      .mnt_req_t(mnt_req_t)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_i   (ras_ctl_i.scrub_enable && init_done_o),
      .interval_i (ras_ctl_i.scrub_interval),
      .req_valid_o(scrub_valid),
      .req_o      (scrub_req),
      .req_ready_i(scrub_ready)
  );

  // The snoop-disabled cores are used by the tracker and the snoop engine
  logic unused_ctl;
  assign unused_ctl = ^ras_ctl_i.snp_disabled;

  // Scrub passes are rare, so they go first without starving a command
  assign req_valid_o = scrub_valid || cmd_valid;
  assign req_o       = scrub_valid ? scrub_req : cmd_req;
  assign scrub_ready = req_ready_i && scrub_valid;
  assign cmd_ready   = req_ready_i && !scrub_valid;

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
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_ready && cmd_ready));

endmodule
