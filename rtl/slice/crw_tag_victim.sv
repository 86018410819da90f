// =============================================================================
// crw_tag_victim.sv : RRIP victim choice with private-resident hint
// =============================================================================

module crw_tag_victim #(
    parameter  int unsigned Ways     = 16,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic [    Ways-1:0]      cand_i,
    input  logic [    Ways-1:0]      valid_i,
    input  logic [    Ways-1:0][1:0] rrpv_i,
    input  logic [    Ways-1:0]      hint_i,
    output logic                     vic_valid_o,
    output logic [WayWidth-1:0]      vic_way_o,
    output logic                     vic_line_valid_o,
    output logic [         1:0]      age_o
);

  localparam int unsigned Levels = 4;
  localparam logic [1:0] RrpvMax = 2'(Levels - 1);

  logic [  Ways-1:0]      invalid;
  logic [  Ways-1:0][1:0] effective;
  logic [Levels-1:0]      level_hit;
  logic [  Ways-1:0]      at_level  [Levels];
  logic [  Ways-1:0]      pool;
  logic [       1:0]      max_level;

  assign invalid = cand_i & ~valid_i;

  // A hinted way counts one lower, never below zero
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      effective[w] = (hint_i[w] && rrpv_i[w] != 2'd0) ? rrpv_i[w] - 2'd1 : rrpv_i[w];
    end
  end

  always_comb begin
    for (int level = 0; level < Levels; level++) begin
      for (int w = 0; w < Ways; w++) begin
        at_level[level][w] = cand_i[w] && (effective[w] == 2'(level));
      end
      level_hit[level] = |at_level[level];
    end
  end

  // Highest populated level
  always_comb begin
    max_level = 2'd0;
    for (int level = 1; level < Levels; level++) begin
      if (level_hit[level]) max_level = 2'(level);
    end
  end

  // Invalid ways first, else the oldest level, lowest way on a tie
  assign pool = (|invalid) ? invalid : at_level[max_level];

  always_comb begin
    vic_way_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (pool[w]) vic_way_o = WayWidth'(w);
    end
  end

  // Aging brings the victim to three. Filling an invalid way ages nothing.
  assign vic_valid_o      = |cand_i;
  assign vic_line_valid_o = (|cand_i) && !(|invalid);
  assign age_o            = vic_line_valid_o ? RrpvMax - max_level : 2'd0;

endmodule
