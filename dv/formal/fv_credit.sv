// =============================================================================
// fv_credit.sv : Credit loop of crw_credit and crw_credit_init
// =============================================================================

module fv_credit #(
    parameter  int unsigned Depth       = 4,
    localparam int unsigned CountWidth  = $clog2(Depth + 1),
    // Cycles for every owed credit to reach the sender on an idle link
    localparam int unsigned ReturnBound = Depth + 2,
    localparam int unsigned IdleWidth   = $clog2(ReturnBound + 1),
    localparam int unsigned StimWidth   = 128
) (
    input logic                 clk,
    input logic [StimWidth-1:0] stim_i
);

  // ===========================================================================
  // Reset for the first cycle
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Sender, one-cycle link each way, receiver buffer
  // ===========================================================================

  logic send_req;
  logic consume_req;
  logic enable_req;

  assign send_req    = stim_i[0];
  assign consume_req = stim_i[1];
  assign enable_req  = stim_i[2];

  logic                  enable_q;
  logic                  send;
  logic                  credit_avail;
  logic [CountWidth-1:0] credits;
  logic                  flit_q;
  logic                  credit;
  logic                  credit_q;
  logic [CountWidth-1:0] stored_q;
  logic                  consume;

  assign send    = send_req && credit_avail;
  assign consume = consume_req && enable_q && (stored_q != '0);

  crw_credit #(
      .Width(CountWidth)
  ) u_sender (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (send),
      .give_i (credit_q),
      .avail_o(credit_avail),
      .count_o(credits)
  );

  crw_credit_init #(
      .Depth(Depth)
  ) u_receiver (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (enable_q),
      .consumed_i(consume),
      .credit_o  (credit)
  );

  // The receiver is enabled once, some time after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      flit_q   <= 1'b0;
      credit_q <= 1'b0;
      stored_q <= '0;
    end else begin
      enable_q <= enable_q || enable_req;
      flit_q   <= send;
      credit_q <= credit;
      stored_q <= stored_q + CountWidth'(flit_q) - CountWidth'(consume);
    end
  end

  // ===========================================================================
  // Idle time after enable
  // ===========================================================================

  logic [IdleWidth-1:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (!enable_q || send || flit_q || consume || (stored_q != '0)) begin
      idle_q <= '0;
    end else if (32'(idle_q) < ReturnBound) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [CountWidth+1:0] held;
  logic                  ok_no_overrun;
  logic                  ok_no_excess;
  logic                  ok_returned;

  assign held          = (CountWidth + 2)'(credits) + (CountWidth + 2)'(credit_q)
                       + (CountWidth + 2)'(flit_q) + (CountWidth + 2)'(stored_q);
  assign ok_no_overrun = (32'(stored_q) <= Depth);
  assign ok_no_excess  = (32'(held) <= Depth);
  // Every credit is back at an idle sender within the bound
  assign ok_returned   = (32'(idle_q) < ReturnBound) || (32'(credits) == Depth);

  fv_check u_no_overrun (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_no_overrun)
  );
  fv_check u_no_excess (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_no_excess)
  );
  fv_check u_returned (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_returned)
  );

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_q) <= Depth);
  a_no_excess :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= Depth);
  a_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(idle_q) >= ReturnBound |-> 32'(credits) == Depth);

endmodule
