// =============================================================================
// crw_sf.sv : Snoop filter array, lookup, victim choice and repair
// =============================================================================

module crw_sf
  import crw_pkg::*;
  import crw_ecc_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    // reset-time walk
    input  logic                         init_valid_i,
    input  sf_set_t                      init_set_i,
    // P0 lookup
    input  logic                         lkp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line offset bits are not part of a lookup
    input  addr_t                        lkp_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // flush walk of the set: the lowest entry is handed over instead
    input  logic                         lkp_walk_i,
    // P3 results
    output logic                         p3_hit_o,
    output sf_state_t                    p3_state_o,
    output logic                         p3_unknown_o,
    output logic                         p3_ue_o,
    output logic                         p3_full_o,
    // P4: a safe-form entry of another line or of the pass's own line, and its hand-off
    // to a victim tracker
    output logic                         p4_par_other_o,
    output logic                         p4_par_own_o,
    output logic                         p4_more_o,
    input  logic                         handoff_i,
    input  logic                         handoff_own_i,
    // P4 decision
    input  logic                         upd_valid_i,
    input  sf_upd_t                      upd_i,
    // P5 evicted entry
    output logic                         p5_vic_valid_o,
    output addr_t                        p5_vic_addr_o,
    output core_vec_t                    p5_vic_targets_o,
    output sf_own_e                      p5_vic_own_o,
    output core_idx_t                    p5_vic_owner_o,
    // error events
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    output err_lost_t                    err_lost_o
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Sets = Cfg.SfSets;
  localparam int unsigned Ways = Cfg.SfWays;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned TagWidth = AddrWidth - LineOffWidth - SetWidth;
  localparam int unsigned CheckWidth = secded_check_bits(TagWidth);
  localparam int unsigned CodeWidth = TagWidth + CheckWidth;
  localparam int unsigned StateWidth = $bits(sf_state_t);
  localparam int unsigned EntryWidth = CodeWidth + StateWidth + 1;
  localparam int unsigned CountWidth = $clog2(MaxCores + 1);
  localparam int unsigned ErrKinds = 2;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [Ways-1:0] way_vec_t;

  typedef struct packed {
    tag_t      tag;
    logic      valid;
    sf_state_t state;
  } entry_t;

  typedef entry_t [Ways-1:0] row_t;

  // Empty presence, owner none, good codes and parity
  localparam logic [EntryWidth-1:0] InitEntry = '0;

  // ===========================================================================
  // P0 lookup to P2 check
  // ===========================================================================

  logic     [Ways-1:0][EntryWidth-1:0] rd_entry;
  logic     [Ways-1:0][EntryWidth-1:0] wr_row;
  logic                                p2_valid_q;
  logic                                p3_valid_q;
  logic                                p4_valid_q;

  row_t                                rd_row;
  way_vec_t                            rd_ce;
  way_vec_t                            rd_ue;
  way_vec_t                            rd_par;
  logic     [Ways-1:0][CheckWidth-1:0] rd_syndrome;
  way_vec_t                            rd_hit;
  way_vec_t                            rd_valid;
  way_vec_t                            rd_unknown;

  row_t                                p3_row_q;
  set_t                                p3_set_q;
  logic                                p3_walk_q;
  way_vec_t                            p3_hit_vec_q;

  row_t                                p4_row_q;
  tag_t                                p4_tag_q;
  set_t                                p4_set_q;

  // Every uncorrectable filter way is uncontained, and a presence or owner
  // error is logged with its address.
  crw_set_pipe #(
      .entry_t     (entry_t),
      .ctx_t       (logic),
      .Sets        (Sets),
      .Ways        (Ways),
      .EntryWidth  (EntryWidth),
      .CheckWidth  (CheckWidth),
      .MetaKinds   (ErrKinds - 1),
      .InitEntry   (InitEntry),
      .Source      (ErrSrcSf),
      .AddrAllKinds(1'b1)
  ) u_set (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_valid_i (init_valid_i),
      .init_set_i   (set_t'(init_set_i)),
      .lkp_valid_i  (lkp_valid_i),
      .lkp_addr_i   (lkp_addr_i),
      .lkp_ctx_i    (lkp_walk_i),
      .p2_valid_o   (p2_valid_q),
      .p3_valid_o   (p3_valid_q),
      .p4_valid_o   (p4_valid_q),
      .rd_entry_o   (rd_entry),
      .rd_row_i     (rd_row),
      .rd_ce_i      (rd_ce),
      .rd_ue_i      (rd_ue),
      .rd_unc_i     (rd_ue),
      .rd_meta_err_i(rd_par),
      .rd_syndrome_i(rd_syndrome),
      .rd_yield_i   (rd_unknown),
      .rd_hit_o     (rd_hit),
      .p3_row_o     (p3_row_q),
      .p3_set_o     (p3_set_q),
      .p3_ctx_o     (p3_walk_q),
      .p3_hit_vec_o (p3_hit_vec_q),
      .p4_row_o     (p4_row_q),
      .p4_tag_o     (p4_tag_q),
      .p4_set_o     (p4_set_q),
      .wr_row_i     (wr_row),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o),
      .err_lost_o   (err_lost_o)
  );

  for (genvar w = 0; w < Ways; w++) begin : gen_way_dec
    crw_sf_entry_dec #(
        .TagWidth(TagWidth)
    ) u_entry_dec (
        .entry_i   (rd_entry[w]),
        .tag_o     (rd_row[w].tag),
        .valid_o   (rd_row[w].valid),
        .state_o   (rd_row[w].state),
        .ce_o      (rd_ce[w]),
        .ue_o      (rd_ue[w]),
        .par_err_o (rd_par[w]),
        .syndrome_o(rd_syndrome[w])
    );

    assign rd_valid[w]   = rd_row[w].valid;
    assign rd_unknown[w] = rd_row[w].valid && (rd_row[w].state.own == SfOwnUnknown);
  end

  // ===========================================================================
  // P3 register, sharer counts and free way
  // ===========================================================================

  way_vec_t  p3_valid_vec_q;
  way_vec_t  p3_unknown_q;
  way_t      p3_hit_way_q;
  way_t      hit_way;
  sf_state_t hit_state;
  logic      hit_par;

  // One-hot AND-OR select of the hit entry
  always_comb begin
    hit_way   = '0;
    hit_state = '0;
    hit_par   = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      hit_way   = hit_way | (rd_hit[w] ? way_t'(w) : '0);
      hit_state = hit_state | (rd_hit[w] ? rd_row[w].state : '0);
      hit_par   = hit_par | (rd_hit[w] && rd_par[w]);
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_hit_way_q <= hit_way;
    end
  end

  // Valid and safe-form bits of the P3 row register, which no longer holds a
  // safe-form entry that yielded to its line's own entry
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      p3_valid_vec_q[w] = p3_row_q[w].valid;
      p3_unknown_q[w]   = p3_row_q[w].valid && (p3_row_q[w].state.own == SfOwnUnknown);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_hit_o     <= 1'b0;
      p3_state_o   <= '0;
      p3_unknown_o <= 1'b0;
      p3_ue_o      <= 1'b0;
      p3_full_o    <= 1'b0;
    end else if (p2_valid_q) begin
      p3_hit_o     <= |rd_hit;
      p3_state_o   <= hit_state;
      p3_unknown_o <= hit_par || ((|rd_hit) && (hit_state.own == SfOwnUnknown));
      p3_ue_o      <= |rd_ue;
      p3_full_o    <= &rd_valid;
    end
  end

  logic [Ways-1:0][CountWidth-1:0] count;
  way_t free_way;
  way_vec_t par_other;
  way_t par_way;

  // Safe-form entries of other lines, or in the flush walk every entry. An
  // entry whose line does not hash to this slice was empty before the error,
  // so it is never handed over for a snoop. A safe-form entry written back
  // by an earlier pass is handed over too, because a pass of its own line
  // (a placement, a WriteBack) leaves it in safe form without a broadcast.
  way_vec_t home;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      home[w] = slice_hash(addr_t'({p3_row_q[w].tag, p3_set_q, LineOffWidth'(0)})) == slice_id_i;
    end
  end

  assign par_other = p3_walk_q ? (p3_valid_vec_q & home) : (p3_unknown_q & ~p3_hit_vec_q & home);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      count[w] = CountWidth'($countones(p3_row_q[w].state.presence));
    end
    free_way = '0;
    par_way  = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!p3_valid_vec_q[w]) free_way = way_t'(w);
      if (par_other[w]) par_way = way_t'(w);
    end
  end

  // ===========================================================================
  // P4 register and victim choice
  // ===========================================================================

  way_t                            p4_hit_way_q;
  way_t                            p4_free_way_q;
  logic                            p4_full_q;
  way_t                            p4_par_way_q;
  logic [Ways-1:0][CountWidth-1:0] p4_count_q;
  way_t                            vic_way;

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_hit_way_q  <= p3_hit_way_q;
      p4_free_way_q <= free_way;
      p4_full_q     <= &p3_valid_vec_q;
      p4_count_q    <= count;
      p4_par_way_q  <= par_way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_par_other_o <= 1'b0;
      p4_par_own_o   <= 1'b0;
      p4_more_o      <= 1'b0;
    end else if (p3_valid_q) begin
      p4_par_other_o <= |par_other;
      p4_par_own_o   <= !p3_walk_q && |(p3_unknown_q & p3_hit_vec_q);
      p4_more_o      <= p3_walk_q && ((par_other & (par_other - way_vec_t'(1))) != '0);
    end
  end

  crw_sf_victim #(
      .Ways      (Ways),
      .CountWidth(CountWidth)
  ) u_victim (
      .count_i  (p4_count_q),
      .vic_way_o(vic_way)
  );

  // ===========================================================================
  // P5 update and row write
  // ===========================================================================

  logic p5_upd_valid_q;
  logic p5_handoff_q;
  logic p5_handoff_own_q;
  way_t p5_handoff_way;
  sf_upd_t p5_upd_q;
  way_t    p5_new_way_q;
  logic    p5_evict_q;
  way_t    p5_way;
  row_t    wr_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_upd_valid_q   <= 1'b0;
      p5_handoff_q     <= 1'b0;
      p5_handoff_own_q <= 1'b0;
    end else begin
      p5_upd_valid_q   <= upd_valid_i && p4_valid_q && (upd_i.op != SfNone);
      p5_handoff_q     <= (handoff_i || handoff_own_i) && p4_valid_q;
      p5_handoff_own_q <= handoff_own_i && p4_valid_q;
    end
  end

  assign p5_handoff_way = p5_handoff_own_q ? p4_hit_way_q : p4_par_way_q;

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      p5_upd_q     <= upd_i;
      p5_new_way_q <= p4_full_q ? vic_way : p4_free_way_q;
      p5_evict_q   <= p4_full_q;
    end
  end

  assign p5_way = (p5_upd_q.sel == SfSelHit) ? p4_hit_way_q : p5_new_way_q;

  // Every pass writes back the repairs made in P2, with the decision on top. A
  // safe-form entry handed to a victim tracker then leaves the row, even where the
  // pass of its own line wrote it.
  always_comb begin
    wr_fields = p4_row_q;
    if (p5_upd_valid_q) begin
      for (int w = 0; w < Ways; w++) begin
        if (way_t'(w) == p5_way) begin
          if (p5_upd_q.op == SfWrite) begin
            wr_fields[w].tag   = p4_tag_q;
            wr_fields[w].valid = 1'b1;
            wr_fields[w].state = p5_upd_q.state;
          end else begin
            wr_fields[w].valid = 1'b0;
            wr_fields[w].state = '{presence: '0, own: SfOwnNone, owner: '0};
          end
        end
      end
    end
    if (p5_handoff_q) begin
      wr_fields[p5_handoff_way].valid = 1'b0;
      wr_fields[p5_handoff_way].state = '{presence: '0, own: SfOwnNone, owner: '0};
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_way_enc
    logic      [CodeWidth-1:0] code;
    sf_state_t                 state;

    // An invalid way is stored empty, so that its presence is never trusted
    assign state = wr_fields[w].valid ? wr_fields[w].state : '0;

    crw_secded_enc #(
        .DataWidth(TagWidth)
    ) u_enc (
        .data_i(wr_fields[w].tag),
        .code_o(code)
    );

    assign wr_row[w] = {state, ^state, code};
  end

  // Entry evicted by a new entry in a full set, or a safe-form entry handed over
  way_t p5_vic_way;
  logic p5_evicts;

  assign p5_evicts        = p5_upd_valid_q && (p5_upd_q.op == SfWrite) &&
                            (p5_upd_q.sel == SfSelNew) && p5_evict_q;
  assign p5_vic_way = p5_evicts ? p5_new_way_q : p5_handoff_way;
  assign p5_vic_valid_o = p5_evicts || p5_handoff_q;
  assign p5_vic_addr_o = addr_t'({p4_row_q[p5_vic_way].tag, p4_set_q, LineOffWidth'(0)});
  assign p5_vic_targets_o = p4_row_q[p5_vic_way].state.presence;
  assign p5_vic_own_o = p4_row_q[p5_vic_way].state.own;
  assign p5_vic_owner_o = p4_row_q[p5_vic_way].state.owner;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_upd_in_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_i |-> p4_valid_q);
  a_init_set :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid_i |-> int'(init_set_i) < Sets);
  a_handoff_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(p5_evicts && p5_handoff_q));
  a_handoff_other :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_i |-> p4_par_other_o);
  a_handoff_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff_own_i |-> p4_par_own_o && !handoff_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
