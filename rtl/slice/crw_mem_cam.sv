// =============================================================================
// crw_mem_cam.sv : Write-buffer line address CAM
// =============================================================================

module crw_mem_cam
  import crw_pkg::*;
#(
    parameter  int unsigned Entries  = 16,
    localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // new write, looked up then entered
    input  logic                      alloc_valid_i,
    input  logic       [IdxWidth-1:0] alloc_idx_i,
    input  line_addr_t                alloc_line_i,
    output logic                      alloc_hit_o,
    output logic       [IdxWidth-1:0] alloc_hit_idx_o,
    // write response, entry leaves
    input  logic                      retire_valid_i,
    input  logic       [IdxWidth-1:0] retire_idx_i,
    // read lookup, sees a write entered in the same cycle
    input  line_addr_t                rd_line_i,
    output logic                      rd_hit_o,
    output logic       [IdxWidth-1:0] rd_hit_idx_o,
    // stored lines
    output line_addr_t                line_o         [Entries]
);

  logic       [ Entries-1:0] live_q;
  logic       [ Entries-1:0] youngest_q;
  line_addr_t                line_q            [Entries];

  logic       [ Entries-1:0] retire_vec;
  logic       [ Entries-1:0] searchable;
  logic       [ Entries-1:0] alloc_match;
  logic       [ Entries-1:0] rd_match;
  logic                      rd_hit_stored;
  logic       [IdxWidth-1:0] rd_hit_stored_idx;

  // ===========================================================================
  // Compare
  // ===========================================================================

  // Only the youngest write to a line is matched, and an entry whose
  // response is retired in this cycle no longer holds anything.
  always_comb begin
    retire_vec = '0;
    if (retire_valid_i) begin
      retire_vec[retire_idx_i] = 1'b1;
    end
    searchable = live_q & youngest_q & ~retire_vec;
    for (int entry = 0; entry < Entries; entry++) begin
      alloc_match[entry] = searchable[entry] && (line_q[entry] == alloc_line_i);
      rd_match[entry]    = searchable[entry] && (line_q[entry] == rd_line_i);
    end
  end

  always_comb begin
    alloc_hit_idx_o   = '0;
    rd_hit_stored_idx = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (alloc_match[entry]) begin
        alloc_hit_idx_o = IdxWidth'(entry);
      end
      if (rd_match[entry]) begin
        rd_hit_stored_idx = IdxWidth'(entry);
      end
    end
  end

  assign alloc_hit_o   = alloc_valid_i && (|alloc_match);
  assign rd_hit_stored = |rd_match;

  // A write entered in this cycle is younger than any stored one
  always_comb begin
    rd_hit_o     = rd_hit_stored;
    rd_hit_idx_o = rd_hit_stored_idx;
    if (alloc_valid_i && (alloc_line_i == rd_line_i)) begin
      rd_hit_o     = 1'b1;
      rd_hit_idx_o = alloc_idx_i;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      youngest_q <= '0;
    end else begin
      if (retire_valid_i) begin
        live_q[retire_idx_i]     <= 1'b0;
        youngest_q[retire_idx_i] <= 1'b0;
      end
      if (alloc_hit_o) begin
        youngest_q[alloc_hit_idx_o] <= 1'b0;
      end
      if (alloc_valid_i) begin
        live_q[alloc_idx_i]     <= 1'b1;
        youngest_q[alloc_idx_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_i) begin
      line_q[alloc_idx_i] <= alloc_line_i;
    end
  end

  assign line_o = line_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [Entries-1:0] same_line_youngest;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      same_line_youngest[entry] = live_q[entry] && youngest_q[entry] &&
          (line_q[entry] == alloc_line_i);
    end
  end

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_i |-> !live_q[alloc_idx_i]);
  a_retire_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid_i |-> live_q[retire_idx_i]);
  a_one_youngest_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_i |-> $countones(
      same_line_youngest
  ) <= 1);
  a_youngest_is_live :
  assert property (@(posedge clk) disable iff (!rst_n) (youngest_q & ~live_q) == '0);

endmodule
