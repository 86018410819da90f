// =============================================================================
// crw_dat_buf_layout.sv : Data unit line buffers at layout sizes
// =============================================================================

module crw_dat_buf_layout
  import crw_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            ibuf_wr_valid_i,
    input  dbid_t           ibuf_wr_idx_i,
    input  logic            ibuf_wr_beat_i,
    input  beat_t           ibuf_wr_data_i,
    input  beat_be_t        ibuf_wr_be_i,
    input  logic            ibuf_wr_poison_i,
    input  logic            ibuf_rd_valid_i,
    input  dbid_t           ibuf_rd_idx_i,
    output logic            ibuf_rd_valid_o,
    output line_t           ibuf_rd_data_o,
    output line_be_t        ibuf_rd_be_o,
    output logic            ibuf_rd_poison_o,
    input  logic            egr_push_i,
    input  egr_line_t       egr_line_i,
    output logic      [3:0] egr_free_o,
    output logic            egr_valid_o,
    output dat_flit_t       egr_beat_o,
    input  logic            egr_ready_i,
    output logic            egr_last_o,
    output dbid_t           egr_last_trk_o,
    input  logic            arr_err_valid_i,
    input  err_evt_t        arr_err_i,
    input  logic            mbuf_err_valid_i,
    input  err_evt_t        mbuf_err_i,
    output logic            err_valid_o,
    output err_evt_t        err_o,
    output err_lost_t       err_lost_o
);

  crw_dat_buf #(
      .Cfg(CrwCfgLayout)
  ) u_dat_buf (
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

endmodule
