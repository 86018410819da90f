// =============================================================================
// crw_io_issue_layout.sv : I/O bridge issue logic at layout sizes
// =============================================================================

module crw_io_issue_layout
  import crw_pkg::*;
#(
    localparam int unsigned IssueSlotsLayout =
        CrwCfgLayout.NumSlices * (CrwCfgLayout.TrkIo / CrwCfgLayout.NumIo),
    localparam int unsigned AxDepthLayout = 8,
    localparam int unsigned EntryWidthLayout = $clog2(IssueSlotsLayout),
    localparam int unsigned BurstWidthLayout = $clog2(AxDepthLayout)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  part_id_t                          part_i,
    input  logic                              rd_push_valid_i,
    input  logic       [EntryWidthLayout-1:0] rd_push_entry_i,
    input  line_addr_t                        rd_push_line_i,
    input  line_addr_t                        rd_entry_line_i   [IssueSlotsLayout],
    output logic                              rd_take_valid_o,
    output logic       [EntryWidthLayout-1:0] rd_take_entry_o,
    output logic                              fill_valid_o,
    output logic       [EntryWidthLayout-1:0] fill_entry_o,
    output logic                              fail_valid_o,
    output logic       [EntryWidthLayout-1:0] fail_entry_o,
    input  logic                              wr_push_valid_i,
    input  logic       [EntryWidthLayout-1:0] wr_push_slot_i,
    input  line_addr_t                        wr_push_line_i,
    input  line_addr_t                        wr_slot_line_i    [IssueSlotsLayout],
    input  logic       [BurstWidthLayout-1:0] wr_slot_burst_i   [IssueSlotsLayout],
    input  logic       [IssueSlotsLayout-1:0] wr_slot_full_i,
    input  logic       [IssueSlotsLayout-1:0] wr_slot_hold_i,
    output logic                              wr_take_valid_o,
    output logic       [EntryWidthLayout-1:0] wr_take_slot_o,
    output logic                              comp_valid_o,
    output logic       [BurstWidthLayout-1:0] comp_burst_o,
    output logic                              comp_err_o,
    output logic                              drop_valid_o,
    output logic                              dbid_valid_o,
    output logic       [EntryWidthLayout-1:0] dbid_slot_o,
    output logic                              dat_credit_avail_o,
    input  logic                              dat_take_i,
    input  logic                              wdata_valid_i,
    input  dat_flit_t                         wdata_i,
    output port_in_t                          port_o,
    input  port_out_t                         port_i
);

  crw_io_issue #(
      .Cfg       (CrwCfgLayout),
      .IoIndex   (0),
      .AxDepth   (AxDepthLayout),
      .port_in_t (port_in_t),
      .port_out_t(port_out_t)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .part_i            (part_i),
      .rd_push_valid_i   (rd_push_valid_i),
      .rd_push_entry_i   (rd_push_entry_i),
      .rd_push_line_i    (rd_push_line_i),
      .rd_entry_line_i   (rd_entry_line_i),
      .rd_take_valid_o   (rd_take_valid_o),
      .rd_take_entry_o   (rd_take_entry_o),
      .fill_valid_o      (fill_valid_o),
      .fill_entry_o      (fill_entry_o),
      .fail_valid_o      (fail_valid_o),
      .fail_entry_o      (fail_entry_o),
      .wr_push_valid_i   (wr_push_valid_i),
      .wr_push_slot_i    (wr_push_slot_i),
      .wr_push_line_i    (wr_push_line_i),
      .wr_slot_line_i    (wr_slot_line_i),
      .wr_slot_burst_i   (wr_slot_burst_i),
      .wr_slot_full_i    (wr_slot_full_i),
      .wr_slot_hold_i    (wr_slot_hold_i),
      .wr_take_valid_o   (wr_take_valid_o),
      .wr_take_slot_o    (wr_take_slot_o),
      .comp_valid_o      (comp_valid_o),
      .comp_burst_o      (comp_burst_o),
      .comp_err_o        (comp_err_o),
      .drop_valid_o      (drop_valid_o),
      .dbid_valid_o      (dbid_valid_o),
      .dbid_slot_o       (dbid_slot_o),
      .dat_credit_avail_o(dat_credit_avail_o),
      .dat_take_i        (dat_take_i),
      .wdata_valid_i     (wdata_valid_i),
      .wdata_i           (wdata_i),
      .port_o            (port_o),
      .port_i            (port_i)
  );

endmodule
