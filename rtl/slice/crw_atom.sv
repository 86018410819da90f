// =============================================================================
// crw_atom.sv : Far atomic ALU and partial-write merge
// =============================================================================

module crw_atom
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic           clk,
    input  logic           rst_n,
    // request
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  logic           in_merge_i,
    input  dbid_t          in_trk_i,
    input  line_t          in_line_i,
    input  logic           in_poison_i,
    input  atom_op_e       in_op_i,
    input  logic           in_dw_i,
    input  logic     [5:0] in_offset_i,
    input  line_t          in_wdata_i,
    input  line_be_t       in_be_i,
    input  logic     [1:0] in_wpoison_i,
    // result
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output logic           out_merge_o,
    output dbid_t          out_trk_o,
    output line_t          out_line_o,
    output logic           out_poison_o,
    output logic           out_write_o,
    output beat_t          out_old_o,
    output beat_be_t       out_old_be_o,
    output logic           out_old_poison_o,
    output logic           out_misaligned_o,
    output logic           out_bad_op_o
);

  localparam int unsigned HalfWidth = 32;
  localparam int unsigned Lanes = LineWidth / HalfWidth;
  localparam int unsigned LaneWidth = $clog2(Lanes);

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [WordWidth-1:0] word_t;

  function automatic line_t bytes_to_bits(line_be_t be);
    line_t bits;
    for (int lane = 0; lane < LineBytes; lane++) begin
      bits[8*lane+:8] = {8{be[lane]}};
    end
    return bits;
  endfunction

  // ===========================================================================
  // Stage 1: operand select, merge and low half
  // ===========================================================================

  logic                     s1_valid_q;
  logic                     s1_advance;
  logic                     s1_merge_q;
  dbid_t                    s1_trk_q;
  line_t                    s1_line_q;
  logic                     s1_poison_q;
  atom_op_e                 s1_op_q;
  logic                     s1_dw_q;
  logic     [LaneWidth-1:0] s1_lane_q;
  logic                     s1_misaligned_q;
  logic                     s1_bad_op_q;
  word_t                    s1_old_q;
  half_t                    s1_operand_hi_q;
  half_t                    s1_compare_hi_q;
  half_t                    s1_operand_lo_q;
  logic     [  HalfWidth:0] s1_sum_lo_q;
  logic                     s1_lt_unsigned_lo_q;
  logic                     s1_lt_signed_lo_q;
  logic                     s1_eq_compare_lo_q;

  logic                     in_fire;
  word_t                    in_word;
  half_t                    in_half;
  word_t                    in_old;
  word_t                    in_operand;
  word_t                    in_compare;
  logic                     in_misaligned;
  logic                     in_bad_op;
  line_t                    in_merged;
  logic                     in_merged_poison;

  assign in_fire = in_valid_i && in_ready_o;

  // A 32-bit value is held zero-extended in the 64-bit operand registers
  always_comb begin
    in_word = in_line_i[WordWidth*in_offset_i[5:3]+:WordWidth];
    in_half = in_offset_i[2] ? in_word[63:32] : in_word[31:0];
    in_old = in_dw_i ? in_word : word_t'(in_half);
    in_operand = in_dw_i ? in_wdata_i[63:0] : word_t'(in_wdata_i[31:0]);
    in_compare = in_dw_i ? in_wdata_i[127:64] : word_t'(in_wdata_i[63:32]);
    in_misaligned = in_dw_i ? (in_offset_i[2:0] != '0) : (in_offset_i[1:0] != '0);
    in_bad_op     = !(in_op_i inside {AtomAdd, AtomAnd, AtomOr, AtomXor, AtomSwap, AtomCas,
                                      AtomSmin, AtomSmax, AtomUmin, AtomUmax});
  end

  // A beat counts as written when any of its byte enables is set
  always_comb begin
    line_t mask;
    mask = bytes_to_bits(in_be_i);
    in_merged = (in_line_i & ~mask) | (in_wdata_i & mask);
    in_merged_poison = in_poison_i || (in_wpoison_i[0] && (in_be_i[BeatBytes-1:0] != '0)) ||
        (in_wpoison_i[1] && (in_be_i[LineBytes-1:BeatBytes] != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (in_fire) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      s1_merge_q          <= in_merge_i;
      s1_trk_q            <= in_trk_i;
      s1_line_q           <= in_merge_i ? in_merged : in_line_i;
      s1_poison_q         <= in_merge_i ? in_merged_poison : in_poison_i;
      s1_op_q             <= in_op_i;
      s1_dw_q             <= in_dw_i;
      s1_lane_q           <= in_offset_i[5:2];
      s1_misaligned_q     <= !in_merge_i && in_misaligned;
      s1_bad_op_q         <= !in_merge_i && in_bad_op;
      s1_old_q            <= in_old;
      s1_operand_lo_q     <= in_operand[31:0];
      s1_operand_hi_q     <= in_operand[63:32];
      s1_compare_hi_q     <= in_compare[63:32];
      s1_sum_lo_q         <= {1'b0, in_old[31:0]} + {1'b0, in_operand[31:0]};
      s1_lt_unsigned_lo_q <= in_old[31:0] < in_operand[31:0];
      s1_lt_signed_lo_q   <= $signed(in_old[31:0]) < $signed(in_operand[31:0]);
      s1_eq_compare_lo_q  <= in_old[31:0] == in_compare[31:0];
    end
  end

  // ===========================================================================
  // Stage 2: high half, result and line update
  // ===========================================================================

  logic     s2_valid_q;
  logic     s2_merge_q;
  dbid_t    s2_trk_q;
  line_t    s2_line_q;
  logic     s2_poison_q;
  logic     s2_write_q;
  beat_t    s2_old_q;
  beat_be_t s2_old_be_q;
  logic     s2_old_poison_q;
  logic     s2_misaligned_q;
  logic     s2_bad_op_q;

  logic     s2_advance;
  logic     s1_error;
  half_t    old_hi;
  half_t    sum_hi;
  logic     eq_hi;
  logic     lt_unsigned;
  logic     lt_signed;
  logic     eq_compare;
  word_t    operand;
  word_t    sum;
  word_t    result;
  line_t    updated;

  assign s2_advance = !s2_valid_q || out_ready_i;
  assign s1_advance = s1_valid_q && s2_advance;
  assign in_ready_o = !s1_valid_q || s2_advance;
  assign s1_error   = s1_misaligned_q || s1_bad_op_q;
  assign operand    = {s1_operand_hi_q, s1_operand_lo_q};

  // Min and max order old against the operand, compare-swap old against the compare value
  always_comb begin
    old_hi = s1_old_q[63:32];
    sum_hi = old_hi + s1_operand_hi_q + half_t'(s1_sum_lo_q[HalfWidth]);
    eq_hi  = old_hi == s1_operand_hi_q;
    if (s1_dw_q) begin
      lt_unsigned = (old_hi < s1_operand_hi_q) || (eq_hi && s1_lt_unsigned_lo_q);
      lt_signed   = ($signed(old_hi) < $signed(s1_operand_hi_q)) || (eq_hi && s1_lt_unsigned_lo_q);
      eq_compare  = (old_hi == s1_compare_hi_q) && s1_eq_compare_lo_q;
      sum         = {sum_hi, s1_sum_lo_q[HalfWidth-1:0]};
    end else begin
      lt_unsigned = s1_lt_unsigned_lo_q;
      lt_signed   = s1_lt_signed_lo_q;
      eq_compare  = s1_eq_compare_lo_q;
      sum         = word_t'(s1_sum_lo_q[HalfWidth-1:0]);
    end
  end

  always_comb begin
    case (s1_op_q)
      AtomAdd:  result = sum;
      AtomAnd:  result = s1_old_q & operand;
      AtomOr:   result = s1_old_q | operand;
      AtomXor:  result = s1_old_q ^ operand;
      AtomSwap: result = operand;
      AtomCas:  result = eq_compare ? operand : s1_old_q;
      AtomSmin: result = lt_signed ? s1_old_q : operand;
      AtomSmax: result = lt_signed ? operand : s1_old_q;
      AtomUmin: result = lt_unsigned ? s1_old_q : operand;
      AtomUmax: result = lt_unsigned ? operand : s1_old_q;
      default:  result = s1_old_q;
    endcase
  end

  always_comb begin
    updated = s1_line_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic hit;
      hit = s1_dw_q ? (LaneWidth'(lane >> 1) == (s1_lane_q >> 1)) : (LaneWidth'(lane) == s1_lane_q);
      if (hit) begin
        updated[HalfWidth*lane+:HalfWidth] = (s1_dw_q && lane[0]) ? result[63:32] : result[31:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_merge_q <= s1_merge_q;
      s2_trk_q <= s1_trk_q;
      s2_line_q <= (s1_merge_q || s1_error) ? s1_line_q : updated;
      s2_poison_q <= s1_poison_q;
      s2_write_q <= !s1_error;
      s2_old_q <= (s1_merge_q || s1_error) ? '0 : beat_t'(s1_old_q);
      s2_old_be_q     <= (s1_merge_q || s1_error) ? '0 :
          (s1_dw_q ? beat_be_t'(8'hFF) : beat_be_t'(4'hF));
      s2_old_poison_q <= !s1_merge_q && !s1_error && s1_poison_q;
      s2_misaligned_q <= s1_misaligned_q;
      s2_bad_op_q <= s1_bad_op_q;
    end
  end

  assign out_valid_o      = s2_valid_q;
  assign out_merge_o      = s2_merge_q;
  assign out_trk_o        = s2_trk_q;
  assign out_line_o       = s2_line_q;
  assign out_poison_o     = s2_poison_q;
  assign out_write_o      = s2_write_q;
  assign out_old_o        = s2_old_q;
  assign out_old_be_o     = s2_old_be_q;
  assign out_old_poison_o = s2_old_poison_q;
  assign out_misaligned_o = s2_misaligned_q;
  assign out_bad_op_o     = s2_bad_op_q;

  logic unused_cfg;
  assign unused_cfg = ^Cfg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_line_o
  ) && $stable(
      out_trk_o
  ) && $stable(
      out_old_o
  ));
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !s1_valid_q |-> in_ready_o);
  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && (out_misaligned_o || out_bad_op_o) |-> !out_write_o && !out_merge_o);
  a_merge_no_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && out_merge_o |-> out_old_be_o == '0 && out_write_o);

endmodule
