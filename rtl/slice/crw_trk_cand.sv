// =============================================================================
// crw_trk_cand.sv : Round-robin pick held one cycle ahead
// =============================================================================

module crw_trk_cand #(
    parameter  int unsigned N    = 4,
    parameter  bit          Fair = 1'b0,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    // eligible entries, and the subset that goes first
    input  logic [   N-1:0] req_i,
    input  logic [   N-1:0] first_i,
    // entries expected to become eligible in the next cycle
    input  logic [   N-1:0] next_i,
    // entries that wait for a pass, eligible or held back for a cycle
    input  logic [   N-1:0] wait_i,
    // the candidate is taken in this cycle
    input  logic            take_i,
    // candidate picked in an earlier cycle, still eligible
    output logic            cand_valid_o,
    output logic [   N-1:0] cand_o,
    output logic [IdxW-1:0] cand_idx_o
);

  typedef logic [N-1:0] vec_t;

  logic            valid_q;
  vec_t            cand_q;
  logic [IdxW-1:0] cand_idx_q;
  vec_t            starved_q;
  vec_t            pick_in;
  vec_t            pick_vec;
  vec_t            pick_passed;
  logic [IdxW-1:0] pick_idx;
  logic            pick_valid;
  logic            hold;
  logic            cand_first;
  logic            cand_starved;
  logic            first_ready;

  // ===========================================================================
  // Next candidate
  // ===========================================================================

  // The registered candidate is left out, because it is either taken now, no
  // longer eligible or held. An entry of next_i is picked only when no entry is
  // eligible now. It is then offered in the first cycle it is eligible, instead
  // of one cycle later, and is dropped if it does not become eligible. Starved
  // entries are picked while they wait, eligible or not.
  always_comb begin
    pick_in = req_i & ~cand_q;
    if (pick_in == '0) begin
      pick_in = next_i & ~cand_q;
    end
    if ((pick_in & first_i) != '0) begin
      pick_in = pick_in & first_i;
    end else if ((starved_q & wait_i & ~cand_q) != '0) begin
      pick_in = starved_q & wait_i & ~cand_q;
    end
  end

  crw_trk_pick #(
      .N(N)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (pick_in),
      .advance_i  (!hold && pick_valid),
      .gnt_o      (pick_vec),
      .gnt_idx_o  (pick_idx),
      .gnt_valid_o(pick_valid),
      .passed_o   (pick_passed)
  );

  // ===========================================================================
  // Starved entries
  // ===========================================================================

  // A waiting entry that the round robin passes, or a candidate dropped
  // before it was taken, is marked. Marked entries go ahead of the others in
  // round-robin order, and a marked candidate is kept until it is taken, so an
  // entry that the set interlock holds back in the cycles of its turn still
  // issues.
  if (Fair) begin : g_fair
    vec_t passed;
    vec_t dropped;

    assign passed  = (!hold && pick_valid) ? (pick_passed & wait_i) : '0;
    assign dropped = (!hold && valid_q && !take_i) ? cand_q : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        starved_q <= '0;
      end else begin
        starved_q <= (starved_q | passed | dropped) & wait_i & ~(take_i ? cand_q : '0);
      end
    end
  end else begin : g_plain
    assign starved_q = '0;

    logic unused_wait;
    assign unused_wait = ^{wait_i, pick_passed};
  end

  // ===========================================================================
  // Candidate register
  // ===========================================================================

  // A candidate that is not taken stays, unless an entry of the first group
  // waits behind one that is not. A starved candidate stays while it waits.
  assign cand_valid_o = valid_q && ((cand_q & req_i) != '0);
  assign cand_first = (cand_q & first_i) != '0;
  assign cand_starved = valid_q && ((cand_q & starved_q & wait_i) != '0);
  assign first_ready = (req_i & first_i) != '0;
  assign hold = !take_i && ((cand_valid_o && (cand_first || !first_ready)) ||
                            (cand_starved && !first_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      cand_q     <= '0;
      cand_idx_q <= '0;
    end else if (!hold) begin
      valid_q    <= pick_valid;
      cand_q     <= pick_valid ? pick_vec : '0;
      cand_idx_q <= pick_idx;
    end
  end

  assign cand_o     = cand_valid_o ? cand_q : '0;
  assign cand_idx_o = cand_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_cand_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cand_q));
  a_cand_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == (cand_q != '0));
  a_cand_idx :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> cand_q[cand_idx_q]);
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> cand_valid_o);
  a_wait_covers_req :
  assert property (@(posedge clk) disable iff (!rst_n) !Fair || ((req_i & ~wait_i) == '0));
  a_hold_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> cand_valid_o || cand_starved);
  /* verilator lint_on SYNCASYNCNET */

endmodule
