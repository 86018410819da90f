// =============================================================================
// crw_mem_layout.sv : Memory master at layout array sizes
// =============================================================================

module crw_mem_layout
  import crw_pkg::*;
#(
    localparam int unsigned NumTrkLayout =
        CrwCfgLayout.TrkGen + CrwCfgLayout.TrkWb + CrwCfgLayout.TrkIo + CrwCfgLayout.TrkVic
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rd_valid_i,
    output logic                         rd_ready_o,
    input  addr_t                        rd_addr_i,
    input  dbid_t                        rd_trk_i,
    output logic      [             4:0] rd_slot_o,
    output logic                         fill_valid_o,
    input  logic                         fill_ready_i,
    output logic      [             4:0] fill_slot_o,
    output dbid_t                        fill_trk_o,
    output logic                         fill_poison_o,
    output logic                         fill_direct_o,
    output line_t                        fill_line_o,
    input  logic      [NumTrkLayout-1:0] fill_room_i,
    input  logic                         rbuf_rd_valid_i,
    input  logic      [             4:0] rbuf_rd_slot_i,
    output logic                         rbuf_rd_valid_o,
    output line_t                        rbuf_rd_data_o,
    output logic      [             1:0] rbuf_rd_poison_o,
    input  logic                         rbuf_free_i,
    input  logic      [             4:0] rbuf_free_slot_i,
    output logic      [             4:0] wr_avail_o,
    input  logic                         wr_rsv_i,
    input  logic                         wr_valid_i,
    input  addr_t                        wr_addr_i,
    input  line_t                        wr_data_i,
    input  logic                         wr_poison_i,
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    output err_lost_t                    err_lost_o
);

  crw_mem #(
      .Cfg      (CrwCfgLayout),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_o      (rd_ready_o),
      .rd_addr_i       (rd_addr_i),
      .rd_trk_i        (rd_trk_i),
      .rd_slot_o       (rd_slot_o),
      .fill_valid_o    (fill_valid_o),
      .fill_ready_i    (fill_ready_i),
      .fill_slot_o     (fill_slot_o),
      .fill_trk_o      (fill_trk_o),
      .fill_poison_o   (fill_poison_o),
      .fill_direct_o   (fill_direct_o),
      .fill_line_o     (fill_line_o),
      .fill_room_i     (fill_room_i),
      .rbuf_rd_valid_i (rbuf_rd_valid_i),
      .rbuf_rd_slot_i  (rbuf_rd_slot_i),
      .rbuf_rd_valid_o (rbuf_rd_valid_o),
      .rbuf_rd_data_o  (rbuf_rd_data_o),
      .rbuf_rd_poison_o(rbuf_rd_poison_o),
      .rbuf_free_i     (rbuf_free_i),
      .rbuf_free_slot_i(rbuf_free_slot_i),
      .wr_avail_o      (wr_avail_o),
      .wr_rsv_i        (wr_rsv_i),
      .wr_valid_i      (wr_valid_i),
      .wr_addr_i       (wr_addr_i),
      .wr_data_i       (wr_data_i),
      .wr_poison_i     (wr_poison_i),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_lost_o      (err_lost_o)
  );

endmodule
