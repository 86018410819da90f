// =============================================================================
// crw_io_queue_layout.sv : I/O bridge read and write line queues
// =============================================================================

module crw_io_queue_layout
  import crw_pkg::*;
#(
    localparam int unsigned IssueSlotsLayout =
        CrwCfgLayout.NumSlices * (CrwCfgLayout.TrkIo / CrwCfgLayout.NumIo),
    localparam int unsigned EntryWidthLayout = $clog2(IssueSlotsLayout),
    localparam int unsigned NumSlicesLayout = CrwCfgLayout.NumSlices,
    localparam int unsigned SliceWidthLayout = $clog2(NumSlicesLayout)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              rd_push_valid_i,
    input  logic       [SliceWidthLayout-1:0] rd_push_queue_i,
    input  logic       [EntryWidthLayout-1:0] rd_push_entry_i,
    input  line_addr_t                        rd_push_line_i,
    input  logic                              rd_push_wait_i,
    input  logic       [EntryWidthLayout-1:0] rd_push_wait_slot_i,
    input  line_addr_t                        rd_entry_line_i    [IssueSlotsLayout],
    output logic       [ NumSlicesLayout-1:0] rd_pick_valid_o,
    output logic       [EntryWidthLayout-1:0] rd_pick_entry_o    [ NumSlicesLayout],
    input  logic                              rd_pop_valid_i,
    input  logic       [SliceWidthLayout-1:0] rd_pop_queue_i,
    input  logic                              wr_push_valid_i,
    input  logic       [SliceWidthLayout-1:0] wr_push_queue_i,
    input  logic       [EntryWidthLayout-1:0] wr_push_entry_i,
    input  line_addr_t                        wr_push_line_i,
    input  logic                              wr_push_wait_i,
    input  logic       [EntryWidthLayout-1:0] wr_push_wait_slot_i,
    input  line_addr_t                        wr_entry_line_i    [IssueSlotsLayout],
    input  logic       [IssueSlotsLayout-1:0] wr_hold_i,
    output logic       [ NumSlicesLayout-1:0] wr_pick_valid_o,
    output logic       [EntryWidthLayout-1:0] wr_pick_entry_o    [ NumSlicesLayout],
    input  logic                              wr_pop_valid_i,
    input  logic       [SliceWidthLayout-1:0] wr_pop_queue_i,
    input  logic                              issue_valid_i,
    input  line_addr_t                        issue_line_i,
    input  logic       [EntryWidthLayout-1:0] issue_slot_i,
    input  logic       [IssueSlotsLayout-1:0] free_i
);

  // The read queue's entries are never held back, as in crw_io
  crw_io_queue #(
      .Entries(IssueSlotsLayout),
      .Queues (NumSlicesLayout),
      .Slots  (IssueSlotsLayout)
  ) u_rd_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid_i    (rd_push_valid_i),
      .push_queue_i    (rd_push_queue_i),
      .push_entry_i    (rd_push_entry_i),
      .push_line_i     (rd_push_line_i),
      .push_wait_i     (rd_push_wait_i),
      .push_wait_slot_i(rd_push_wait_slot_i),
      .entry_line_i    (rd_entry_line_i),
      .hold_i          ('0),
      .issue_valid_i   (issue_valid_i),
      .issue_line_i    (issue_line_i),
      .issue_slot_i    (issue_slot_i),
      .free_i          (free_i),
      .pick_valid_o    (rd_pick_valid_o),
      .pick_entry_o    (rd_pick_entry_o),
      .pop_valid_i     (rd_pop_valid_i),
      .pop_queue_i     (rd_pop_queue_i)
  );

  // Write queue
  crw_io_queue #(
      .Entries(IssueSlotsLayout),
      .Queues (NumSlicesLayout),
      .Slots  (IssueSlotsLayout)
  ) u_wr_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid_i    (wr_push_valid_i),
      .push_queue_i    (wr_push_queue_i),
      .push_entry_i    (wr_push_entry_i),
      .push_line_i     (wr_push_line_i),
      .push_wait_i     (wr_push_wait_i),
      .push_wait_slot_i(wr_push_wait_slot_i),
      .entry_line_i    (wr_entry_line_i),
      .hold_i          (wr_hold_i),
      .issue_valid_i   (issue_valid_i),
      .issue_line_i    (issue_line_i),
      .issue_slot_i    (issue_slot_i),
      .free_i          (free_i),
      .pick_valid_o    (wr_pick_valid_o),
      .pick_entry_o    (wr_pick_entry_o),
      .pop_valid_i     (wr_pop_valid_i),
      .pop_queue_i     (wr_pop_queue_i)
  );

endmodule
