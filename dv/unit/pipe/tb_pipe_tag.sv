// =============================================================================
// tb_pipe_tag.sv : LLC tag unit model for the pipeline testbench
// =============================================================================

module tb_pipe_tag
  import crw_pkg::*;
  import tb_pipe_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         lkp_valid_i,
    input  addr_t        lkp_addr_i,
    input  part_id_t     lkp_part_i,
    input  part_cfg_t    part_cfg_i         [NumPartsMax],
    // error injection for the lookup of this cycle
    input  logic         inj_ue_i,
    input  logic         inj_ue_hit_i,
    input  logic         inj_ue_dirty_i,
    input  logic         inj_locked_i,
    input  llc_way_vec_t lk_mask_i,
    output logic         p3_hit_o,
    output llc_way_t     p3_hit_way_o,
    output logic         p3_hit_dirty_o,
    output logic         p3_hit_locked_o,
    output logic         p3_ue_o,
    output logic         p3_ue_dirty_o,
    output logic         p4_vic_valid_o,
    output llc_way_t     p4_vic_way_o,
    output logic         p4_vic_line_valid_o,
    output logic         p4_vic_dirty_o,
    output addr_t        p4_vic_addr_o,
    input  logic         upd_valid_i,
    input  tag_upd_t     upd_i,
    // row state for the checker in the top
    output logic         ue_applied_o,
    output int           lookups_o
);

  typedef struct packed {
    logic               valid;
    llc_set_t           set;
    line_addr_t         line;
    part_id_t           part;
    logic               ue;
    llc_way_t           ue_way;
    logic               ue_dirty;
    logic               forced_lock;
    logic [NumWays-1:0] way_valid;
    logic [NumWays-1:0] way_dirty;
    logic               hit;
    llc_way_t           hit_way;
    logic [NumWays-1:0] lock_mask;
  } look_t;

  logic       [NumWays-1:0] valid_q [NumSets];
  logic       [NumWays-1:0] dirty_q [NumSets];
  line_addr_t               line_q  [NumSets] [NumWays];

  look_t                    stage_q [    1:5];
  look_t                    fresh;
  logic       [       31:0] noise_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  always_comb begin
    llc_set_t   set;
    line_addr_t line;
    set               = set_of_line(lkp_addr_i[AddrWidth-1:LineOffWidth]);
    line              = lkp_addr_i[AddrWidth-1:LineOffWidth];
    fresh             = '0;
    fresh.valid       = lkp_valid_i;
    fresh.set         = set;
    fresh.line        = line;
    fresh.part        = lkp_part_i;
    fresh.way_valid   = valid_q[set[SetWidth-1:0]];
    fresh.way_dirty   = dirty_q[set[SetWidth-1:0]];
    fresh.forced_lock = inj_locked_i;

    // Uncorrectable error on a way whose loss cannot lose data: an invalid way first, then a
    // clean way of another line, or the requested line itself when asked for
    if (inj_ue_i) begin
      for (int way = NumWays - 1; way >= 0; way--) begin
        if (valid_q[set[SetWidth-1:0]][way] && !dirty_q[set[SetWidth-1:0]][way] &&
            line_q[set[SetWidth-1:0]][way] != line) begin
          fresh.ue     = 1'b1;
          fresh.ue_way = llc_way_t'(way);
        end
      end
      for (int way = NumWays - 1; way >= 0; way--) begin
        if (!valid_q[set[SetWidth-1:0]][way]) begin
          fresh.ue     = 1'b1;
          fresh.ue_way = llc_way_t'(way);
        end
      end
      for (int way = 0; way < NumWays; way++) begin
        if (inj_ue_hit_i && valid_q[set[SetWidth-1:0]][way] && !dirty_q[set[SetWidth-1:0]][way] &&
            line_q[set[SetWidth-1:0]][way] == line) begin
          fresh.ue     = 1'b1;
          fresh.ue_way = llc_way_t'(way);
        end
      end
      fresh.ue_dirty = fresh.ue && inj_ue_dirty_i;
    end
    if (fresh.ue) begin
      fresh.way_valid[fresh.ue_way] = 1'b0;
    end

    for (int way = 0; way < NumWays; way++) begin
      if (fresh.way_valid[way] && line_q[set[SetWidth-1:0]][way] == line) begin
        fresh.hit     = 1'b1;
        fresh.hit_way = llc_way_t'(way);
      end
    end
  end

  // ===========================================================================
  // Stages
  // ===========================================================================

  look_t p3;
  look_t p4;
  logic vic_valid;
  llc_way_t vic_way;
  logic [NumWays-1:0] candidates;

  assign p3 = stage_q[3];
  assign p4 = stage_q[4];

  always_comb begin
    candidates = part_cfg_i[p4.part].way_mask[NumWays-1:0] & ~p4.lock_mask;
    vic_valid  = 1'b0;
    vic_way    = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (candidates[way]) begin
        vic_valid = 1'b1;
        vic_way   = llc_way_t'(way);
      end
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (candidates[way] && !p4.way_valid[way]) begin
        vic_way = llc_way_t'(way);
      end
    end
  end

  // Outputs outside their stage carry noise, so a late or early sample shows up as a mismatch
  always_comb begin
    p3_hit_o        = noise_q[0];
    p3_hit_way_o    = llc_way_t'(noise_q[4:1]);
    p3_hit_dirty_o  = noise_q[5];
    p3_hit_locked_o = noise_q[6];
    p3_ue_o         = noise_q[7];
    p3_ue_dirty_o   = noise_q[8];
    if (p3.valid) begin
      p3_hit_o        = p3.hit;
      p3_hit_way_o    = p3.hit_way;
      p3_hit_dirty_o  = p3.hit && p3.way_dirty[p3.hit_way];
      p3_hit_locked_o = p3.hit && (lk_mask_i[p3.hit_way] || p3.forced_lock);
      p3_ue_o         = p3.ue;
      p3_ue_dirty_o   = p3.ue_dirty;
    end
    p4_vic_valid_o      = noise_q[9];
    p4_vic_way_o        = llc_way_t'(noise_q[13:10]);
    p4_vic_line_valid_o = noise_q[14];
    p4_vic_dirty_o      = noise_q[15];
    p4_vic_addr_o       = {16'(noise_q), noise_q};
    if (p4.valid) begin
      p4_vic_valid_o      = vic_valid;
      p4_vic_way_o        = vic_way;
      p4_vic_line_valid_o = vic_valid && p4.way_valid[vic_way];
      p4_vic_dirty_o      = vic_valid && p4.way_valid[vic_way] && p4.way_dirty[vic_way];
      p4_vic_addr_o       = {line_q[p4.set[SetWidth-1:0]][vic_way], LineOffWidth'(0)};
    end
  end

  assign ue_applied_o = p4.valid && p4.ue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= 5; stage++) begin
        stage_q[stage] <= '0;
      end
      noise_q   <= '0;
      lookups_o <= 0;
    end else begin
      noise_q    <= $urandom();
      stage_q[1] <= fresh;
      stage_q[2] <= stage_q[1];
      stage_q[3] <= stage_q[2];
      stage_q[4] <= stage_q[3];
      stage_q[4].lock_mask <= lk_mask_i[NumWays-1:0];
      stage_q[5] <= stage_q[4];
      if (lkp_valid_i) begin
        lookups_o <= lookups_o + 1;
      end
    end
  end

  // ===========================================================================
  // Row write in P5
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < NumSets; set++) begin
        valid_q[set] <= '0;
        dirty_q[set] <= '0;
        for (int way = 0; way < NumWays; way++) begin
          line_q[set][way] <= '0;
        end
      end
    end else if (p4.valid) begin
      if (p4.ue) begin
        valid_q[p4.set[SetWidth-1:0]][p4.ue_way] <= 1'b0;
      end
      if (upd_valid_i) begin
        case (upd_i.op)
          TagInstall: begin
            valid_q[p4.set[SetWidth-1:0]][upd_i.way] <= 1'b1;
            dirty_q[p4.set[SetWidth-1:0]][upd_i.way] <= upd_i.dirty;
            line_q[p4.set[SetWidth-1:0]][upd_i.way]  <= p4.line;
          end
          TagSetDirty, TagSetDirtyNoHint: dirty_q[p4.set[SetWidth-1:0]][upd_i.way] <= 1'b1;
          TagClean: dirty_q[p4.set[SetWidth-1:0]][upd_i.way] <= 1'b0;
          TagInvalidate: valid_q[p4.set[SetWidth-1:0]][upd_i.way] <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // A row may be read only after every earlier pass to its set has written it
      if (lkp_valid_i) begin
        for (int stage = 1; stage <= 4; stage++) begin
          if (stage_q[stage].valid && stage_q[stage].set == fresh.set) begin
            $display("TEST FAILED: set %0d read while the pass %0d cycles older has not written it",
                     fresh.set, stage);
            $error("row read before write");
          end
        end
      end
      if (upd_valid_i && !p4.valid) begin
        $display("TEST FAILED: tag update outside P4");
        $error("tag update outside P4");
      end
      if (upd_valid_i && int'(upd_i.way) >= NumWays) begin
        $display("TEST FAILED: tag update to way %0d", upd_i.way);
        $error("tag way range");
      end
    end
  end

endmodule
