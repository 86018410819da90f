// =============================================================================
// crw_io_rd_layout.sv : I/O bridge read half at layout sizes
// =============================================================================

module crw_io_rd_layout
  import crw_pkg::*;
#(
    localparam int unsigned IssueSlotsLayout =
        CrwCfgLayout.NumSlices * (CrwCfgLayout.TrkIo / CrwCfgLayout.NumIo),
    localparam int unsigned AxDepthLayout = 8,
    localparam int unsigned EntryWidthLayout = $clog2(IssueSlotsLayout)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ar_valid_i,
    input  axi_ax_t                           ar_i,
    output logic                              ar_ready_o,
    output logic                              r_valid_o,
    output axi_r_t                            r_o,
    input  logic                              r_ready_i,
    output logic                              push_valid_o,
    output logic       [EntryWidthLayout-1:0] push_entry_o,
    output line_addr_t                        push_line_o,
    output line_addr_t                        entry_line_o [IssueSlotsLayout],
    input  logic                              take_valid_i,
    input  logic       [EntryWidthLayout-1:0] take_entry_i,
    input  logic                              fill_valid_i,
    input  logic       [EntryWidthLayout-1:0] fill_entry_i,
    input  logic                              fill_beat_i,
    input  beat_t                             fill_data_i,
    input  logic                              fill_poison_i,
    input  logic                              fail_valid_i,
    input  logic       [EntryWidthLayout-1:0] fail_entry_i
);

  crw_io_rd #(
      .Cfg     (CrwCfgLayout),
      .RobLines(IssueSlotsLayout),
      .ArDepth (AxDepthLayout)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_valid_i   (ar_valid_i),
      .ar_i         (ar_i),
      .ar_ready_o   (ar_ready_o),
      .r_valid_o    (r_valid_o),
      .r_o          (r_o),
      .r_ready_i    (r_ready_i),
      .push_valid_o (push_valid_o),
      .push_entry_o (push_entry_o),
      .push_line_o  (push_line_o),
      .entry_line_o (entry_line_o),
      .take_valid_i (take_valid_i),
      .take_entry_i (take_entry_i),
      .fill_valid_i (fill_valid_i),
      .fill_entry_i (fill_entry_i),
      .fill_beat_i  (fill_beat_i),
      .fill_data_i  (fill_data_i),
      .fill_poison_i(fill_poison_i),
      .fail_valid_i (fail_valid_i),
      .fail_entry_i (fail_entry_i)
  );

endmodule
