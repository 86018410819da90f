// =============================================================================
// crw_dat.sv : LLC data unit, array and line buffers
// =============================================================================

module crw_dat
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic            clk,
    input  logic            rst_n,
    // array access, one per cycle
    input  logic            acc_valid_i,
    input  dat_acc_t        acc_i,
    // read result
    output logic            rd_valid_o,
    output dat_rd_t         rd_o,
    // correction write-back
    output logic            corr_req_o,
    input  logic            corr_gnt_i,
    output logic            corr_done_o,
    output dbid_t           corr_done_trk_o,
    // ingress line buffer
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
    // egress
    input  logic            egr_push_i,
    input  egr_line_t       egr_line_i,
    output logic      [3:0] egr_free_o,
    output logic            egr_valid_o,
    output dat_flit_t       egr_beat_o,
    input  logic            egr_ready_i,
    output logic            egr_last_o,
    output dbid_t           egr_last_trk_o,
    // error events, the merge buffer's merged here
    input  logic            mbuf_err_valid_i,
    input  err_evt_t        mbuf_err_i,
    output logic            err_valid_o,
    output err_evt_t        err_o,
    output err_lost_t       err_lost_o
);

  logic     arr_err_valid;
  err_evt_t arr_err;

  // ===========================================================================
  // Array
  // ===========================================================================

  crw_dat_arr #(
      .Cfg(Cfg)
  ) u_arr (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_valid_i    (acc_valid_i),
      .acc_i          (acc_i),
      .rd_valid_o     (rd_valid_o),
      .rd_o           (rd_o),
      .corr_req_o     (corr_req_o),
      .corr_gnt_i     (corr_gnt_i),
      .corr_done_o    (corr_done_o),
      .corr_done_trk_o(corr_done_trk_o),
      .err_valid_o    (arr_err_valid),
      .err_o          (arr_err)
  );

  // ===========================================================================
  // Line buffers and error lane
  // ===========================================================================

  crw_dat_buf #(
      .Cfg(Cfg)
  ) u_buf (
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
      .arr_err_valid_i (arr_err_valid),
      .arr_err_i       (arr_err),
      .mbuf_err_valid_i(mbuf_err_valid_i),
      .mbuf_err_i      (mbuf_err_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_lost_o      (err_lost_o)
  );

endmodule
