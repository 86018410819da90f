// =============================================================================
// crw_tb_util.svh : Testbench random source, knobs and helpers
// =============================================================================

// =============================================================================
// Random source
// =============================================================================

// Each component owns one generator seeded from the test seed, so that the
// stream of one component does not shift when another changes.
class crw_rng;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
    void'(next64());
  endfunction

  function longint unsigned next64();
    longint unsigned mixed;
    state += 64'h9E3779B97F4A7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58476D1CE4E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D049BB133111EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next64() % longint'(limit));
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  // Chance in percent
  function bit percent(int unsigned pct);
    return below(100) < pct;
  endfunction

  // Chance in parts per 10,000
  function bit per10k(int unsigned rate);
    return below(10000) < rate;
  endfunction

  function crw_pkg::line_t line_value();
    crw_pkg::line_t value;
    for (int word = 0; word < crw_pkg::WordsPerLine; word++) begin
      value[word*64+:64] = next64();
    end
    return value;
  endfunction
endclass

// =============================================================================
// Line helpers
// =============================================================================

function automatic longint unsigned crw_mix64(longint unsigned value);
  longint unsigned mixed;
  mixed = value + 64'h9E3779B97F4A7C15;
  mixed = (mixed ^ (mixed >> 30)) * 64'hBF58476D1CE4E5B9;
  mixed = (mixed ^ (mixed >> 27)) * 64'h94D049BB133111EB;
  return mixed ^ (mixed >> 31);
endfunction

// Memory contents of a line that was never written
function automatic crw_pkg::line_t crw_pattern(crw_pkg::line_addr_t line, longint unsigned seed);
  crw_pkg::line_t value;
  for (int word = 0; word < crw_pkg::WordsPerLine; word++) begin
    value[word*64+:64] = crw_mix64(seed ^ (longint'(line) << 3) ^ longint'(word));
  end
  return value;
endfunction

function automatic longint unsigned crw_digest(crw_pkg::line_t value);
  longint unsigned hash;
  hash = 64'hcbf29ce484222325;
  for (int word = 0; word < crw_pkg::WordsPerLine; word++) begin
    hash = crw_mix64(hash ^ value[word*64+:64]);
  end
  return hash;
endfunction

function automatic crw_pkg::addr_t crw_line_addr(crw_pkg::line_addr_t line);
  return {line, 6'b0};
endfunction

function automatic int unsigned crw_slice_of(crw_pkg::line_addr_t line);
  return int'(crw_pkg::slice_hash(crw_line_addr(line)));
endfunction

function automatic string crw_state_name(crw_pkg::moesi_e state);
  case (state)
    crw_pkg::StI: return "I";
    crw_pkg::StS: return "S";
    crw_pkg::StE: return "E";
    crw_pkg::StO: return "O";
    crw_pkg::StM: return "M";
    default:      return "?";
  endcase
endfunction

function automatic bit crw_is_owner(crw_pkg::moesi_e state);
  return state inside {crw_pkg::StM, crw_pkg::StO, crw_pkg::StE};
endfunction

function automatic bit crw_is_unique(crw_pkg::moesi_e state);
  return state inside {crw_pkg::StM, crw_pkg::StE};
endfunction

function automatic bit crw_is_dirty(crw_pkg::moesi_e state);
  return state inside {crw_pkg::StM, crw_pkg::StO};
endfunction

// =============================================================================
// Knobs
// =============================================================================

class crw_tb_cfg;
  string           test               = "";
  int unsigned     seed               = 1;
  longint unsigned pattern_seed       = 64'h00C0_FFEE_5EED_0001;
  longint unsigned watchdog           = 400000;
  int unsigned     hang_cycles        = 20000;
  bit              verbose            = 0;
  bit              check_apb_reset    = 0;

  // core models
  int unsigned     core_bp            = 0;
  int unsigned     snp_depth          = 2;
  int unsigned     rsp_depth          = 2;
  int unsigned     dat_depth          = 4;
  int unsigned     snp_delay_min      = 0;
  int unsigned     snp_delay_max      = 0;
  int unsigned     ack_delay_max      = 0;
  int unsigned     wdata_delay        = 0;
  int unsigned     max_outstanding    = 16;
  int unsigned     cache_lines        = 48;
  int unsigned     silent_drop_pct    = 50;
  int unsigned     swmr_grace         = 0;

  // memory models
  int unsigned     mem_latency        = 48;
  int unsigned     mem_wr_latency     = 48;
  int unsigned     mem_latency_max    = 0;
  int unsigned     mem_wr_latency_max = 0;
  int unsigned     mem_bp             = 0;
  int unsigned     mem_rd_err         = 0;
  int unsigned     mem_wr_err         = 0;
  int unsigned     mem_rd_poison      = 0;
  bit              mem_reorder        = 1;
  bit              mem_interleave     = 0;

  // random traffic
  longint unsigned cycles             = 20000;
  int unsigned     issue_pct          = 30;
  int unsigned     store_pct          = 40;
  int unsigned     atomic_pct         = 0;
  int unsigned     lines_per_core     = 40;
  int unsigned     set_spread         = 0;
  int unsigned     sf_spread          = 0;
  bit              init_random        = 0;
  int unsigned     resets             = 0;
  int unsigned     stream_cores       = 4;
  int unsigned     stream_depth       = 8;

  // home depths the port model checks against
  int unsigned     home_req_depth     = crw_pkg::CrwCfgFull.XbarReqDepth;
  int unsigned     home_rsp_depth     = crw_pkg::CrwCfgFull.XbarRspDepth;
  int unsigned     home_dat_depth     = crw_pkg::CrwCfgFull.XbarDatDepth;

  function new();
    int unsigned value;
    longint unsigned long_value;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("watchdog=%d", long_value)) watchdog = long_value;
    if ($value$plusargs("cycles=%d", long_value)) cycles = long_value;
    if ($value$plusargs("hang_cycles=%d", value)) hang_cycles = value;
    if ($test$plusargs("verbose")) verbose = 1;
    if ($value$plusargs("core_bp=%d", value)) core_bp = value;
    if ($value$plusargs("snp_depth=%d", value)) snp_depth = value;
    if ($value$plusargs("rsp_depth=%d", value)) rsp_depth = value;
    if ($value$plusargs("dat_depth=%d", value)) dat_depth = value;
    if ($value$plusargs("snp_delay_min=%d", value)) snp_delay_min = value;
    if ($value$plusargs("snp_delay_max=%d", value)) snp_delay_max = value;
    if ($value$plusargs("ack_delay_max=%d", value)) ack_delay_max = value;
    if ($value$plusargs("wdata_delay=%d", value)) wdata_delay = value;
    if ($value$plusargs("max_outstanding=%d", value)) max_outstanding = value;
    if ($value$plusargs("cache_lines=%d", value)) cache_lines = value;
    if ($value$plusargs("silent_drop_pct=%d", value)) silent_drop_pct = value;
    if ($value$plusargs("swmr_grace=%d", value)) swmr_grace = value;
    if ($value$plusargs("mem_latency=%d", value)) mem_latency = value;
    if ($value$plusargs("mem_wr_latency=%d", value)) mem_wr_latency = value;
    if ($value$plusargs("mem_latency_max=%d", value)) mem_latency_max = value;
    if ($value$plusargs("mem_wr_latency_max=%d", value)) mem_wr_latency_max = value;
    if ($value$plusargs("mem_bp=%d", value)) mem_bp = value;
    if ($value$plusargs("mem_rd_err=%d", value)) mem_rd_err = value;
    if ($value$plusargs("mem_wr_err=%d", value)) mem_wr_err = value;
    if ($value$plusargs("mem_rd_poison=%d", value)) mem_rd_poison = value;
    if ($value$plusargs("mem_reorder=%d", value)) mem_reorder = value[0];
    if ($value$plusargs("mem_interleave=%d", value)) mem_interleave = value[0];
    if ($value$plusargs("issue_pct=%d", value)) issue_pct = value;
    if ($value$plusargs("store_pct=%d", value)) store_pct = value;
    if ($value$plusargs("atomic_pct=%d", value)) atomic_pct = value;
    if ($value$plusargs("lines_per_core=%d", value)) lines_per_core = value;
    if ($value$plusargs("set_spread=%d", value)) set_spread = value;
    if ($value$plusargs("sf_spread=%d", value)) sf_spread = value;
    if ($value$plusargs("init_random=%d", value)) init_random = value[0];
    if ($value$plusargs("resets=%d", value)) resets = value;
    if ($value$plusargs("stream_cores=%d", value)) stream_cores = value;
    if ($value$plusargs("stream_depth=%d", value)) stream_depth = value;
    if (snp_delay_max < snp_delay_min) snp_delay_max = snp_delay_min;
  endfunction

  // Seed of one component
  function longint unsigned stream(string name, int unsigned index);
    longint unsigned hash;
    hash = 64'hcbf29ce484222325 ^ longint'(seed);
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h100000001b3;
    end
    return crw_mix64(hash ^ (longint'(index) << 32));
  endfunction
endclass
