// =============================================================================
// crw_scoreboard.svh : Error log, completion counts and port statistics
// =============================================================================

class crw_scoreboard;
  crw_tb_cfg       cfg;
  crw_ref_model    ref_model;
  crw_coverage     cov;
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     max_errors                                    = 10;
  string           first_error;

  // traffic counts
  longint unsigned lines_to_core    [ MaxCores];
  longint unsigned lines_from_slice [MaxSlices];
  longint unsigned requests_sent;
  longint unsigned completions;
  longint unsigned retries_seen     [MaxSlices] [NumRetryPools];
  longint unsigned grants_seen      [MaxSlices] [NumRetryPools];
  longint unsigned rsp_seen         [        8];
  longint unsigned comp_seen        [       16];
  longint unsigned dbid_seen        [       16];
  int unsigned     worst_grant_wait;
  longint unsigned last_progress;

  function new(crw_tb_cfg cfg, crw_ref_model ref_model);
    this.cfg = cfg;
    this.ref_model = ref_model;
    cov = new();
  endfunction

  function void fail(string who, string message);
    errors++;
    if (errors == 1) first_error = $sformatf("%s: %s", who, message);
    $display("[%0d] ERROR %s: %s", cycle, who, message);
    if (errors >= max_errors) begin
      if (ram_flips() > 0) begin
        int unsigned by_array[string];
        crw_ram_fault_pkg::flips_by_array(by_array);
        $display("[%0d] RAM models injected %0d bit flips", cycle, ram_flips());
        foreach (by_array[kind]) $display("  %0d in %s", by_array[kind], kind);
      end
      $display("TEST FAILED %s (%0d errors, stopped early; first: %s)", cfg.test, errors,
               first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function void check(bit condition, string who, string message);
    if (!condition) fail(who, message);
  endfunction

  function void note(string who, string message);
    if (cfg.verbose) $display("[%0d] %s: %s", cycle, who, message);
  endfunction

  function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  function void tick();
    string problem;
    problem = ref_model.tick(cycle);
    if (problem != "") fail("swmr", problem);
  endfunction

  function longint unsigned lines_total();
    longint unsigned total;
    total = 0;
    for (int core = 0; core < MaxCores; core++) total += lines_to_core[core];
    return total;
  endfunction
endclass
