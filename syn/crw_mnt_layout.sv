// =============================================================================
// crw_mnt_layout.sv : maintenance, link glue and protocol errors at layout sizes
// =============================================================================

module crw_mnt_layout
  import crw_pkg::*;
#(
    localparam int unsigned Channels = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic      [SliceIdWidth-1:0] slice_id_i,
    input ras_ctl_t                     ras_ctl_i,
    input core_vec_t                    disabled_i,

    // maintenance
    output logic     init_valid_o,
    output logic     init_tag_valid_o,
    output sf_set_t  init_set_o,
    output logic     init_done_o,
    output logic     mnt_valid_o,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_ready_i,
    input  logic     mnt_live_i,
    output logic     mnt_busy_o,
    output logic     mnt_done_o,

    // link ingress
    input  slice_in_t                link_i,
    output logic                     req_valid_o,
    output req_flit_t                req_o,
    output logic                     ack_valid_o,
    output node_id_t                 ack_src_o,
    output txn_id_t                  ack_txn_o,
    output dbid_t                    ack_dbid_o,
    output logic                     snp_rsp_valid_o,
    output logic                     snp_dat_valid_o,
    input  logic                     snp_dat_accept_i,
    output logic      [Channels-1:0] prot_valid_o,
    output logic      [         7:0] prot_code_o     [Channels],
    output logic                     ibuf_wr_valid_o,
    output dbid_t                    ibuf_wr_idx_o,
    output logic                     ibuf_wr_beat_o,
    output beat_t                    ibuf_wr_data_o,
    output beat_be_t                 ibuf_wr_be_o,
    output logic                     ibuf_wr_poison_o,
    output logic                     wdata_valid_o,
    output dbid_t                    wdata_trk_o,
    output logic                     wdata_cancel_o,
    input  dbid_vec_t                wdata_wait_i,
    output logic                     wdata_unexp_o,
    output logic                     req_credit_o,
    output logic                     rsp_credit_o,
    output logic                     dat_credit_o,

    // link egress
    input  logic      pass_valid_i,
    input  pass_req_t pass_i,
    input  logic      res_valid_i,
    input  pass_res_t res_i,
    input  logic      fill_take_i,
    input  node_id_t  fill_src_i,
    input  logic      push_valid_i,
    input  logic      push_claim_i,
    input  node_id_t  push_tgt_i,
    input  logic      push_one_beat_i,
    output port_vec_t dat_room_o,
    output port_vec_t rsp_room_o,
    input  logic      pipe_rsv_i,
    input  logic      pipe_cancel_i,
    output logic      pipe_rsv_ok_o,
    input  logic      pipe_valid_i,
    input  rsp_flit_t pipe_rsp_i,
    input  logic      trk_valid_i,
    input  rsp_flit_t trk_rsp_i,
    output logic      trk_ready_o,
    input  logic      egr_valid_i,
    input  dat_flit_t egr_beat_i,
    output logic      egr_ready_o,
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_o,
    output logic      dat_valid_o,
    output dat_flit_t dat_o,

    // protocol error events
    input  logic     [Channels-1:0] evt_valid_i,
    input  logic     [Channels-1:0] evt_addr_valid_i,
    input  addr_t                   evt_addr_i      [Channels],
    input  logic     [         7:0] evt_code_i      [Channels],
    output logic     [Channels-1:0] err_valid_o,
    output err_evt_t                err_o           [Channels]
);

  crw_mnt #(
      .Cfg(CrwCfgLayout)
  ) u_mnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .ras_ctl_i       (ras_ctl_i),
      .init_valid_o    (init_valid_o),
      .init_tag_valid_o(init_tag_valid_o),
      .init_set_o      (init_set_o),
      .init_done_o     (init_done_o),
      .req_valid_o     (mnt_valid_o),
      .req_o           (mnt_req_o),
      .req_ready_i     (mnt_ready_i),
      .live_i          (mnt_live_i),
      .busy_o          (mnt_busy_o),
      .done_o          (mnt_done_o)
  );

  crw_slice_ingress #(
      .Cfg(CrwCfgLayout)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_i     (init_done_o),
      .disabled_i      (disabled_i),
      .link_i          (link_i),
      .req_valid_o     (req_valid_o),
      .req_o           (req_o),
      .ack_valid_o     (ack_valid_o),
      .ack_src_o       (ack_src_o),
      .ack_txn_o       (ack_txn_o),
      .ack_dbid_o      (ack_dbid_o),
      .snp_rsp_valid_o (snp_rsp_valid_o),
      .snp_dat_valid_o (snp_dat_valid_o),
      .snp_dat_accept_i(snp_dat_accept_i),
      .prot_valid_o    (prot_valid_o),
      .prot_code_o     (prot_code_o),
      .ibuf_wr_valid_o (ibuf_wr_valid_o),
      .ibuf_wr_idx_o   (ibuf_wr_idx_o),
      .ibuf_wr_beat_o  (ibuf_wr_beat_o),
      .ibuf_wr_data_o  (ibuf_wr_data_o),
      .ibuf_wr_be_o    (ibuf_wr_be_o),
      .ibuf_wr_poison_o(ibuf_wr_poison_o),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_trk_o     (wdata_trk_o),
      .wdata_cancel_o  (wdata_cancel_o),
      .wdata_wait_i    (wdata_wait_i),
      .wdata_unexp_o   (wdata_unexp_o),
      .req_credit_o    (req_credit_o),
      .rsp_credit_o    (rsp_credit_o),
      .dat_credit_o    (dat_credit_o)
  );

  crw_slice_egress #(
      .Cfg(CrwCfgLayout)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .disabled_i     (disabled_i),
      .pass_valid_i   (pass_valid_i),
      .pass_i         (pass_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .fill_take_i    (fill_take_i),
      .fill_src_i     (fill_src_i),
      .push_valid_i   (push_valid_i),
      .push_claim_i   (push_claim_i),
      .push_tgt_i     (push_tgt_i),
      .push_one_beat_i(push_one_beat_i),
      .dat_room_o     (dat_room_o),
      .rsp_room_o     (rsp_room_o),
      .pipe_rsv_i     (pipe_rsv_i),
      .pipe_cancel_i  (pipe_cancel_i),
      .pipe_rsv_ok_o  (pipe_rsv_ok_o),
      .pipe_valid_i   (pipe_valid_i),
      .pipe_rsp_i     (pipe_rsp_i),
      .trk_valid_i    (trk_valid_i),
      .trk_rsp_i      (trk_rsp_i),
      .trk_ready_o    (trk_ready_o),
      .egr_valid_i    (egr_valid_i),
      .egr_beat_i     (egr_beat_i),
      .egr_ready_o    (egr_ready_o),
      .rsp_credit_i   (link_i.rsp_credit),
      .dat_credit_i   (link_i.dat_credit),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .dat_valid_o    (dat_valid_o),
      .dat_o          (dat_o)
  );

  crw_snp_prot u_prot (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (evt_valid_i),
      .addr_valid_i(evt_addr_valid_i),
      .addr_i      (evt_addr_i),
      .code_i      (evt_code_i),
      .err_valid_o (err_valid_o),
      .err_o       (err_o)
  );

endmodule
