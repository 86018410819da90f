// =============================================================================
// tb_trk_starve.svh : Directed case for the starved issue candidate
// =============================================================================

  // Core 1's read of line A arrives while its set is busy. It is picked in its
  // link cycle, is dropped as the candidate because its set is busy, and is
  // marked starved. The set then frees in a cycle that the pipe takes a pass,
  // and core 2's read of line B of the same set arrives in that cycle and
  // could pass speculatively. A starved entry is offered as soon as its set
  // is free, so the first pass to the set must be A's, in that cycle. Round 0
  // sends A's read in a cycle that the pipe takes a pass, round 1 in one that
  // it does not, so that either phase of a candidate that comes and goes is
  // met.
  typedef struct {
    dbid_t      trk;
    line_addr_t line;
    int         period;
  } starve_pass_t;

  bit starve_on = 1'b0;
  bit starve_busy = 1'b0;
  llc_set_t starve_set = '0;
  starve_pass_t starve_passes[$];

  // Called at every edge of the directed case. A pass seen at this edge was
  // offered in the period before it, and keeps its set busy for four periods.
  task automatic starve_drive();
    logic     [1:0] valid;
    llc_set_t       sets  [2];
    if (!starve_on || !rst_n) return;
    if (rej_valid) fail($sformatf("read of src %0d txn %0d rejected", rej.src, rej.txn));
    if (iss_valid) begin
      starve_passes.push_back('{trk: iss.trk, line: line_of(iss.req.addr), period: cyc - 1});
    end
    valid   = {1'b0, starve_busy};
    sets[0] = starve_set;
    sets[1] = '0;
    foreach (starve_passes[k]) begin
      if (starve_passes[k].period >= cyc - 4) begin
        valid[1] = 1'b1;
        sets[1]  = llc_set_t'(set_of_line(starve_passes[k].line));
      end
    end
    busy_valid  <= valid;
    busy_set[0] <= sets[0];
    busy_set[1] <= sets[1];
  endtask

  // Step to the negative edge before a period that the pipe takes a pass in,
  // or before one that it does not
  task automatic starve_align(bit issue);
    while (!even_q != issue) @(negedge clk);
  endtask

  function automatic int starve_first(llc_set_t set, int from, output line_addr_t line);
    foreach (starve_passes[k]) begin
      if (starve_passes[k].period >= from && set_of_line(
              starve_passes[k].line
          ) == int'(set[SetW-1:0])) begin
        line = starve_passes[k].line;
        return starve_passes[k].period;
      end
    end
    line = '0;
    return -1;
  endfunction

  task automatic starve_request(node_id_t src, txn_id_t txn, line_addr_t line);
    stage_req_valid = 1'b1;
    stage_req       = '0;
    stage_req.op    = ReqReadShared;
    stage_req.src   = src;
    stage_req.txn   = txn;
    stage_req.addr  = addr_t'({line, LineOffWidth'(0)});
    @(negedge clk);
    stage_req_valid = 1'b0;
    stage_req       = '0;
  endtask

  task automatic starved_hold();
    localparam node_id_t Starved = node_id_t'(1);
    localparam node_id_t Later = node_id_t'(2);
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t first_line;
    int         free_at;
    int         first_at;
    int         passes_b;

    directed = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    pipe_on   = 1'b1;
    starve_on = 1'b1;
    repeat (2) @(negedge clk);

    for (int round = 0; round < 2; round++) begin
      line_a           = line_addr_t'({$urandom, $urandom});
      line_a[SetW-1:0] = SetW'(5 + 7 * round);
      line_b           = line_addr_t'({$urandom, $urandom});
      line_b[SetW-1:0] = line_a[SetW-1:0];

      // A's read is stored behind the busy set
      starve_set       = llc_set_t'(line_a[SetW-1:0]);
      starve_busy      = 1'b1;
      @(negedge clk);
      starve_align(round == 0);
      starve_request(Starved, txn_id_t'(3 + round), line_a);
      repeat (9) @(negedge clk);
      if (starve_first(starve_set, 0, first_line) >= 0) begin
        fail($sformatf("round %0d: a pass to set %0d issued while it was busy", round, starve_set));
      end

      // the set frees in a period that takes a pass, as B's read arrives
      starve_align(1'b1);
      free_at     = cyc;
      starve_busy = 1'b0;
      starve_request(Later, txn_id_t'(7 + round), line_b);
      repeat (12) @(negedge clk);
      first_at = starve_first(starve_set, free_at, first_line);
      if (first_at < 0) begin
        fail($sformatf(
             "round %0d: no pass to set %0d in the 12 cycles after it freed at %0d",
             round,
             starve_set,
             free_at
             ));
      end else if (first_line != line_a || first_at != free_at) begin
        fail($sformatf(
             {
               "round %0d: the first pass to set %0d after it freed in period %0d ",
               "was line %s's in period %0d, not the starved read of line A's in ",
               "period %0d"
             },
             round,
             starve_set,
             free_at,
             (first_line == line_a) ? "A" : "B",
             first_at,
             free_at
             ));
      end

      // B follows once A's pass leaves the set
      passes_b = 0;
      for (int step = 0; step < 40 && passes_b == 0; step++) begin
        foreach (starve_passes[k]) if (starve_passes[k].line == line_b) passes_b++;
        @(negedge clk);
      end
      if (passes_b == 0) fail($sformatf("round %0d: read of line B never issued", round));
      $display("starved_hold: round %0d set %0d freed in period %0d, A passed in period %0d", round,
               starve_set, free_at, first_at);
      repeat (8) @(negedge clk);
      send_ack(Starved, txn_id_t'(3 + round), line_a);
      send_ack(Later, txn_id_t'(7 + round), line_b);
      repeat (20) @(negedge clk);
      starve_passes.delete();
    end

    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    $display("TEST PASSED %s after %0d cycles", test, cyc);
    $finish;
  endtask
