// =============================================================================
// crw_ram_fault_pkg.sv : Fault requests, flip rates and census of RAM models
// =============================================================================

package crw_ram_fault_pkg;

  // ===========================================================================
  // Control
  // ===========================================================================

  // A testbench sets hold to stop new random flips, for example before it
  // reads the error counters
  bit hold = 0;

  // ===========================================================================
  // Registry
  // ===========================================================================

  // Kind is tag, sf, dat or buf, and slice -1 holds arrays outside the slices
  typedef struct {
    string       path;
    string       kind;
    int          slice;
    int unsigned depth;
    int unsigned width;
  } ram_info_t;

  ram_info_t rams[$];

  function automatic int unsigned register_ram(string path, int unsigned depth, int unsigned width);
    ram_info_t info;
    info.path  = path;
    info.kind  = kind_of(path);
    info.slice = slice_of(path);
    info.depth = depth;
    info.width = width;
    rams.push_back(info);
    return rams.size() - 1;
  endfunction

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

  // ===========================================================================
  // Requests
  // ===========================================================================

  typedef enum int {
    RamFlip,
    RamSnapshot,
    RamDiff
  } ram_op_e;

  localparam int unsigned MaxBits = 4;

  // A flip request inverts count of the listed bits of one row
  typedef struct {
    int          ram;
    ram_op_e     op;
    int unsigned row;
    int unsigned bits[MaxBits];
    int unsigned count;
  } request_t;

  typedef struct {
    int unsigned ram;
    int unsigned row;
    int unsigned bit_index;
  } change_t;

  // A request is served by its RAM model at the next falling clock edge, so
  // that it never meets a port access of the same row. One that names no
  // model stays queued, which the caller sees.
  request_t requests[$];
  change_t changes[$];
  int unsigned applied = 0;

  function automatic void request(int ram, ram_op_e op, int unsigned row, int unsigned bit_index);
    request_t entry;
    entry.ram     = ram;
    entry.op      = op;
    entry.row     = row;
    entry.bits[0] = bit_index;
    entry.count   = 1;
    requests.push_back(entry);
  endfunction

  // Flips of one row in every model whose kind and slice match and whose
  // instance path contains part
  function automatic void plant(string kind, int slice, string part, int unsigned row,
                                int unsigned first, int unsigned second = 0,
                                int unsigned count = 1);
    request_t entry;
    entry.ram     = -1;
    entry.op      = RamFlip;
    entry.row     = row;
    entry.bits[0] = first;
    entry.bits[1] = second;
    entry.count   = count;
    foreach (rams[index]) begin
      if (rams[index].kind == kind && rams[index].slice == slice && has(
              rams[index].path, part
          ) && row < rams[index].depth) begin
        entry.ram = index;
        requests.push_back(entry);
      end
    end
    if (entry.ram < 0) requests.push_back(entry);
  endfunction

  function automatic void add_change(int unsigned ram, int unsigned row, int unsigned bit_index);
    change_t entry;
    entry.ram       = ram;
    entry.row       = row;
    entry.bit_index = bit_index;
    changes.push_back(entry);
  endfunction

  // ===========================================================================
  // Random flip rates
  // ===========================================================================

  // Reads between flips: +ram_flip_every_<kind>=N, else +ram_flip_every=N
  function automatic int unsigned rate_of(string kind);
    int unsigned every;
    every = 0;
    if ($value$plusargs({"ram_flip_every_", kind, "=%d"}, every)) return every;
    void'($value$plusargs("ram_flip_every=%d", every));
    return every;
  endfunction

  // ===========================================================================
  // Census of random flips by array kind and slice
  // ===========================================================================

  int unsigned flips[string][int];
  int unsigned rereads[string][int];
  int unsigned skipped[string][int];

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
