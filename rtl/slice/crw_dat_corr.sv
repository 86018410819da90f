// =============================================================================
// crw_dat_corr.sv : Correction write-back queue with prefetched head
// =============================================================================

module crw_dat_corr
  import crw_pkg::*;
#(
    parameter  type         loc_t      = logic,
    parameter  int unsigned RowWidth   = 579,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_i,
    input  loc_t                  push_loc_i,
    input  logic [  RowWidth-1:0] push_row_i,
    output logic                  full_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o,
    // head, taken by a grant no sooner than two cycles after the last one
    input  logic                  pop_i,
    output loc_t                  head_loc_o,
    output logic [  RowWidth-1:0] head_row_o
);

  // Rows wait encoded, so a bit flipped here is caught by the next read of
  // the array row. The ring never holds more than Depth minus the head.
  localparam int unsigned RamRows = 2 ** $clog2(Depth - 1);
  localparam int unsigned RowPtrWidth = $clog2(RamRows);

  typedef logic [RowPtrWidth-1:0] row_ptr_t;

  // ===========================================================================
  // Locations, one per queued row
  // ===========================================================================

  crw_fifo #(
      .data_t(loc_t),
      .Depth (Depth)
  ) u_locs (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_i),
      .push_data_i(push_loc_i),
      .full_o     (full_o),
      .pop_i      (pop_i),
      .pop_data_o (head_loc_o),
      .empty_o    (empty_o),
      .count_o    (count_o)
  );

  // ===========================================================================
  // Row array
  // ===========================================================================

  logic                      ram_write;
  logic                      ram_read;
  row_ptr_t                  wr_ptr_q;
  row_ptr_t                  rd_ptr_q;
  logic     [CountWidth-1:0] stored_q;
  logic     [  RowWidth-1:0] ram_row;

  crw_ram_1r1w #(
      .Depth      (RamRows),
      .Width      (RowWidth),
      .ForceMacros(1'b1)
  ) u_ram (
      .clk      (clk),
      .rd_req_i (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_row),
      .wr_req_i (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_row_i),
      .wr_mask_i('1)
  );

  // ===========================================================================
  // Head
  // ===========================================================================

  logic                head_valid_q;
  logic [RowWidth-1:0] head_row_q;
  logic [         1:0] rd_valid_q;
  logic                head_ready;
  logic                head_busy;
  logic                head_free;
  logic                direct;

  // The head is the register or the array row arriving in this cycle
  assign head_ready = head_valid_q || rd_valid_q[1];
  assign head_busy  = head_valid_q || (rd_valid_q != '0);
  assign head_free  = !head_busy || pop_i;
  assign head_row_o = head_valid_q ? head_row_q : ram_row;

  // A row goes straight to the head while nothing older waits in the array
  assign direct     = push_i && (stored_q == '0) && head_free;
  assign ram_write  = push_i && !direct;
  assign ram_read   = (stored_q != '0) && head_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      head_valid_q <= 1'b0;
      rd_valid_q   <= '0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q   <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      rd_valid_q <= {rd_valid_q[0], ram_read};
      if (direct) begin
        head_valid_q <= 1'b1;
      end else if (rd_valid_q[1] && !pop_i) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (direct) begin
      head_row_q <= push_row_i;
    end else if (rd_valid_q[1] && !pop_i) begin
      head_row_q <= ram_row;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_ready);
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |=> !pop_i);
  a_rows_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q + CountWidth'(head_busy) == count_o);
  a_head_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !empty_o |-> head_busy);

endmodule
