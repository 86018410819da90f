// =============================================================================
// crw_ram_fault_pkg.sv : Flip rates and census of the RAM models
// =============================================================================

package crw_ram_fault_pkg;

  // ===========================================================================
  // Control
  // ===========================================================================

  // A testbench sets hold to stop new flips, for example before it reads
  // the error counters
  bit          hold = 0;

  // ===========================================================================
  // Directed flips
  // ===========================================================================

  // A request flips the listed bits of one row in every model whose kind and
  // slice match and whose instance path contains part
  typedef struct {
    string       kind;
    int          slice;
    string       part;
    int unsigned row;
    int unsigned bits[4];
    int unsigned count;
  } flip_req_t;

  flip_req_t   requests[$];
  int unsigned applied = 0;

  function automatic void plant(string kind, int slice, string part, int unsigned row,
                                int unsigned first, int unsigned second = 0,
                                int unsigned count = 1);
    flip_req_t request;
    request.kind = kind;
    request.slice = slice;
    request.part = part;
    request.row = row;
    request.bits[0] = first;
    request.bits[1] = second;
    request.count = count;
    requests.push_back(request);
  endfunction

  // ===========================================================================
  // Census by array kind and slice
  // ===========================================================================

  // Slice -1 holds arrays outside the slices
  int unsigned flips  [string][int];
  int unsigned rereads[string][int];
  int unsigned skipped[string][int];

  // Kind of an array from its instance path: tag, sf, dat or buf
  function automatic string kind_of(string path);
    if (has(path, ".u_tag.")) return "tag";
    if (has(path, ".u_sf.")) return "sf";
    if (has(path, ".u_dat.g_bank")) return "dat";
    return "buf";
  endfunction

  function automatic int slice_of(string path);
    int slice;
    for (int index = 0; index + 8 <= path.len(); index++) begin
      if (path.substr(index, index + 7) == "g_slice[") begin
        slice = 0;
        for (int digit = index + 8; digit < path.len() && path[digit] != "]"; digit++) begin
          slice = slice * 10 + int'(path[digit]) - 48;
        end
        return slice;
      end
    end
    return -1;
  endfunction

  function automatic bit has(string path, string part);
    for (int index = 0; index + part.len() <= path.len(); index++) begin
      if (path.substr(index, index + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Reads between flips: +ram_flip_every_<kind>=N, else +ram_flip_every=N
  function automatic int unsigned rate_of(string kind);
    int unsigned every;
    every = 0;
    if ($value$plusargs({"ram_flip_every_", kind, "=%d"}, every)) return every;
    void'($value$plusargs("ram_flip_every=%d", every));
    return every;
  endfunction

  function automatic void count_flip(string kind, int slice);
    if (flips.exists(kind) && flips[kind].exists(slice)) flips[kind][slice]++;
    else flips[kind][slice] = 1;
  endfunction

  function automatic void count_reread(string kind, int slice);
    if (rereads.exists(kind) && rereads[kind].exists(slice)) rereads[kind][slice]++;
    else rereads[kind][slice] = 1;
  endfunction

  function automatic void count_skip(string kind, int slice);
    if (skipped.exists(kind) && skipped[kind].exists(slice)) skipped[kind][slice]++;
    else skipped[kind][slice] = 1;
  endfunction

  function automatic int unsigned flips_of(string kind, int slice);
    if (flips.exists(kind) && flips[kind].exists(slice)) return flips[kind][slice];
    return 0;
  endfunction

endpackage
