// =============================================================================
// crw_io.sv : AXI4 I/O bridge to the coherent protocol
// =============================================================================

module crw_io
  import crw_pkg::*;
  import crw_io_pkg::*;
#(
    parameter cfg_t        Cfg        = CrwCfgFull,
    parameter int unsigned IoIndex    = 0,
    parameter type         axi_req_t  = crw_pkg::axi_req_t,
    parameter type         axi_rsp_t  = crw_pkg::axi_rsp_t,
    parameter type         port_in_t  = crw_pkg::port_in_t,
    parameter type         port_out_t = crw_pkg::port_out_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  part_id_t  part_i,
    input  axi_req_t  axi_req_i,
    output axi_rsp_t  axi_rsp_o,
    output port_in_t  port_o,
    input  port_out_t port_i
);

  localparam int unsigned IssueSlots = Cfg.NumSlices * (Cfg.TrkIo / Cfg.NumIo);
  localparam int unsigned IssueWidth = $clog2(IssueSlots);
  localparam int unsigned AxDepth = 8;
  localparam int unsigned BurstWidth = $clog2(AxDepth);

  localparam node_id_t Node = node_id_t'(NodeIoBase + IoIndex);

  typedef logic [IssueWidth-1:0] entry_t;
  typedef logic [BurstWidth-1:0] burst_idx_t;

  // ===========================================================================
  // Read and write halves
  // ===========================================================================

  logic                        rd_push;
  entry_t                      rd_push_entry;
  line_addr_t                  rd_push_line;
  line_addr_t                  rd_entry_line    [IssueSlots];
  logic                        rd_take;
  entry_t                      rd_entry;
  logic                        fill_valid;
  entry_t                      fill_entry;
  logic                        fail_valid;
  entry_t                      fail_entry;

  logic                        wr_push;
  entry_t                      wr_push_slot;
  line_addr_t                  wr_push_line;
  line_addr_t                  wr_slot_line     [IssueSlots];
  burst_idx_t                  wr_slot_burst    [IssueSlots];
  logic       [IssueSlots-1:0] wr_slot_full;
  logic       [IssueSlots-1:0] wr_slot_hold;
  logic                        wr_take;
  entry_t                      wr_entry;
  logic                        comp_valid;
  burst_idx_t                  comp_burst;
  logic                        comp_err;
  logic                        drop_valid;
  logic                        dbid_valid;
  entry_t                      dbid_slot;
  logic                        dat_credit_avail;
  logic                        dat_take;
  logic                        wdata_valid;
  dat_flit_t                   wdata;

  crw_io_rd #(
      .Cfg     (Cfg),
      .RobLines(IssueSlots),
      .ArDepth (AxDepth)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_valid_i   (axi_req_i.ar_valid),
      .ar_i         (axi_req_i.ar),
      .ar_ready_o   (axi_rsp_o.ar_ready),
      .r_valid_o    (axi_rsp_o.r_valid),
      .r_o          (axi_rsp_o.r),
      .r_ready_i    (axi_req_i.r_ready),
      .push_valid_o (rd_push),
      .push_entry_o (rd_push_entry),
      .push_line_o  (rd_push_line),
      .entry_line_o (rd_entry_line),
      .take_valid_i (rd_take),
      .take_entry_i (rd_entry),
      .fill_valid_i (fill_valid),
      .fill_entry_i (fill_entry),
      .fill_beat_i  (port_i.dat.beat),
      .fill_data_i  (port_i.dat.data),
      .fill_poison_i(port_i.dat.poison),
      .fail_valid_i (fail_valid),
      .fail_entry_i (fail_entry)
  );

  crw_io_wr #(
      .Cfg    (Cfg),
      .WrSlots(IssueSlots),
      .AwDepth(AxDepth)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (Node),
      .aw_valid_i  (axi_req_i.aw_valid),
      .aw_i        (axi_req_i.aw),
      .aw_ready_o  (axi_rsp_o.aw_ready),
      .w_valid_i   (axi_req_i.w_valid),
      .w_i         (axi_req_i.w),
      .w_ready_o   (axi_rsp_o.w_ready),
      .b_valid_o   (axi_rsp_o.b_valid),
      .b_o         (axi_rsp_o.b),
      .b_ready_i   (axi_req_i.b_ready),
      .push_valid_o(wr_push),
      .push_slot_o (wr_push_slot),
      .push_line_o (wr_push_line),
      .slot_line_o (wr_slot_line),
      .slot_burst_o(wr_slot_burst),
      .slot_full_o (wr_slot_full),
      .slot_hold_o (wr_slot_hold),
      .take_valid_i(wr_take),
      .take_slot_i (wr_entry),
      .comp_valid_i(comp_valid),
      .comp_burst_i(comp_burst),
      .comp_err_i  (comp_err),
      .drop_valid_i(drop_valid),
      .drop_slot_i (dbid_slot),
      .dbid_valid_i(dbid_valid),
      .dbid_slot_i (dbid_slot),
      .dbid_i      (port_i.rsp.dbid),
      .dbid_src_i  (port_i.rsp.src),
      .dbid_txn_i  (port_i.rsp.txn),
      .dat_credit_i(dat_credit_avail),
      .dat_take_o  (dat_take),
      .dat_valid_o (wdata_valid),
      .dat_o       (wdata)
  );

  // ===========================================================================
  // Issue slots, line queues and REQ
  // ===========================================================================

  crw_io_issue #(
      .Cfg       (Cfg),
      .IoIndex   (IoIndex),
      .AxDepth   (AxDepth),
      .port_in_t (port_in_t),
      .port_out_t(port_out_t)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .part_i            (part_i),
      .rd_push_valid_i   (rd_push),
      .rd_push_entry_i   (rd_push_entry),
      .rd_push_line_i    (rd_push_line),
      .rd_entry_line_i   (rd_entry_line),
      .rd_take_valid_o   (rd_take),
      .rd_take_entry_o   (rd_entry),
      .fill_valid_o      (fill_valid),
      .fill_entry_o      (fill_entry),
      .fail_valid_o      (fail_valid),
      .fail_entry_o      (fail_entry),
      .wr_push_valid_i   (wr_push),
      .wr_push_slot_i    (wr_push_slot),
      .wr_push_line_i    (wr_push_line),
      .wr_slot_line_i    (wr_slot_line),
      .wr_slot_burst_i   (wr_slot_burst),
      .wr_slot_full_i    (wr_slot_full),
      .wr_slot_hold_i    (wr_slot_hold),
      .wr_take_valid_o   (wr_take),
      .wr_take_slot_o    (wr_entry),
      .comp_valid_o      (comp_valid),
      .comp_burst_o      (comp_burst),
      .comp_err_o        (comp_err),
      .drop_valid_o      (drop_valid),
      .dbid_valid_o      (dbid_valid),
      .dbid_slot_o       (dbid_slot),
      .dat_credit_avail_o(dat_credit_avail),
      .dat_take_i        (dat_take),
      .wdata_valid_i     (wdata_valid),
      .wdata_i           (wdata),
      .port_o            (port_o),
      .port_i            (port_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid &&
      $stable(
      axi_req_i.ar
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid &&
      $stable(
      axi_req_i.aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));

endmodule
