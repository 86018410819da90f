// =============================================================================
// crw_ram_fault_pkg.sv : Fault requests, flip rates and census of RAM models
// =============================================================================

package crw_ram_fault_pkg;

  // The state lives in crw_ram_fault_dpi.cpp, because a hierarchy block of
  // the top-level build holds its own copy of every package variable

  // ===========================================================================
  // Shared state
  // ===========================================================================

  import "DPI-C" function int crw_ram_register(
    input string path,
    input string kind,
    input int    slice,
    input int    depth,
    input int    width
  );
  import "DPI-C" function int crw_ram_count();
  import "DPI-C" function string crw_ram_path(input int index);
  import "DPI-C" function string crw_ram_kind(input int index);
  import "DPI-C" function int crw_ram_slice(input int index);
  import "DPI-C" function int crw_ram_depth(input int index);
  import "DPI-C" function int crw_ram_width(input int index);
  import "DPI-C" function int crw_ram_flips(input int index);
  import "DPI-C" function void crw_ram_flipped(input int index);
  import "DPI-C" function void crw_ram_request(
    input int ram,
    input int op,
    input int row,
    input int first,
    input int second,
    input int third,
    input int fourth,
    input int count
  );
  import "DPI-C" function int crw_ram_pending();
  import "DPI-C" function void crw_ram_drop_requests();
  import "DPI-C" function int crw_ram_take(
    input  int ram,
    output int op,
    output int row,
    output int first,
    output int second,
    output int third,
    output int fourth,
    output int count
  );
  import "DPI-C" function int crw_ram_served();
  import "DPI-C" function void crw_ram_add_change(
    input int ram,
    input int row,
    input int bit_index
  );
  import "DPI-C" function int crw_ram_changes();
  import "DPI-C" function void crw_ram_change(
    input  int index,
    output int ram,
    output int row,
    output int bit_index
  );
  import "DPI-C" function void crw_ram_clear_changes();
  import "DPI-C" function void crw_ram_set_hold(input int value);
  import "DPI-C" function int crw_ram_hold();
  import "DPI-C" function void crw_ram_count_event(
    input int    event_kind,
    input string kind,
    input int    slice
  );
  import "DPI-C" function int crw_ram_events(
    input int    event_kind,
    input string kind,
    input int    slice
  );
  import "DPI-C" function int crw_ram_kind_events(
    input int    event_kind,
    input string kind
  );
  import "DPI-C" function void crw_ram_set_read_log(input int value);
  import "DPI-C" function void crw_ram_note_read(
    input int ram,
    input int row,
    input int bits,
    input int fresh
  );
  import "DPI-C" function int crw_ram_reads();
  import "DPI-C" function void crw_ram_read(
    input  int index,
    output int ram,
    output int row,
    output int bits,
    output int fresh
  );
  import "DPI-C" function void crw_ram_clear_reads();

  // ===========================================================================
  // Control
  // ===========================================================================

  // A testbench holds new random flips, for example before it reads the error
  // counters
  function automatic void set_hold(bit value);
    crw_ram_set_hold(int'(value));
  endfunction

  function automatic bit hold();
    return crw_ram_hold() != 0;
  endfunction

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

  function automatic int unsigned register_ram(string path, int unsigned depth, int unsigned width);
    return int'(crw_ram_register(path, kind_of(path), slice_of(path), int'(depth), int'(width)));
  endfunction

  function automatic int unsigned ram_count();
    return int'(crw_ram_count());
  endfunction

  function automatic ram_info_t ram_info(int unsigned index);
    ram_info_t info;
    info.path  = crw_ram_path(int'(index));
    info.kind  = crw_ram_kind(int'(index));
    info.slice = crw_ram_slice(int'(index));
    info.depth = crw_ram_depth(int'(index));
    info.width = crw_ram_width(int'(index));
    return info;
  endfunction

  function automatic string kind_of(string path);
    if (has(path, ".u_tag.")) return "tag";
    if (has(path, ".u_sf.")) return "sf";
    if (has(path, ".u_dat.u_arr.g_bank")) return "dat";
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
  function automatic void request(int ram, ram_op_e op, int unsigned row, int unsigned bit_index);
    crw_ram_request(ram, int'(op), int'(row), int'(bit_index), 0, 0, 0, 1);
  endfunction

  // Flips of one row in every model whose kind and slice match and whose
  // instance path contains part
  function automatic void plant(string kind, int slice, string part, int unsigned row,
                                int unsigned first, int unsigned second = 0,
                                int unsigned count = 1);
    bit found;
    found = 0;
    for (int unsigned index = 0; index < ram_count(); index++) begin
      ram_info_t info;
      bit        match;
      info  = ram_info(index);
      match = info.kind == kind && info.slice == slice && has(info.path, part);
      if (match && row < info.depth) begin
        crw_ram_request(int'(index), int'(RamFlip), int'(row), int'(first), int'(second), 0, 0,
                        int'(count));
        found = 1;
      end
    end
    if (!found)
      crw_ram_request(-1, int'(RamFlip), int'(row), int'(first), int'(second), 0, 0, int'(count));
  endfunction

  // The oldest request of one model, taken out of the queue
  function automatic bit take(int unsigned ram, output request_t entry);
    int op;
    int row;
    int bits  [MaxBits];
    int count;
    if (crw_ram_take(int'(ram), op, row, bits[0], bits[1], bits[2], bits[3], count) == 0) return 0;
    entry.ram = int'(ram);
    entry.op  = ram_op_e'(op);
    entry.row = int'(row);
    foreach (bits[index]) entry.bits[index] = int'(bits[index]);
    entry.count = int'(count);
    return 1;
  endfunction

  function automatic int unsigned pending();
    return int'(crw_ram_pending());
  endfunction

  function automatic void drop_requests();
    crw_ram_drop_requests();
  endfunction

  function automatic int unsigned served();
    return int'(crw_ram_served());
  endfunction

  function automatic void add_change(int unsigned ram, int unsigned row, int unsigned bit_index);
    crw_ram_add_change(int'(ram), int'(row), int'(bit_index));
  endfunction

  function automatic void clear_changes();
    crw_ram_clear_changes();
  endfunction

  function automatic void get_changes(output change_t found[$]);
    found.delete();
    for (int index = 0; index < crw_ram_changes(); index++) begin
      int ram;
      int row;
      int bit_index;
      change_t entry;
      crw_ram_change(index, ram, row, bit_index);
      entry.ram       = int'(ram);
      entry.row       = int'(row);
      entry.bit_index = int'(bit_index);
      found.push_back(entry);
    end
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
  // Census of flips by array kind and slice, and by array
  // ===========================================================================

  localparam int EventFlip = 0;
  localparam int EventReread = 1;
  localparam int EventSkip = 2;

  function automatic void count_flip(int unsigned ram, string kind, int slice);
    crw_ram_flipped(int'(ram));
    crw_ram_count_event(EventFlip, kind, slice);
  endfunction

  // A planted flip counts for its array but not in the random census
  function automatic void count_planted(int unsigned ram);
    crw_ram_flipped(int'(ram));
  endfunction

  function automatic void count_reread(string kind, int slice);
    crw_ram_count_event(EventReread, kind, slice);
  endfunction

  function automatic void count_skip(string kind, int slice);
    crw_ram_count_event(EventSkip, kind, slice);
  endfunction

  function automatic int unsigned flips_of(string kind, int slice);
    return int'(crw_ram_events(EventFlip, kind, slice));
  endfunction

  function automatic int unsigned rereads_of(string kind, int slice);
    return int'(crw_ram_events(EventReread, kind, slice));
  endfunction

  function automatic int unsigned skipped_of(string kind, int slice);
    return int'(crw_ram_events(EventSkip, kind, slice));
  endfunction

  function automatic int unsigned kind_flips(string kind);
    return int'(crw_ram_kind_events(EventFlip, kind));
  endfunction

  // Random and planted flips of every model
  function automatic int unsigned flip_total();
    int unsigned total;
    total = 0;
    for (int index = 0; index < crw_ram_count(); index++) total += int'(crw_ram_flips(index));
    return total;
  endfunction

  // Flips by array, with the slice index of the path replaced by [*] so that
  // the eight copies of an array add up
  function automatic void flips_by_array(output int unsigned counts[string]);
    counts.delete();
    for (int index = 0; index < crw_ram_count(); index++) begin
      string path;
      string array;
      if (crw_ram_flips(index) == 0) continue;
      path  = crw_ram_path(index);
      array = "";
      for (int at = 0; at < path.len(); at++) begin
        if (path[at] == "[" && at > 6 && path.substr(at - 7, at - 1) == "g_slice") begin
          array = {array, "[*]"};
          while (at < path.len() && path[at] != "]") at++;
        end else begin
          array = {array, string'(path[at])};
        end
      end
      if (counts.exists(array)) counts[array] += int'(crw_ram_flips(index));
      else counts[array] = int'(crw_ram_flips(index));
    end
  endfunction

  // ===========================================================================
  // Log of reads of rows that hold a flip
  // ===========================================================================

  // A model notes every read of a row that holds a flip not yet overwritten,
  // with the number of such bits after the read and whether the read made a
  // random flip. The note is taken at the rising edge of the read, so a
  // testbench that drains the log every cycle knows the read cycle.
  typedef struct {
    int unsigned ram;
    int unsigned row;
    int unsigned bits;
    bit          fresh;
  } read_note_t;

  function automatic void set_read_log(bit value);
    crw_ram_set_read_log(int'(value));
  endfunction

  function automatic void note_read(int unsigned ram, int unsigned row, int unsigned bits,
                                    bit fresh);
    crw_ram_note_read(int'(ram), int'(row), int'(bits), int'(fresh));
  endfunction

  function automatic void take_reads(output read_note_t found[$]);
    found.delete();
    for (int index = 0; index < crw_ram_reads(); index++) begin
      int ram;
      int row;
      int bits;
      int fresh;
      read_note_t entry;
      crw_ram_read(index, ram, row, bits, fresh);
      entry.ram   = int'(ram);
      entry.row   = int'(row);
      entry.bits  = int'(bits);
      entry.fresh = fresh != 0;
      found.push_back(entry);
    end
    crw_ram_clear_reads();
  endfunction

endpackage
