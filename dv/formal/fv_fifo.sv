// =============================================================================
// fv_fifo.sv : Order and occupancy properties of crw_fifo
// =============================================================================

module fv_fifo #(
    parameter  int unsigned Depth       = 4,
    localparam int unsigned DataWidth   = 4,
    localparam int unsigned CountWidth  = $clog2(Depth + 1),
    // Serial numbers wrap far above the depth, so one number names one item
    localparam int unsigned SerialWidth = $clog2(Depth) + 3,
    localparam int unsigned StimWidth   = 128
) (
    input logic                  clk,
    input logic [StimWidth-1:0] stim_i
);

  typedef logic [DataWidth-1:0] data_t;

  // ===========================================================================
  // Reset for the first cycle
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // FIFO under legal pushes and pops
  // ===========================================================================

  logic                   push_req;
  logic                   pop_req;
  data_t                  push_data;
  logic [SerialWidth-1:0] watch;

  assign push_req  = stim_i[0];
  assign pop_req   = stim_i[1];
  assign push_data = stim_i[2+:DataWidth];
  assign watch     = stim_i[8+:SerialWidth];

  logic                  push;
  logic                  pop;
  logic                  full;
  logic                  empty;
  data_t                 pop_data;
  logic [CountWidth-1:0] count;

  assign pop  = pop_req && !empty;
  assign push = push_req && (!full || pop);

  crw_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push),
      .push_data_i(push_data),
      .full_o     (full),
      .pop_i      (pop),
      .pop_data_o (pop_data),
      .empty_o    (empty),
      .count_o    (count)
  );

  // ===========================================================================
  // Watched item
  // ===========================================================================

  // The serial number to watch is free at reset and then held, so a proof
  // covers every item.
  logic [SerialWidth-1:0] push_serial_q;
  logic [SerialWidth-1:0] pop_serial_q;
  logic [SerialWidth-1:0] watch_q;
  logic                   armed_q;
  data_t                  watched_q;
  logic [SerialWidth-1:0] occupancy;
  logic                   watch_pop;

  assign occupancy = push_serial_q - pop_serial_q;
  assign watch_pop = pop && armed_q && (pop_serial_q == watch_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_serial_q <= '0;
      pop_serial_q  <= '0;
      armed_q       <= 1'b0;
      watched_q     <= '0;
    end else begin
      if (push) begin
        push_serial_q <= push_serial_q + 1'b1;
      end
      if (pop) begin
        pop_serial_q <= pop_serial_q + 1'b1;
      end
      if (push && (push_serial_q == watch_q)) begin
        armed_q   <= 1'b1;
        watched_q <= push_data;
      end else if (watch_pop) begin
        armed_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic ok_order;
  logic ok_count;
  logic ok_empty;
  logic ok_full;
  logic ok_armed;

  assign ok_order = !watch_pop || (pop_data == watched_q);
  assign ok_count = (32'(count) == 32'(occupancy));
  assign ok_empty = (empty == (occupancy == '0));
  assign ok_full  = (full == (32'(occupancy) == Depth));
  assign ok_armed = !armed_q || ((watch_q - pop_serial_q) < occupancy);

  fv_check u_order (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_order)
  );
  fv_check u_count (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_count)
  );
  fv_check u_empty (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_empty)
  );
  fv_check u_full (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_full)
  );
  fv_check u_armed (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_armed)
  );

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) watch_pop |-> pop_data == watched_q);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == 32'(occupancy));
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (occupancy == '0));
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(occupancy) == Depth));
  a_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> (watch_q - pop_serial_q) < occupancy);

endmodule
