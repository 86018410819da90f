// =============================================================================
// fv_rr_arb.sv : Grant and fairness properties of crw_rr_arb
// =============================================================================

module fv_rr_arb #(
    parameter  int unsigned N         = 4,
    localparam int unsigned IdxWidth  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned StimWidth = 128
) (
    input logic                 clk,
    input logic [StimWidth-1:0] stim_i
);

  typedef logic [N-1:0] vec_t;

  // ===========================================================================
  // Reset for the first cycle
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Arbiter with requests held until granted
  // ===========================================================================

  vec_t                req_new;
  logic                advance_req;
  logic [IdxWidth-1:0] watch;

  assign req_new     = stim_i[0+:N];
  assign advance_req = stim_i[N];
  assign watch       = stim_i[N+1+:IdxWidth];

  vec_t                pending_q;
  vec_t                req;
  logic                advance;
  vec_t                gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                gnt_valid;

  assign req     = req_new | pending_q;
  assign advance = advance_req && gnt_valid;

  crw_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= req & ~(advance ? gnt : '0);
    end
  end

  // ===========================================================================
  // Grants to others while the watched request waits
  // ===========================================================================

  logic [IdxWidth-1:0] watch_q;
  logic [IdxWidth:0]   passed_q;
  logic                watch_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= (32'(watch) < N) ? watch : '0;
    end
  end

  assign watch_wait = req[watch_q] && advance && !gnt[watch_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (advance && gnt[watch_q]) begin
      passed_q <= '0;
    end else if (watch_wait) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic ok_onehot;
  logic ok_is_req;
  logic ok_index;
  logic ok_valid;
  logic ok_fair;

  assign ok_onehot = !gnt_valid || ((gnt != '0) && ((gnt & (gnt - 1'b1)) == '0));
  assign ok_is_req = ((gnt & ~req) == '0);
  assign ok_index  = !gnt_valid || gnt[gnt_idx];
  assign ok_valid  = (gnt_valid == (req != '0));
  // A held request is granted before N-1 others have been served
  assign ok_fair   = (32'(passed_q) < N);

  fv_check u_onehot (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_onehot)
  );
  fv_check u_is_req (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_is_req)
  );
  fv_check u_index (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_index)
  );
  fv_check u_valid (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_valid)
  );
  fv_check u_fair (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_fair)
  );

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> $onehot(gnt));
  a_is_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);
  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt[gnt_idx]);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (req != '0));
  a_fair :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_q) < N);

endmodule
