// =============================================================================
// crw_xbar_out.sv : Crossbar output arbiter, credit and register
// =============================================================================

module crw_xbar_out #(
    parameter  type         data_t      = logic,
    parameter  int unsigned NumIn       = 8,
    parameter  int unsigned CreditWidth = 5,
    // Inputs below NumSecond may also make secondary offers
    parameter  int unsigned NumSecond   = 0,
    // A cut message is closed with fill_i rather than left after its first beat
    parameter  bit          Fill        = 1'b0,
    localparam int unsigned IdxWidth    = (NumIn > 1) ? $clog2(NumIn) : 1,
    localparam int unsigned NumSrc      = NumIn + NumSecond,
    localparam int unsigned SrcWidth    = (NumSrc > 1) ? $clog2(NumSrc) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // primary offers, one bit per input, already masked by allow_o
    input  logic  [      NumIn-1:0] req_i,
    input  data_t                   data_i        [NumIn],
    input  logic  [      NumIn-1:0] last_i,
    output logic  [      NumIn-1:0] gnt_o,
    // secondary offers, served when no primary asks
    input  logic  [      NumIn-1:0] req2_i,
    input  data_t                   data2_i       [NumIn],
    input  logic  [      NumIn-1:0] last2_i,
    input  logic  [      NumIn-1:0] alt_i,
    output logic  [      NumIn-1:0] gnt2_o,
    // output state for the inputs
    output logic  [      NumIn-1:0] allow_o,
    output logic  [      NumIn-1:0] busy_o,
    // inputs whose started message will get no further beat, and its closing beat
    input  logic  [      NumIn-1:0] cut_i,
    input  data_t                   fill_i,
    // extra hold on the output besides its credit
    input  logic                    enable_i,
    // receiver gone: take every message without a credit and send none
    input  logic                    sink_i,
    // credit returned by the receiver
    input  logic                    credit_i,
    output logic  [CreditWidth-1:0] credit_count_o,
    // output register
    output logic                    valid_o,
    output data_t                   data_o
);

  // ===========================================================================
  // Credit and message lock
  // ===========================================================================

  logic                fire;
  logic                credit_avail;
  logic                valid_q;
  logic                lock_q;
  logic [IdxWidth-1:0] owner_q;
  logic [   NumIn-1:0] owner_vec;
  logic                cut;
  logic                fill_q;
  logic                fill_fire;

  crw_credit #(
      .Width(CreditWidth)
  ) u_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (fire && !sink_i),
      .give_i (credit_i && !sink_i),
      .avail_o(credit_avail),
      .count_o(credit_count_o)
  );

  always_comb begin
    owner_vec          = '0;
    owner_vec[owner_q] = 1'b1;
  end

  // A started two-beat message keeps the output until its last beat. A sinking output drains
  // its inputs at the usual rate, so their buffers free in order and return their own credits.
  assign allow_o = ((credit_avail || sink_i) && enable_i && !fill_q) ?
                   (lock_q ? owner_vec : '1) : '0;

  // Cut message
  // The owner of the lock has stopped and holds no further beat. Without Fill the lock is
  // dropped at once. With Fill the output first sends fill_i against a credit as the last beat.
  assign cut = lock_q && !fill_q && cut_i[owner_q];
  assign fill_fire = Fill && fill_q && (credit_avail || sink_i) && enable_i;

  // Inputs that offered to start a message here, seen by every other input a cycle later.
  // The inputs use busy_o only to order their next offers, and a same-cycle busy_o made the
  // offer choice of every input wait on the offers of every other.
  logic [NumIn-1:0] starting;
  logic [NumIn-1:0] busy_q;

  assign starting = (req_i & ~last_i) | ((NumSecond > 0) ? (req2_i & ~last2_i) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int in = 0; in < NumIn; in++) begin
        busy_q[in] <= (starting & ~(NumIn'(1) << in)) != '0;
      end
    end
  end

  assign busy_o = busy_q;

  // ===========================================================================
  // Arbitration and output register
  // ===========================================================================

  logic  [   NumIn-1:0] prim_gnt;
  logic  [IdxWidth-1:0] prim_idx;
  logic                 prim_any;
  logic  [   NumIn-1:0] sec_gnt;
  logic  [IdxWidth-1:0] sec_idx;
  logic                 sec_any;
  logic                 sec_fire;
  logic                 sec_last;
  logic  [IdxWidth-1:0] gnt_idx;
  logic                 gnt_last;
  logic  [SrcWidth-1:0] src_idx;
  data_t                sources  [NumSrc];

  // A primary offer with no secondary behind it goes first, because its input has no other
  // chance this cycle
  logic  [   NumIn-1:0] solo_req;
  logic  [   NumIn-1:0] prim_req;

  assign solo_req = (NumSecond > 0) ? (req_i & ~alt_i) : req_i;
  assign prim_req = (solo_req != '0) ? solo_req : req_i;

  crw_rr_arb #(
      .N(NumIn)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (prim_req),
      .advance_i  (prim_any),
      .gnt_o      (prim_gnt),
      .gnt_idx_o  (prim_idx),
      .gnt_valid_o(prim_any)
  );

  if (NumSecond > 0) begin : g_second
    localparam int unsigned SecWidth = (NumSecond > 1) ? $clog2(NumSecond) : 1;

    logic [NumSecond-1:0] sec_req;
    logic [NumSecond-1:0] sec_pick;
    logic [ SecWidth-1:0] sec_pick_idx;

    // Secondary offers only fill an output that no primary offer wants. The primary and
    // secondary offers of one input may both win, at two different outputs.
    assign sec_req = prim_any ? '0 : req2_i[NumSecond-1:0];

    crw_rr_arb #(
        .N(NumSecond)
    ) u_arb2 (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (sec_req),
        .advance_i  (sec_any),
        .gnt_o      (sec_pick),
        .gnt_idx_o  (sec_pick_idx),
        .gnt_valid_o(sec_any)
    );

    assign sec_gnt  = NumIn'(sec_pick);
    assign sec_idx  = IdxWidth'(sec_pick_idx);
    assign sec_last = last2_i[sec_idx];

    logic unused_second;
    always_comb begin
      unused_second = ^{req2_i >> NumSecond, last2_i >> NumSecond};
      for (int in = NumSecond; in < NumIn; in++) begin
        unused_second ^= ^data2_i[in];
      end
    end
  end else begin : g_no_second
    assign sec_gnt  = '0;
    assign sec_idx  = '0;
    assign sec_any  = 1'b0;
    assign sec_last = 1'b1;

    logic unused_second;
    always_comb begin
      unused_second = ^{req2_i, last2_i, alt_i};
      for (int in = 0; in < NumIn; in++) begin
        unused_second ^= ^data2_i[in];
      end
    end
  end

  assign sec_fire = sec_any;
  assign fire     = prim_any || sec_fire || fill_fire;
  assign gnt_o    = prim_gnt;
  assign gnt2_o   = sec_gnt;
  assign gnt_idx  = prim_any ? prim_idx : sec_idx;
  assign gnt_last = prim_any ? last_i[prim_idx] : sec_last;

  // One line-wide mux per output, over the primary sources and then the secondary ones
  always_comb begin
    for (int in = 0; in < NumIn; in++) begin
      sources[in] = data_i[in];
    end
    for (int in = NumIn; in < NumSrc; in++) begin
      sources[in] = data2_i[in-NumIn];
    end
  end

  assign src_idx = prim_any ? SrcWidth'(prim_idx) : SrcWidth'(NumIn + int'(sec_idx));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      lock_q  <= 1'b0;
      owner_q <= '0;
      fill_q  <= 1'b0;
    end else begin
      valid_q <= fire;
      if (fill_fire) begin
        lock_q <= 1'b0;
        fill_q <= 1'b0;
      end else if (cut) begin
        lock_q <= Fill;
        fill_q <= Fill;
      end else if (fire) begin
        lock_q  <= !gnt_last;
        owner_q <= gnt_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_fire) begin
      data_o <= fill_i;
    end else if (fire) begin
      data_o <= sources[src_idx];
    end
  end

  assign valid_o = valid_q && !sink_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_req_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) ((req_i | req2_i) & ~allow_o) == '0);
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> (credit_avail || sink_i) && enable_i);
  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prim_any || sec_fire) && lock_q |-> gnt_idx == owner_q);
  // Only the input that holds the lock can be cut, and never while it sends
  a_cut_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (cut_i & ~(lock_q ? owner_vec : '0)) == '0);
  a_cut_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !(prim_any || sec_fire));
  a_fill_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q |-> Fill && lock_q);
  a_second_from_low_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) (req2_i >> NumSecond) == '0);
  a_one_offer_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) (req_i & req2_i) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
