// =============================================================================
// tb_trk_park.svh : Directed case for filter victims parked on stalled reads
// =============================================================================

  // Core 1's reads of lines A0 to A(V) pass and keep waiting, because core 1
  // holds back its CompAcks. The even lines wait in a CompAck-wait entry, the
  // odd lines also wait for their delivery in their tracker. A read of
  // another line of each set evicts the filter entry of A, and that victim
  // must park on the read of A and free its tracker, so that V + 1 victims
  // fit in V trackers. An eviction of line D, which has no passed read, must
  // then issue its victim pass at once. Core 3's read of A0 queues behind
  // core 1's (its speculative pass is killed). Once core 1's reads end, each line's victim pass must issue
  // with the recorded fields, and core 3's read of A0 only after it.
  typedef struct {
    int         cyc;
    dbid_t      trk;
    line_addr_t line;
    logic       victim;
    logic       spec;
    core_vec_t  targets;
    sf_own_e    own;
    core_idx_t  owner;
  } park_pass_t;

  localparam int ParkLines = Cfg.TrkVic + 1;

  bit         park_on = 1'b0;
  park_pass_t park_passes[$];

  always @(posedge clk) begin
    if (park_on && rst_n && iss_valid) begin
      park_passes.push_back('{cyc: cyc, trk: iss.trk, line: line_of(iss.req.addr),
                              victim: iss.victim, spec: iss.spec, targets: iss.targets,
                              own: iss.vic_own,
                              owner: iss.vic_owner});
    end
  end

  function automatic int park_first(line_addr_t line, bit victim, int from);
    foreach (park_passes[k]) begin
      if (park_passes[k].line == line && park_passes[k].victim == victim &&
          !park_passes[k].spec && park_passes[k].cyc >= from)
        return k;
    end
    return -1;
  endfunction

  // A read of evict_line whose pass hands the filter entry of victim_line to
  // the free victim tracker
  task automatic park_evict(node_id_t src, txn_id_t txn, line_addr_t evict_line,
                            line_addr_t victim_line, core_vec_t targets, sf_own_e own,
                            core_idx_t owner);
    pass_res_t result;
    bit        found;
    if (!vic_free) fail($sformatf("no victim tracker free for the eviction of line %h", victim_line));
    result                  = '0;
    result.vic_alloc        = 1'b1;
    result.vic_trk          = vic_trk;
    script_line[evict_line] = result;
    vic_addr                <= addr_t'({victim_line, LineOffWidth'(0)});
    vic_targets             <= targets;
    vic_own                 <= own;
    vic_owner               <= owner;
    send_read(src, txn, evict_line);
    wait_passes(evict_line, 1, 40, found);
    if (!found) fail($sformatf("the read of line %h was never issued", evict_line));
  endtask

  task automatic park_wait_free(int line_index);
    for (int step = 0; step < 16 && !vic_free; step++) @(negedge clk);
    if (!vic_free) begin
      fail($sformatf({"every victim tracker is still held after the eviction of line A%0d, ",
                      "waiting for the CompAck of a read that core 1 holds back"}, line_index));
    end
  endtask

  task automatic park_check_victim(line_addr_t line, string name, core_vec_t targets,
                                   sf_own_e own, core_idx_t owner, int from, output int at);
    int index = -1;
    for (int step = 0; step < 40 && index < 0; step++) begin
      @(negedge clk);
      index = park_first(line, 1'b1, from);
    end
    if (index < 0) fail($sformatf("no victim pass of line %s within 40 cycles", name));
    if (park_passes[index].targets != targets || park_passes[index].own != own ||
        park_passes[index].owner != owner) begin
      fail($sformatf("victim pass of line %s carries %h %s %0d, evicted with %h %s %0d", name,
                     park_passes[index].targets, park_passes[index].own.name(),
                     park_passes[index].owner, targets, own.name(), owner));
    end
    at = park_passes[index].cyc;
  endtask

  task automatic victim_parked();
    localparam node_id_t Stalled = node_id_t'(1);
    localparam node_id_t Evictor = node_id_t'(2);
    localparam node_id_t Later = node_id_t'(3);
    line_addr_t lines_a    [ParkLines];
    line_addr_t lines_b    [ParkLines];
    core_vec_t  targets    [ParkLines];
    sf_own_e    owns       [ParkLines];
    core_idx_t  owners     [ParkLines];
    line_addr_t line_c;
    line_addr_t line_d;
    pass_res_t  result;
    bit         found;
    int         stall_from;
    int         at;
    int         victim_at;
    int         later;

    for (int j = 0; j < ParkLines; j++) begin
      lines_a[j] = directed_line(4 + 2 * j);
      lines_b[j] = directed_line(4 + 2 * j);
      targets[j] = core_vec_t'(16'h0022 | (16'h0100 << j));
      owns[j]    = (j % 2 == 0) ? SfOwnNone : SfOwnOwned;
      owners[j]  = core_idx_t'(j % 2 == 0 ? 0 : 5);
    end
    line_c = directed_line(20);
    line_d = directed_line(20);

    directed_start();
    park_on = 1'b1;

    // core 1's reads pass and wait, the odd ones for their delivery as well
    for (int j = 0; j < ParkLines; j++) begin
      if (j % 2 == 1) begin
        result                 = '0;
        result.exp_ack         = 1'b1;
        result.exp_dlv         = 1'b1;
        result.grant           = StS;
        script_line[lines_a[j]] = result;
      end
      send_read(Stalled, txn_id_t'(10 + j), lines_a[j]);
      wait_passes(lines_a[j], 1, 40, found);
      if (!found) fail($sformatf("core 1's read of line A%0d was never issued", j));
      if (j % 2 == 1) script_line.delete(lines_a[j]);
    end

    // each eviction of A parks on core 1's read and frees its tracker
    stall_from = cyc;
    for (int j = 0; j < ParkLines; j++) begin
      repeat (8) @(negedge clk);
      park_evict(Evictor, txn_id_t'(20 + j), lines_b[j], lines_a[j], targets[j], owns[j],
                 owners[j]);
      park_wait_free(j);
    end

    // a victim of a line with no passed read issues at once
    repeat (8) @(negedge clk);
    script_line[line_d] = '0;
    park_evict(Evictor, txn_id_t'(30), line_c, line_d, core_vec_t'(16'h0081), SfOwnUnique,
               core_idx_t'(7));
    park_check_victim(line_d, "D", core_vec_t'(16'h0081), SfOwnUnique, core_idx_t'(7), stall_from,
                      at);

    // core 3's read of A0 queues behind core 1's, and nothing of A passes
    for (int j = 0; j < ParkLines; j++) script_line[lines_a[j]] = '0;
    send_read(Later, txn_id_t'(40), lines_a[0]);
    repeat (60) @(negedge clk);
    for (int j = 0; j < ParkLines; j++) begin
      foreach (park_passes[k]) begin
        if (park_passes[k].line == lines_a[j] && !park_passes[k].spec &&
            park_passes[k].cyc >= stall_from)
          fail($sformatf("a pass of line A%0d issued while core 1's read of it was live", j));
      end
    end

    // the odd reads are delivered, still wait for their CompAck, and hold
    for (int j = 1; j < ParkLines; j += 2) begin
      @(negedge clk);
      dlv_valid = 1'b1;
      dlv_trk   = hold_of_line[lines_a[j]];
      @(negedge clk);
      dlv_valid = 1'b0;
      dlv_trk   = '0;
    end
    repeat (30) @(negedge clk);
    for (int j = 0; j < ParkLines; j++) begin
      if (park_first(lines_a[j], 1'b1, stall_from) >= 0)
        fail($sformatf("victim pass of line A%0d issued before core 1's CompAck", j));
    end

    // each CompAck brings the victim pass of its line, ahead of core 3's read
    for (int j = ParkLines - 1; j >= 0; j--) begin
      at = cyc;
      send_ack(Stalled, txn_id_t'(10 + j), lines_a[j]);
      park_check_victim(lines_a[j], $sformatf("A%0d", j), targets[j], owns[j], owners[j], at,
                        victim_at);
      if (j == 0) begin
        for (int step = 0; step < 40 && park_first(lines_a[0], 1'b0, at) < 0; step++)
          @(negedge clk);
        later = park_first(lines_a[0], 1'b0, at);
        if (later < 0) fail("core 3's read of line A0 never issued after the victim pass");
        if (park_passes[later].cyc <= victim_at + 4) begin
          fail($sformatf("core 3's read of line A0 issued at %0d, before the victim pass of %0d ended",
                         park_passes[later].cyc, victim_at));
        end
      end
      $display("victim_parked: line A%0d victim pass at %0d, %0d cycles after its CompAck", j,
               victim_at, victim_at - at);
    end
    directed_end();
  endtask
