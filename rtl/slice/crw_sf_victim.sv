// =============================================================================
// crw_sf_victim.sv : Fewest-sharers filter victim, second stage
// =============================================================================

module crw_sf_victim #(
    parameter  int unsigned Ways       = 16,
    parameter  int unsigned CountWidth = 5,
    localparam int unsigned WayWidth   = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic [    Ways-1:0][CountWidth-1:0] count_i,
    output logic [WayWidth-1:0]                 vic_way_o
);

  // Tournament over the sharer counts, the lower way winning a tie
  localparam int unsigned Leaves = 1 << WayWidth;
  localparam int unsigned Levels = WayWidth;

  logic [CountWidth-1:0] count[Levels+1][Leaves];
  logic [  WayWidth-1:0] way  [Levels+1][Leaves];

  always_comb begin
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      count[0][leaf] = (leaf < Ways) ? count_i[leaf] : '1;
      way[0][leaf]   = WayWidth'(leaf);
    end
    for (int level = 1; level <= Levels; level++) begin
      for (int node = 0; node < Leaves; node++) begin
        count[level][node] = '1;
        way[level][node]   = '0;
      end
      for (int node = 0; node < (Leaves >> level); node++) begin
        if (count[level-1][2*node+1] < count[level-1][2*node]) begin
          count[level][node] = count[level-1][2*node+1];
          way[level][node]   = way[level-1][2*node+1];
        end else begin
          count[level][node] = count[level-1][2*node];
          way[level][node]   = way[level-1][2*node];
        end
      end
    end
    vic_way_o = way[Levels][0];
  end

endmodule
