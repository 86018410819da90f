// =============================================================================
// crw_io_wr_layout.sv : I/O bridge write half at layout sizes
// =============================================================================

module crw_io_wr_layout
  import crw_pkg::*;
#(
    localparam int unsigned IssueSlotsLayout =
        CrwCfgLayout.NumSlices * (CrwCfgLayout.TrkIo / CrwCfgLayout.NumIo),
    localparam int unsigned AxDepthLayout = 8,
    localparam int unsigned SlotWidthLayout = $clog2(IssueSlotsLayout),
    localparam int unsigned BurstWidthLayout = $clog2(AxDepthLayout)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  node_id_t                          node_i,
    input  logic                              aw_valid_i,
    input  axi_ax_t                           aw_i,
    output logic                              aw_ready_o,
    input  logic                              w_valid_i,
    input  axi_w_t                            w_i,
    output logic                              w_ready_o,
    output logic                              b_valid_o,
    output axi_b_t                            b_o,
    input  logic                              b_ready_i,
    output logic                              push_valid_o,
    output logic       [ SlotWidthLayout-1:0] push_slot_o,
    output line_addr_t                        push_line_o,
    output line_addr_t                        slot_line_o [IssueSlotsLayout],
    output logic       [BurstWidthLayout-1:0] slot_burst_o[IssueSlotsLayout],
    output logic       [IssueSlotsLayout-1:0] slot_full_o,
    output logic       [IssueSlotsLayout-1:0] slot_hold_o,
    input  logic                              take_valid_i,
    input  logic       [ SlotWidthLayout-1:0] take_slot_i,
    input  logic                              comp_valid_i,
    input  logic       [BurstWidthLayout-1:0] comp_burst_i,
    input  logic                              comp_err_i,
    input  logic                              drop_valid_i,
    input  logic       [ SlotWidthLayout-1:0] drop_slot_i,
    input  logic                              dbid_valid_i,
    input  logic       [ SlotWidthLayout-1:0] dbid_slot_i,
    input  dbid_t                             dbid_i,
    input  node_id_t                          dbid_src_i,
    input  txn_id_t                           dbid_txn_i,
    input  logic                              dat_credit_i,
    output logic                              dat_take_o,
    output logic                              dat_valid_o,
    output dat_flit_t                         dat_o
);

  crw_io_wr #(
      .Cfg    (CrwCfgLayout),
      .WrSlots(IssueSlotsLayout),
      .AwDepth(AxDepthLayout)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (node_i),
      .aw_valid_i  (aw_valid_i),
      .aw_i        (aw_i),
      .aw_ready_o  (aw_ready_o),
      .w_valid_i   (w_valid_i),
      .w_i         (w_i),
      .w_ready_o   (w_ready_o),
      .b_valid_o   (b_valid_o),
      .b_o         (b_o),
      .b_ready_i   (b_ready_i),
      .push_valid_o(push_valid_o),
      .push_slot_o (push_slot_o),
      .push_line_o (push_line_o),
      .slot_line_o (slot_line_o),
      .slot_burst_o(slot_burst_o),
      .slot_full_o (slot_full_o),
      .slot_hold_o (slot_hold_o),
      .take_valid_i(take_valid_i),
      .take_slot_i (take_slot_i),
      .comp_valid_i(comp_valid_i),
      .comp_burst_i(comp_burst_i),
      .comp_err_i  (comp_err_i),
      .drop_valid_i(drop_valid_i),
      .drop_slot_i (drop_slot_i),
      .dbid_valid_i(dbid_valid_i),
      .dbid_slot_i (dbid_slot_i),
      .dbid_i      (dbid_i),
      .dbid_src_i  (dbid_src_i),
      .dbid_txn_i  (dbid_txn_i),
      .dat_credit_i(dat_credit_i),
      .dat_take_o  (dat_take_o),
      .dat_valid_o (dat_valid_o),
      .dat_o       (dat_o)
  );

endmodule
