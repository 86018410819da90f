// =============================================================================
// crw_fifo.sv : FIFO with head output, flop RAM storage
// =============================================================================

module crw_fifo #(
    parameter  type         data_t     = logic,
    parameter  int unsigned Depth      = 2,
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_i,
    input  data_t                  push_data_i,
    output logic                   full_o,
    input  logic                   pop_i,
    output data_t                  pop_data_o,
    output logic                   empty_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  assign full_o  = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  crw_ram_flop #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_data_i),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(pop_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A push into a full FIFO is legal only together with a pop
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_i && full_o |-> pop_i);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> !empty_o);
  a_ptr_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0) || full_o |-> wr_ptr_q == rd_ptr_q);
  if ((2 ** CountWidth) - 1 > Depth) begin : gen_count_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth));
  end

endmodule
