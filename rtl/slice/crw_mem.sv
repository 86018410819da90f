// =============================================================================
// crw_mem.sv : AXI4 memory master of a slice
// =============================================================================

module crw_mem
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg       = CrwCfgFull,
    parameter  type         axi_req_t = crw_pkg::axi_req_t,
    parameter  type         axi_rsp_t = crw_pkg::axi_rsp_t,
    localparam int unsigned NumTrk    = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // line read
    input  logic                   rd_valid_i,
    output logic                   rd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // line offset is ignored
    input  addr_t                  rd_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dbid_t                  rd_trk_i,
    output logic      [       4:0] rd_slot_o,
    // fill notification
    output logic                   fill_valid_o,
    input  logic                   fill_ready_i,
    output logic      [       4:0] fill_slot_o,
    output dbid_t                  fill_trk_o,
    output logic                   fill_poison_o,
    output logic                   fill_direct_o,
    output line_t                  fill_line_o,
    input  logic      [NumTrk-1:0] fill_room_i,
    // read buffer port and release
    input  logic                   rbuf_rd_valid_i,
    input  logic      [       4:0] rbuf_rd_slot_i,
    output logic                   rbuf_rd_valid_o,
    output line_t                  rbuf_rd_data_o,
    output logic      [       1:0] rbuf_rd_poison_o,
    input  logic                   rbuf_free_i,
    input  logic      [       4:0] rbuf_free_slot_i,
    // line write with reservation
    output logic      [       4:0] wr_avail_o,
    input  logic                   wr_rsv_i,
    input  logic                   wr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line offset is ignored
    input  addr_t                  wr_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_t                  wr_data_i,
    input  logic                   wr_poison_i,
    // AXI4 master
    output axi_req_t               axi_req_o,
    input  axi_rsp_t               axi_rsp_i,
    // error events
    output logic                   err_valid_o,
    output err_evt_t               err_o,
    output err_lost_t              err_lost_o
);

  localparam int unsigned WrIdxWidth = (Cfg.MemWr > 1) ? $clog2(Cfg.MemWr) : 1;

  logic                      rd_hold;
  logic     [WrIdxWidth-1:0] rd_hold_idx;
  logic                      retire_valid;
  logic     [WrIdxWidth-1:0] retire_idx;

  logic                      rd_err_valid;
  err_evt_t                  rd_err;
  logic                      rd_err_ready;
  logic                      wr_err_valid;
  err_evt_t                  wr_err;
  logic                      wr_err_ready;

  // ===========================================================================
  // Read engine
  // ===========================================================================

  crw_mem_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_o      (rd_ready_o),
      .rd_line_i       (rd_addr_i[AddrWidth-1:LineOffWidth]),
      .rd_trk_i        (rd_trk_i),
      .rd_slot_o       (rd_slot_o),
      .hold_i          (rd_hold),
      .hold_idx_i      (rd_hold_idx),
      .retire_valid_i  (retire_valid),
      .retire_idx_i    (retire_idx),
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
      .ar_valid_o      (axi_req_o.ar_valid),
      .ar_o            (axi_req_o.ar),
      .ar_ready_i      (axi_rsp_i.ar_ready),
      .r_valid_i       (axi_rsp_i.r_valid),
      .r_i             (axi_rsp_i.r),
      .r_ready_o       (axi_req_o.r_ready),
      .err_valid_o     (rd_err_valid),
      .err_o           (rd_err),
      .err_ready_i     (rd_err_ready),
      .err_lost_o      (err_lost_o)
  );

  // ===========================================================================
  // Write engine
  // ===========================================================================

  crw_mem_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_avail_o    (wr_avail_o),
      .wr_rsv_i      (wr_rsv_i),
      .wr_valid_i    (wr_valid_i),
      .wr_line_i     (wr_addr_i[AddrWidth-1:LineOffWidth]),
      .wr_data_i     (wr_data_i),
      .wr_poison_i   (wr_poison_i),
      .rd_line_i     (rd_addr_i[AddrWidth-1:LineOffWidth]),
      .rd_hold_o     (rd_hold),
      .rd_hold_idx_o (rd_hold_idx),
      .retire_valid_o(retire_valid),
      .retire_idx_o  (retire_idx),
      .aw_valid_o    (axi_req_o.aw_valid),
      .aw_o          (axi_req_o.aw),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .w_valid_o     (axi_req_o.w_valid),
      .w_o           (axi_req_o.w),
      .w_ready_i     (axi_rsp_i.w_ready),
      .b_valid_i     (axi_rsp_i.b_valid),
      .b_i           (axi_rsp_i.b),
      .b_ready_o     (axi_req_o.b_ready),
      .err_valid_o   (wr_err_valid),
      .err_o         (wr_err),
      .err_ready_i   (wr_err_ready)
  );

  // ===========================================================================
  // Error event merge
  // ===========================================================================

  logic prefer_wr_q;
  logic take_wr;

  // Priority alternates while both engines have an event
  assign take_wr      = wr_err_valid && (!rd_err_valid || prefer_wr_q);
  assign rd_err_ready = rd_err_valid && !take_wr;
  assign wr_err_ready = take_wr;
  assign err_valid_o  = rd_err_valid || wr_err_valid;
  assign err_o        = take_wr ? wr_err : rd_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_wr_q <= 1'b0;
    end else if (rd_err_valid && wr_err_valid) begin
      prefer_wr_q <= !take_wr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // An event that loses the merge is taken in the next cycle
  a_rd_err_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_err_valid && !rd_err_ready |=> rd_err_ready);
  a_wr_err_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_err_valid && !wr_err_ready |=> wr_err_ready);

endmodule
