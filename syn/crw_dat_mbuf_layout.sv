// =============================================================================
// crw_dat_mbuf_layout.sv : Merge buffer and atomic unit at layout sizes
// =============================================================================

module crw_dat_mbuf_layout
  import crw_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    output logic                         free_o,
    input  logic                         alloc_i,
    input  dbid_t                        alloc_trk_i,
    input  req_flit_t                    alloc_req_i,
    input  logic                         alloc_poison_i,
    input  dbid_vec_t                    release_i,
    input  logic                         wr_valid_i,
    input  logic                         wr_wdata_i,
    input  dbid_t                        wr_idx_i,
    input  logic                         wr_beat_i,
    input  beat_t                        wr_data_i,
    input  beat_be_t                     wr_be_i,
    input  logic                         wr_poison_i,
    output logic                         wr_claim_o,
    input  logic                         egr_push_i,
    input  egr_line_t                    egr_line_i,
    output logic                         egr_claim_o,
    input  logic                         rd_valid_i,
    input  dbid_t                        rd_idx_i,
    output logic                         rd_pass_o,
    input  logic                         ibuf_valid_i,
    input  line_t                        ibuf_data_i,
    input  line_be_t                     ibuf_be_i,
    input  logic                         ibuf_poison_i,
    input  logic                         fetch_poison_i,
    output logic                         rd_valid_o,
    output line_t                        rd_data_o,
    output line_be_t                     rd_be_o,
    output logic                         rd_poison_o,
    input  logic                         push_i,
    input  dbid_t                        push_trk_i,
    output egr_line_t                    push_line_o,
    output logic                         done_valid_o,
    output dbid_t                        done_trk_o
);

  crw_dat_mbuf #(
      .Cfg(CrwCfgLayout)
  ) u_mbuf (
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
      .done_trk_o    (done_trk_o)
  );

endmodule
