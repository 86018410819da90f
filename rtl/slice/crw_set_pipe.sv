// =============================================================================
// crw_set_pipe.sv : Tag and filter row read, check and write-back
// =============================================================================

module crw_set_pipe
  import crw_pkg::*;
#(
    parameter  type                          entry_t      = logic,
    parameter  type                          ctx_t        = logic,
    parameter  int unsigned                  Sets         = 2048,
    parameter  int unsigned                  Ways         = 16,
    parameter  int unsigned                  EntryWidth   = 40,
    parameter  int unsigned                  CheckWidth   = 7,
    parameter  int unsigned                  MetaKinds    = 1,
    parameter  logic        [EntryWidth-1:0] InitEntry    = '0,
    parameter  err_src_e                     Source       = ErrSrcTag,
    parameter  bit                           ContainedUe  = 1'b0,
    parameter  bit                           AddrAllKinds = 1'b0,
    localparam int unsigned                  SetWidth     = $clog2(Sets),
    localparam int unsigned                  TagWidth     = AddrWidth - LineOffWidth - SetWidth
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // reset-time walk
    input  logic                                     init_valid_i,
    input  logic      [SetWidth-1:0]                 init_set_i,
    // P0 lookup
    input  logic                                     lkp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line offset bits are not part of a lookup
    input  addr_t                                    lkp_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_t                                     lkp_ctx_i,
    // stage valids
    output logic                                     p2_valid_o,
    output logic                                     p3_valid_o,
    output logic                                     p4_valid_o,
    // P2 entries to the decoders, and their repaired fields and errors
    output logic      [    Ways-1:0][EntryWidth-1:0] rd_entry_o,
    input  entry_t    [    Ways-1:0]                 rd_row_i,
    input  logic      [    Ways-1:0]                 rd_ce_i,
    input  logic      [    Ways-1:0]                 rd_ue_i,
    input  logic      [    Ways-1:0]                 rd_unc_i,
    input  logic      [    Ways-1:0][ MetaKinds-1:0] rd_meta_err_i,
    input  logic      [    Ways-1:0][CheckWidth-1:0] rd_syndrome_i,
    // entries whose hit yields to a hit of another way
    input  logic      [    Ways-1:0]                 rd_yield_i,
    output logic      [    Ways-1:0]                 rd_hit_o,
    // P3 register
    output entry_t    [    Ways-1:0]                 p3_row_o,
    output logic      [SetWidth-1:0]                 p3_set_o,
    output ctx_t                                     p3_ctx_o,
    output logic      [    Ways-1:0]                 p3_hit_vec_o,
    // P4 register, held through the P5 write
    output entry_t    [    Ways-1:0]                 p4_row_o,
    output logic      [TagWidth-1:0]                 p4_tag_o,
    output logic      [SetWidth-1:0]                 p4_set_o,
    // P5 row write
    input  logic      [    Ways-1:0][EntryWidth-1:0] wr_row_i,
    // error events
    output logic                                     err_valid_o,
    output err_evt_t                                 err_o,
    output err_lost_t                                err_lost_o
);

  localparam int unsigned RowWidth = EntryWidth * Ways;
  localparam int unsigned Kinds = MetaKinds + 1;
  localparam int unsigned KindTag = 0;
  localparam int unsigned UeBits = ContainedUe ? 2 : 1;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned ErrDepth = 4;
  // Events the queue holds, so that its last one reaches the error record
  // within the 32 cycles
  localparam int unsigned ErrEvents = 20;
  localparam int unsigned SyndromeWidth = $bits(err_o.syndrome);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;

  // ===========================================================================
  // P0 array port
  // ===========================================================================

  logic                p1_valid_q;
  logic                p2_valid_q;
  logic                p3_valid_q;
  logic                p4_valid_q;
  logic                p5_valid_q;
  logic                ram_req;
  logic                ram_we;
  set_t                ram_addr;
  logic [RowWidth-1:0] ram_wdata;

  assign ram_req = lkp_valid_i || p5_valid_q || init_valid_i;
  assign ram_we = p5_valid_q || init_valid_i;
  assign ram_addr  = init_valid_i ? init_set_i :
                     p5_valid_q   ? p4_set_o :
                                    lkp_addr_i[LineOffWidth+:SetWidth];
  assign ram_wdata = init_valid_i ? {Ways{InitEntry}} : wr_row_i;

  crw_ram_sp #(
      .Depth(Sets),
      .Width(RowWidth)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rd_entry_o)
  );

  // Stage valids, one bit per cycle of a pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= lkp_valid_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
    end
  end

  assign p2_valid_o = p2_valid_q;
  assign p3_valid_o = p3_valid_q;
  assign p4_valid_o = p4_valid_q;

  // ===========================================================================
  // P1 and P2 lookup fields and compare
  // ===========================================================================

  tag_t p1_tag_q;
  set_t p1_set_q;
  ctx_t p1_ctx_q;

  // Passes issue at most every other cycle, so each stage register below
  // holds its pass for two cycles.
  always_ff @(posedge clk) begin
    if (lkp_valid_i) begin
      p1_tag_q <= lkp_addr_i[AddrWidth-1-:TagWidth];
      p1_set_q <= lkp_addr_i[LineOffWidth+:SetWidth];
      p1_ctx_q <= lkp_ctx_i;
    end
  end

  logic [Ways-1:0] tag_hit;
  logic [Ways-1:0] firm_hit;
  logic [Ways-1:0] yield_hit;
  logic [Ways-1:0] rd_drop;

  for (genvar w = 0; w < Ways; w++) begin : gen_way_hit
    assign tag_hit[w] = rd_row_i[w].valid && (rd_row_i[w].tag == p1_tag_q);
  end

  // A yielding entry can be a stale copy of a line that another way holds,
  // so it hits only where no other entry does, the lowest one of several.
  // The others leave the row with the pass's write-back.
  assign firm_hit  = tag_hit & ~rd_yield_i;
  assign yield_hit = tag_hit & rd_yield_i;
  assign rd_hit_o  = (firm_hit != '0) ? firm_hit : (yield_hit & ~(yield_hit - 1'b1));
  assign rd_drop   = tag_hit & ~rd_hit_o;

  // ===========================================================================
  // P3 and P4 registers
  // ===========================================================================

  tag_t                            p3_tag_q;
  logic [Ways-1:0][     Kinds-1:0] p3_kind_q;
  logic [Ways-1:0][    UeBits-1:0] p3_ue_q;
  logic [Ways-1:0][CheckWidth-1:0] p3_syndrome_q;

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_row_o <= rd_row_i;
      for (int w = 0; w < Ways; w++) begin
        if (rd_drop[w]) p3_row_o[w].valid <= 1'b0;
      end
      p3_tag_q      <= p1_tag_q;
      p3_set_o      <= p1_set_q;
      p3_ctx_o      <= p1_ctx_q;
      p3_hit_vec_o  <= rd_hit_o;
      p3_syndrome_q <= rd_syndrome_i;
      for (int w = 0; w < Ways; w++) begin
        p3_kind_q[w] <= {rd_meta_err_i[w], rd_ce_i[w] || rd_ue_i[w]};
        p3_ue_q[w]   <= UeBits'({rd_unc_i[w], rd_ue_i[w]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_row_o <= p3_row_o;
      p4_tag_o <= p3_tag_q;
      p4_set_o <= p3_set_o;
    end
  end

  // ===========================================================================
  // Error records
  // ===========================================================================

  // Without ContainedUe every uncorrectable way is uncontained, and the record
  // keeps one bit a way for both.
  typedef struct packed {
    set_t                            set;
    logic [Ways-1:0][TagWidth-1:0]   tag;
    logic [Ways-1:0][UeBits-1:0]     ue;
    logic [Ways-1:0][CheckWidth-1:0] syndrome;
  } record_t;

  record_t                  push_record;
  record_t                  head;
  logic      [WayWidth-1:0] pick_way;
  logic      [   Kinds-1:0] pick_kind;
  logic                     push;
  err_lost_t                push_count;
  logic      [    Ways-1:0] push_ue;
  logic      [    Ways-1:0] push_unc;
  err_evt_t                 event_d;
  logic                     event_addr_valid;

  always_comb begin
    push_record.set = p3_set_o;
    for (int w = 0; w < Ways; w++) begin
      push_record.tag[w] = p3_row_o[w].tag;
      push_ue[w]         = p3_ue_q[w][0];
      push_unc[w]        = p3_ue_q[w][UeBits-1];
    end
    push_record.ue       = p3_ue_q;
    push_record.syndrome = p3_syndrome_q;
  end

  assign push = p3_valid_q && (p3_kind_q != '0);

  // Errors of the pass, split as the counters are. Every kind of a way
  // is corrected except an uncorrectable tag word.
  always_comb begin
    push_count.ue          = err_lost_count_t'($countones(push_ue));
    push_count.ce          = err_lost_count_t'($countones(p3_kind_q)) - push_count.ue;
    push_count.contained   = (push_ue & ~push_unc) != '0;
    push_count.uncontained = (push_ue & push_unc) != '0;
  end

  crw_err_queue #(
      .data_t(record_t),
      .Ways  (Ways),
      .Kinds (Kinds),
      .Depth (ErrDepth),
      .Events(ErrEvents)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (push),
      .kind_i      (p3_kind_q),
      .data_i      (push_record),
      .push_count_i(push_count),
      .head_o      (head),
      .pick_way_o  (pick_way),
      .pick_kind_o (pick_kind),
      .event_i     (event_d),
      .err_valid_o (err_valid_o),
      .err_o       (err_o),
      .lost_o      (err_lost_o)
  );

  // A double-bit tag error leaves no trusted address. The other kinds give
  // the address only with AddrAllKinds, and set and way otherwise.
  always_comb begin
    event_addr_valid = AddrAllKinds || pick_kind[KindTag];
    event_d          = '0;
    event_d.src      = Source;
    event_d.set      = err_set_t'(head.set);
    event_d.way      = llc_way_t'(pick_way);
    event_d.sev      = SevCorrected;
    if (pick_kind[KindTag]) begin
      event_d.syndrome = SyndromeWidth'(head.syndrome[pick_way]);
      if (head.ue[pick_way][0]) begin
        event_d.sev      = head.ue[pick_way][UeBits-1] ? SevUncontained : SevContained;
        event_addr_valid = 1'b0;
      end
    end
    event_d.addr_valid = event_addr_valid;
    if (event_addr_valid) begin
      event_d.addr = addr_t'({head.tag[pick_way], head.set, LineOffWidth'(0)});
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lkp_valid_i, p5_valid_q, init_valid_i}
  ));
  a_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_valid_i |=> !lkp_valid_i);
  a_write_in_p5 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req && ram_we && !init_valid_i |-> p5_valid_q && ram_addr == p4_set_o);
  a_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i |-> !(p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q));
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_q |-> $onehot0(rd_hit_o));
  /* verilator lint_on SYNCASYNCNET */

endmodule
