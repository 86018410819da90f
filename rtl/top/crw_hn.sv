// =============================================================================
// crw_hn.sv : Crewel-HN coherent home node top level
// =============================================================================

module crw_hn
  import crw_pkg::*;
#(
    parameter cfg_t Cfg         = CrwCfgFull,
    parameter type  port_in_t   = crw_pkg::port_in_t,
    parameter type  port_out_t  = crw_pkg::port_out_t,
    parameter type  slice_in_t  = crw_pkg::slice_in_t,
    parameter type  slice_out_t = crw_pkg::slice_out_t,
    parameter type  axi_req_t   = crw_pkg::axi_req_t,
    parameter type  axi_rsp_t   = crw_pkg::axi_rsp_t,
    parameter type  apb_req_t   = crw_pkg::apb_req_t,
    parameter type  apb_rsp_t   = crw_pkg::apb_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  port_in_t  core_in_i    [ Cfg.NumCores],
    output port_out_t core_out_o   [ Cfg.NumCores],
    input  axi_req_t  io_axi_req_i [    Cfg.NumIo],
    output axi_rsp_t  io_axi_rsp_o [    Cfg.NumIo],
    output axi_req_t  mem_axi_req_o[Cfg.NumSlices],
    input  axi_rsp_t  mem_axi_rsp_i[Cfg.NumSlices],
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  crw_rst_sync u_rst_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // ===========================================================================
  // Core credit staging
  // ===========================================================================

  // Cores may return their first credits in the cycle after rst_n rises, while the crossbar
  // is still held by the synchronizer. The credit bits are delayed by the synchronizer depth
  // so that none is lost. These flops follow rst_n directly, so its release must meet
  // recovery and removal timing at clk.
  localparam int unsigned StageDepth = 2;

  typedef struct packed {
    logic snp;
    logic rsp;
    logic dat;
  } credit_bits_t;

  credit_bits_t credit_stage_q[Cfg.NumCores] [StageDepth];
  port_in_t     core_in_staged[Cfg.NumCores];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        for (int stage = 0; stage < StageDepth; stage++) begin
          credit_stage_q[core][stage] <= '0;
        end
      end
    end else begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        credit_stage_q[core][0] <= '{
            snp: core_in_i[core].snp_credit,
            rsp: core_in_i[core].rsp_credit,
            dat: core_in_i[core].dat_credit
        };
        for (int stage = 1; stage < StageDepth; stage++) begin
          credit_stage_q[core][stage] <= credit_stage_q[core][stage-1];
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < Cfg.NumCores; core++) begin
      core_in_staged[core]            = core_in_i[core];
      core_in_staged[core].snp_credit = credit_stage_q[core][StageDepth-1].snp;
      core_in_staged[core].rsp_credit = credit_stage_q[core][StageDepth-1].rsp;
      core_in_staged[core].dat_credit = credit_stage_q[core][StageDepth-1].dat;
    end
  end

  // ===========================================================================
  // Crossbar
  // ===========================================================================

  port_in_t io_in[Cfg.NumIo];
  port_out_t io_out[Cfg.NumIo];
  slice_in_t slice_in[Cfg.NumSlices];
  slice_out_t slice_out[Cfg.NumSlices];
  core_vec_t slice_disabled[Cfg.NumSlices];

  crw_xbar #(
      .Cfg        (Cfg),
      .port_in_t  (port_in_t),
      .port_out_t (port_out_t),
      .slice_in_t (slice_in_t),
      .slice_out_t(slice_out_t)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .core_in_i  (core_in_staged),
      .core_out_o (core_out_o),
      .io_in_i    (io_in),
      .io_out_o   (io_out),
      .slice_in_o (slice_in),
      .slice_out_i(slice_out),
      .disabled_i (slice_disabled)
  );

  // ===========================================================================
  // Slices
  // ===========================================================================

  part_cfg_t  part_cfg [  NumPartsMax];
  ras_ctl_t   ras_ctl;
  slice_sts_t slice_sts[Cfg.NumSlices];

  logic       [NumErrLanes-1:0] err_valid[Cfg.NumSlices];
  err_evt_t                     err_evt  [Cfg.NumSlices] [NumErrLanes];
  err_lost_t                    err_lost [Cfg.NumSlices] [  NumErrSrc];

  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : g_slice
    crw_slice #(
        .Cfg        (Cfg),
        .slice_in_t (slice_in_t),
        .slice_out_t(slice_out_t),
        .axi_req_t  (axi_req_t),
        .axi_rsp_t  (axi_rsp_t)
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .slice_id_i   (SliceIdWidth'(slice)),
        .link_i       (slice_in[slice]),
        .link_o       (slice_out[slice]),
        .mem_axi_req_o(mem_axi_req_o[slice]),
        .mem_axi_rsp_i(mem_axi_rsp_i[slice]),
        .part_cfg_i   (part_cfg),
        .ras_ctl_i    (ras_ctl),
        .sts_o        (slice_sts[slice]),
        .err_valid_o  (err_valid[slice]),
        .err_evt_o    (err_evt[slice]),
        .err_lost_o   (err_lost[slice])
    );
  end

  // ===========================================================================
  // Register block
  // ===========================================================================

  part_id_t io_part[Cfg.NumIo];

  crw_ras #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ras (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .irq_o      (irq_o),
      .part_cfg_o (part_cfg),
      .io_part_o  (io_part),
      .ras_ctl_o  (ras_ctl),
      .slice_sts_i(slice_sts),
      .err_valid_i(err_valid),
      .err_evt_i  (err_evt),
      .err_lost_i (err_lost)
  );

  // Each slice also disables a core in the cycle its own snoop times out, before the register
  // block has the bit, and the crossbar must use the same view as that slice
  always_comb begin
    for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
      slice_disabled[slice] = ras_ctl.snp_disabled | slice_sts[slice].snp_disable_set;
    end
  end

  // ===========================================================================
  // I/O bridges
  // ===========================================================================

  for (genvar io = 0; io < Cfg.NumIo; io++) begin : g_io
    crw_io #(
        .Cfg       (Cfg),
        .IoIndex   (io),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .port_in_t (port_in_t),
        .port_out_t(port_out_t)
    ) u_io (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .part_i   (io_part[io]),
        .axi_req_i(io_axi_req_i[io]),
        .axi_rsp_o(io_axi_rsp_o[io]),
        .port_o   (io_in[io]),
        .port_i   (io_out[io])
    );
  end

endmodule
