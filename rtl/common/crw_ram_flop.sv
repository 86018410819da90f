// =============================================================================
// crw_ram_flop.sv : Flop RAM wrapper, combinational read
// =============================================================================

module crw_ram_flop #(
    parameter  type         data_t    = logic,
    parameter  int unsigned Depth     = 4,
    parameter  int unsigned ReadPorts = 1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                                 clk,
    // reset of the checks only, the entries are never reset
    input  logic                                 rst_n,
    input  logic                                 wr_en_i,
    input  logic  [AddrWidth-1:0]                wr_addr_i,
    input  data_t                                wr_data_i,
    input  logic  [ReadPorts-1:0][AddrWidth-1:0] rd_addr_i,
    output data_t [ReadPorts-1:0]                rd_data_o
);

  // Entries are held in a packed array with one enable per entry. The reader then builds plain
  // flops and a read mux rather than a memory, so an array shallower than the smallest macro
  // passes the flow's memory limit whatever its width.
  data_t [Depth-1:0] entries_q;

  // ===========================================================================
  // Write port
  // ===========================================================================

  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (wr_en_i && (wr_addr_i == AddrWidth'(entry))) begin
        entries_q[entry] <= wr_data_i;
      end
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign rd_data_o[port] = entries_q[rd_addr_i[port]];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_i |-> int'(wr_addr_i) < Depth);

endmodule
