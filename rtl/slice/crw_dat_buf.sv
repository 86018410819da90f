// =============================================================================
// crw_dat_buf.sv : Data unit line buffers and error lane
// =============================================================================

module crw_dat_buf
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic            clk,
    input  logic            rst_n,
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
    // error events, the array's and the merge buffer's merged with the buffers'
    input  logic            arr_err_valid_i,
    input  err_evt_t        arr_err_i,
    input  logic            mbuf_err_valid_i,
    input  err_evt_t        mbuf_err_i,
    output logic            err_valid_o,
    output err_evt_t        err_o,
    output err_lost_t       err_lost_o
);

  localparam int unsigned EgrDepth = EgrLines;
  localparam int unsigned IbufLines = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;

  logic     ibuf_err_valid;
  err_evt_t ibuf_err;
  logic     egr_err_valid;
  err_evt_t egr_err;

  // ===========================================================================
  // Ingress line buffer
  // ===========================================================================

  crw_dat_ibuf #(
      .Lines(IbufLines)
  ) u_ibuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid_i (ibuf_wr_valid_i),
      .wr_idx_i   (ibuf_wr_idx_i),
      .wr_beat_i  (ibuf_wr_beat_i),
      .wr_data_i  (ibuf_wr_data_i),
      .wr_be_i    (ibuf_wr_be_i),
      .wr_poison_i(ibuf_wr_poison_i),
      .rd_valid_i (ibuf_rd_valid_i),
      .rd_idx_i   (ibuf_rd_idx_i),
      .rd_valid_o (ibuf_rd_valid_o),
      .rd_data_o  (ibuf_rd_data_o),
      .rd_be_o    (ibuf_rd_be_o),
      .rd_poison_o(ibuf_rd_poison_o),
      .err_valid_o(ibuf_err_valid),
      .err_o      (ibuf_err)
  );

  // ===========================================================================
  // Egress FIFO
  // ===========================================================================

  crw_dat_egr #(
      .Depth(EgrDepth)
  ) u_egr (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (egr_push_i),
      .line_i     (egr_line_i),
      .free_o     (egr_free_o),
      .valid_o    (egr_valid_o),
      .beat_o     (egr_beat_o),
      .ready_i    (egr_ready_i),
      .last_o     (egr_last_o),
      .last_trk_o (egr_last_trk_o),
      .err_valid_o(egr_err_valid),
      .err_o      (egr_err)
  );

  // ===========================================================================
  // Error lane
  // ===========================================================================

  crw_dat_err #(
      .Bufs(3)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .arr_valid_i(arr_err_valid_i),
      .arr_err_i  (arr_err_i),
      .buf_valid_i({mbuf_err_valid_i, egr_err_valid, ibuf_err_valid}),
      .buf_err_i  ('{ibuf_err, egr_err, mbuf_err_i}),
      .err_valid_o(err_valid_o),
      .err_o      (err_o),
      .lost_o     (err_lost_o)
  );

endmodule
