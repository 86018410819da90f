// =============================================================================
// crw_tag.sv : LLC tag array, lookup, replacement and repair
// =============================================================================

module crw_tag
  import crw_pkg::*;
  import crw_ecc_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic         clk,
    input  logic         rst_n,
    // reset-time walk
    input  logic         init_valid_i,
    input  llc_set_t     init_set_i,
    // P0 lookup
    input  logic         lkp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line offset bits are not part of a lookup
    input  addr_t        lkp_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_id_t     lkp_part_i,
    input  part_cfg_t    part_cfg_i         [NumPartsMax],
    // one forced way (set/way and scrub passes), or the flush walk of a set
    input  logic         lkp_way_valid_i,
    input  llc_way_t     lkp_way_i,
    input  logic         lkp_flush_i,
    // way locks, P3
    input  llc_way_vec_t lk_mask_i,
    // P3 results
    output logic         p3_hit_o,
    output llc_way_t     p3_hit_way_o,
    output logic         p3_hit_dirty_o,
    output logic         p3_hit_locked_o,
    output logic         p3_ue_o,
    output logic         p3_ue_dirty_o,
    // P4 victim
    output logic         p4_vic_valid_o,
    output llc_way_t     p4_vic_way_o,
    output logic         p4_vic_line_valid_o,
    output logic         p4_vic_dirty_o,
    output addr_t        p4_vic_addr_o,
    output logic         p4_more_o,
    // P4 decision
    input  logic         upd_valid_i,
    input  tag_upd_t     upd_i,
    // error events
    output logic         err_valid_o,
    output err_evt_t     err_o,
    output err_lost_t    err_lost_o
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Sets = Cfg.LlcSets;
  localparam int unsigned Ways = Cfg.LlcWays;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned TagWidth = AddrWidth - LineOffWidth - SetWidth;
  localparam int unsigned EccData = TagWidth + 2;
  localparam int unsigned CheckWidth = secded_check_bits(EccData);
  localparam int unsigned CodeWidth = EccData + CheckWidth;
  localparam int unsigned MetaWidth = 6;
  localparam int unsigned EntryWidth = CodeWidth + MetaWidth;
  localparam int unsigned ErrKinds = 3;

  localparam logic [1:0] RrpvHit = 2'd0;
  localparam logic [1:0] RrpvInsert = 2'd2;
  localparam logic [1:0] RrpvMax = 2'd3;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [Ways-1:0] way_vec_t;

  // Fields kept between the read and the write of a row
  typedef struct packed {
    tag_t       tag;
    logic       valid;
    logic       dirty;
    logic [1:0] rrpv;
    logic       hint;
  } entry_t;

  typedef entry_t [Ways-1:0] row_t;

  // Invalid way, farthest re-reference, good codes and parity
  localparam logic [EntryWidth-1:0] InitEntry = {RrpvMax, 1'b0, 1'b0, 1'b0, 1'b0, CodeWidth'(0)};

  // Lookup fields of a pass, held from P1 through P3
  typedef struct packed {
    way_vec_t mask;
    logic     flush;
  } ctx_t;

  // ===========================================================================
  // P0 lookup to P2 check
  // ===========================================================================

  ctx_t                                lkp_ctx;
  logic     [Ways-1:0][EntryWidth-1:0] rd_entry;
  logic     [Ways-1:0][EntryWidth-1:0] wr_row;
  logic                                p2_valid_q;
  logic                                p3_valid_q;
  logic                                p4_valid_q;

  row_t                                rd_row;
  way_vec_t                            rd_ce;
  way_vec_t                            rd_ue;
  way_vec_t                            rd_ue_dirty;
  way_vec_t                            rd_repl_err;
  way_vec_t                            rd_shadow_err;
  logic     [Ways-1:0][  ErrKinds-2:0] rd_meta_err;
  logic     [Ways-1:0][CheckWidth-1:0] rd_syndrome;
  way_vec_t                            rd_hit;

  row_t                                p3_row_q;
  set_t                                p3_set_q;
  ctx_t                                p3_ctx_q;
  way_vec_t                            p3_hit_vec_q;

  row_t                                p4_row_q;
  tag_t                                p4_tag_q;

  always_comb begin
    lkp_ctx.flush = lkp_flush_i;
    if (lkp_way_valid_i) begin
      lkp_ctx.mask = way_vec_t'(1) << lkp_way_i;
    end else if (lkp_flush_i) begin
      lkp_ctx.mask = '1;
    end else begin
      lkp_ctx.mask = way_vec_t'(part_cfg_i[lkp_part_i].way_mask);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the victim address is formed in P3
  crw_set_pipe #(
      .entry_t    (entry_t),
      .ctx_t      (ctx_t),
      .Sets       (Sets),
      .Ways       (Ways),
      .EntryWidth (EntryWidth),
      .CheckWidth (CheckWidth),
      .MetaKinds  (ErrKinds - 1),
      .InitEntry  (InitEntry),
      .Source     (ErrSrcTag),
      .ContainedUe(1'b1)
  ) u_set (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_valid_i (init_valid_i),
      .init_set_i   (set_t'(init_set_i)),
      .lkp_valid_i  (lkp_valid_i),
      .lkp_addr_i   (lkp_addr_i),
      .lkp_ctx_i    (lkp_ctx),
      .p2_valid_o   (p2_valid_q),
      .p3_valid_o   (p3_valid_q),
      .p4_valid_o   (p4_valid_q),
      .rd_entry_o   (rd_entry),
      .rd_row_i     (rd_row),
      .rd_ce_i      (rd_ce),
      .rd_ue_i      (rd_ue),
      .rd_unc_i     (rd_ue_dirty),
      .rd_meta_err_i(rd_meta_err),
      .rd_syndrome_i(rd_syndrome),
      .rd_yield_i   ('0),
      .rd_hit_o     (rd_hit),
      .p3_row_o     (p3_row_q),
      .p3_set_o     (p3_set_q),
      .p3_ctx_o     (p3_ctx_q),
      .p3_hit_vec_o (p3_hit_vec_q),
      .p4_row_o     (p4_row_q),
      .p4_tag_o     (p4_tag_q),
      .p4_set_o     (),
      .wr_row_i     (wr_row),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o),
      .err_lost_o   (err_lost_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar w = 0; w < Ways; w++) begin : gen_way_dec
    crw_tag_entry_dec #(
        .TagWidth(TagWidth)
    ) u_entry_dec (
        .entry_i     (rd_entry[w]),
        .tag_o       (rd_row[w].tag),
        .valid_o     (rd_row[w].valid),
        .dirty_o     (rd_row[w].dirty),
        .rrpv_o      (rd_row[w].rrpv),
        .hint_o      (rd_row[w].hint),
        .ce_o        (rd_ce[w]),
        .ue_o        (rd_ue[w]),
        .ue_dirty_o  (rd_ue_dirty[w]),
        .repl_err_o  (rd_repl_err[w]),
        .shadow_err_o(rd_shadow_err[w]),
        .syndrome_o  (rd_syndrome[w])
    );

    assign rd_meta_err[w] = {rd_shadow_err[w], rd_repl_err[w]};
  end

  // ===========================================================================
  // P3 register and victim choice
  // ===========================================================================

  llc_way_t hit_way;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < Ways; w++) begin
      if (rd_hit[w]) hit_way = llc_way_t'(w);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_hit_o       <= 1'b0;
      p3_hit_way_o   <= '0;
      p3_hit_dirty_o <= 1'b0;
      p3_ue_o        <= 1'b0;
      p3_ue_dirty_o  <= 1'b0;
    end else if (p2_valid_q) begin
      p3_hit_o       <= |rd_hit;
      p3_hit_way_o   <= hit_way;
      p3_hit_dirty_o <= |(rd_hit & rd_dirty_vec(rd_row));
      p3_ue_o        <= |rd_ue;
      p3_ue_dirty_o  <= |rd_ue_dirty;
    end
  end

  function automatic way_vec_t rd_dirty_vec(row_t row);
    way_vec_t dirty;
    for (int w = 0; w < Ways; w++) dirty[w] = row[w].dirty;
    return dirty;
  endfunction

  assign p3_hit_locked_o = |(p3_hit_vec_q & way_vec_t'(lk_mask_i));

  way_vec_t                     cand;
  way_vec_t                     p3_valid_vec;
  logic     [    Ways-1:0][1:0] p3_rrpv_vec;
  way_vec_t                     p3_hint_vec;
  logic                         vic_valid;
  logic     [WayWidth-1:0]      vic_way;
  logic                         vic_line_valid;
  logic     [         1:0]      vic_age;

  way_vec_t                     p3_dirty_vec;
  way_vec_t                     flush_clean;
  logic                         flush_more;

  // The flush walk takes one unlocked dirty way per pass and invalidates the
  // unlocked clean ways with it. Locked lines and further dirty ways need
  // another pass of the set.
  assign cand = p3_ctx_q.mask & ~way_vec_t'(lk_mask_i) &
                (p3_ctx_q.flush ? (p3_valid_vec & p3_dirty_vec) : '1);
  assign flush_clean = p3_valid_vec & ~p3_dirty_vec & ~way_vec_t'(lk_mask_i);
  assign flush_more = p3_ctx_q.flush && (((cand & (cand - way_vec_t'(1))) != '0) ||
                                         ((p3_valid_vec & way_vec_t'(lk_mask_i)) != '0));

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      p3_valid_vec[w] = p3_row_q[w].valid;
      p3_dirty_vec[w] = p3_row_q[w].dirty;
      p3_rrpv_vec[w]  = p3_row_q[w].rrpv;
      p3_hint_vec[w]  = p3_row_q[w].hint;
    end
  end

  crw_tag_victim #(
      .Ways(Ways)
  ) u_victim (
      .cand_i          (cand),
      .valid_i         (p3_valid_vec),
      .rrpv_i          (p3_rrpv_vec),
      .hint_i          (p3_hint_vec),
      .vic_valid_o     (vic_valid),
      .vic_way_o       (vic_way),
      .vic_line_valid_o(vic_line_valid),
      .age_o           (vic_age)
  );

  // ===========================================================================
  // P4 register
  // ===========================================================================

  logic           p4_flush_q;
  way_vec_t       p4_clean_q;
  way_vec_t       p4_cand_q;
  logic     [1:0] p4_age_q;

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_flush_q    <= p3_ctx_q.flush;
      p4_clean_q    <= flush_clean;
      p4_cand_q     <= cand;
      p4_age_q      <= vic_age;
      p4_vic_addr_o <= {p3_row_q[vic_way].tag, p3_set_q, LineOffWidth'(0)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_vic_valid_o      <= 1'b0;
      p4_vic_way_o        <= '0;
      p4_vic_line_valid_o <= 1'b0;
      p4_vic_dirty_o      <= 1'b0;
      p4_more_o           <= 1'b0;
    end else if (p3_valid_q) begin
      p4_more_o           <= flush_more;
      p4_vic_valid_o      <= vic_valid;
      p4_vic_way_o        <= llc_way_t'(vic_way);
      p4_vic_line_valid_o <= vic_line_valid;
      p4_vic_dirty_o      <= p3_row_q[vic_way].dirty && vic_line_valid;
    end
  end

  // ===========================================================================
  // P5 update and row write
  // ===========================================================================

  logic     p5_upd_valid_q;
  tag_upd_t p5_upd_q;
  logic     p5_flush_q;
  way_vec_t p5_clean_q;
  row_t     wr_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_upd_valid_q <= 1'b0;
    end else begin
      p5_upd_valid_q <= upd_valid_i && p4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      p5_upd_q   <= upd_i;
      p5_flush_q <= p4_flush_q;
      p5_clean_q <= p4_clean_q;
    end
  end

  // Every pass writes back the repairs made in P2, with the P4 decision
  // applied on top of them.
  always_comb begin
    wr_fields = p4_row_q;
    if (p5_upd_valid_q) begin
      for (int w = 0; w < Ways; w++) begin
        if (llc_way_t'(w) == p5_upd_q.way) begin
          unique case (p5_upd_q.op)
            TagTouch: begin
              wr_fields[w].rrpv = RrpvHit;
              wr_fields[w].hint = p4_row_q[w].hint || p5_upd_q.hint;
            end
            TagInstall: begin
              wr_fields[w].tag   = p4_tag_q;
              wr_fields[w].valid = 1'b1;
              wr_fields[w].dirty = p5_upd_q.dirty;
              wr_fields[w].rrpv  = RrpvInsert;
              wr_fields[w].hint  = p5_upd_q.hint;
            end
            TagSetDirty: wr_fields[w].dirty = 1'b1;
            TagSetDirtyNoHint: begin
              wr_fields[w].dirty = 1'b1;
              wr_fields[w].hint  = 1'b0;
            end
            TagClean: wr_fields[w].dirty = 1'b0;
            TagInvalidate: begin
              wr_fields[w].valid = 1'b0;
              wr_fields[w].dirty = 1'b0;
            end
            TagClearHint: wr_fields[w].hint = 1'b0;
            default: ;
          endcase
        end else if (p5_upd_q.op == TagInstall && p4_cand_q[w]) begin
          wr_fields[w].rrpv = saturate_add(p4_row_q[w].rrpv, p4_age_q);
        end
        if (p5_flush_q && p5_clean_q[w]) begin
          wr_fields[w].valid = 1'b0;
          wr_fields[w].dirty = 1'b0;
        end
      end
    end
  end

  function automatic logic [1:0] saturate_add(logic [1:0] rrpv, logic [1:0] age);
    logic [2:0] sum;
    sum = {1'b0, rrpv} + {1'b0, age};
    return sum[2] ? RrpvMax : sum[1:0];
  endfunction

  for (genvar w = 0; w < Ways; w++) begin : gen_way_enc
    logic [CodeWidth-1:0] code;

    crw_secded_enc #(
        .DataWidth(EccData)
    ) u_enc (
        .data_i({wr_fields[w].tag, wr_fields[w].valid, wr_fields[w].dirty}),
        .code_o(code)
    );

    assign wr_row[w] = {
      wr_fields[w].rrpv,
      wr_fields[w].hint,
      ^{wr_fields[w].rrpv, wr_fields[w].hint},
      wr_fields[w].dirty,
      wr_fields[w].dirty,
      code
    };
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_upd_in_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_i |-> p4_valid_q);
  a_upd_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid_i && upd_i.op != TagNone |-> int'(upd_i.way) < Ways);
  a_install_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid_i && upd_i.op == TagInstall |-> !p3_hit_o);
  a_install_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid_i && upd_i.op == TagInstall |-> p4_cand_q[upd_i.way[WayWidth-1:0]]);
  a_victim_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_valid_q |-> (vic_valid == (|cand)) && (!vic_valid || cand[vic_way]));
  a_victim_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_valid_q && vic_valid && vic_line_valid |-> (cand & ~p3_valid_vec) == '0);
  a_init_set :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid_i |-> int'(init_set_i) < Sets);
  if (Ways < MaxLlcWays) begin : gen_lock_range
    a_lock_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) lk_mask_i[MaxLlcWays-1:Ways] == '0);
  end

endmodule
