// =============================================================================
// crw_tb_ram_probe.sv : Flip census of one bound RAM model
// =============================================================================

module crw_tb_ram_probe (
    input int unsigned flip_count,
    input int unsigned read_count
);
  int unsigned counted;
  string       kind;

  // The slice index is dropped from the name, so that counts add up per array
  initial begin
    string path;
    counted = 0;
    path = $sformatf("%m");
    for (int index = 0; index + 8 <= path.len(); index++) begin
      if (path.substr(index, index + 7) == ".u_probe") begin
        path = path.substr(0, index - 1);
        break;
      end
    end
    kind = "";
    for (int index = 0; index < path.len(); index++) begin
      if (path[index] == "[" && index > 6 && path.substr(index - 7, index - 1) == "g_slice") begin
        kind = {kind, "[*]"};
        while (index < path.len() && path[index] != "]") index++;
      end else begin
        kind = {kind, string'(path[index])};
      end
    end
  end

  always @(flip_count) begin
    if (flip_count > counted) begin
      crw_tb_pkg::ram_flips += flip_count - counted;
      if (crw_tb_pkg::ram_flips_by_array.exists(kind))
        crw_tb_pkg::ram_flips_by_array[kind] += flip_count - counted;
      else crw_tb_pkg::ram_flips_by_array[kind] = flip_count - counted;
      counted = flip_count;
    end
  end

endmodule
