// =============================================================================
// crw_ram_hook_pkg.sv : Directed flips and row diffs for RAM models
// =============================================================================

package crw_ram_hook_pkg;

  typedef enum int {
    HookFlip,
    HookSnapshot,
    HookDiff
  } hook_op_e;

  typedef struct {
    string       path;
    int unsigned depth;
    int unsigned width;
  } ram_info_t;

  typedef struct {
    int unsigned ram;
    hook_op_e    op;
    int unsigned row;
    int unsigned bit_index;
  } request_t;

  typedef struct {
    int unsigned ram;
    int unsigned row;
    int unsigned bit_index;
  } change_t;

  // ===========================================================================
  // Registry and requests
  // ===========================================================================

  ram_info_t   rams     [$];
  request_t    requests [$];
  change_t     changes  [$];
  int unsigned served;

  function automatic int unsigned register_ram(string path, int unsigned depth,
                                               int unsigned width);
    ram_info_t info;
    info.path  = path;
    info.depth = depth;
    info.width = width;
    rams.push_back(info);
    return rams.size() - 1;
  endfunction

  // A request is served by its RAM model at the next falling clock edge, so
  // that it never meets a port access of the same row
  function automatic void request(int unsigned ram, hook_op_e op, int unsigned row,
                                  int unsigned bit_index);
    request_t entry;
    entry.ram       = ram;
    entry.op        = op;
    entry.row       = row;
    entry.bit_index = bit_index;
    requests.push_back(entry);
  endfunction

  function automatic void add_change(int unsigned ram, int unsigned row, int unsigned bit_index);
    change_t entry;
    entry.ram       = ram;
    entry.row       = row;
    entry.bit_index = bit_index;
    changes.push_back(entry);
  endfunction

endpackage
