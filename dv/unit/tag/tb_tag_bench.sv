// =============================================================================
// tb_tag_bench.sv : crw_tag and crw_mnt against a reference model
// =============================================================================

module tb_tag_bench
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgSmall
) (
    input  logic  clk,
    input  logic  start_i,
    input  int    passes_i,
    input  int    flip_pct_i,
    input  int    resets_i,
    output logic  done_o,
    output int    errors_o,
    output string name_o
);

  // ===========================================================================
  // Geometry and row layout
  // ===========================================================================

  localparam int Sets = Cfg.LlcSets;
  // The reset walk also covers the filter sets
  localparam int WalkSets = (Cfg.SfSets > Cfg.LlcSets) ? Cfg.SfSets : Cfg.LlcSets;
  localparam int Ways = Cfg.LlcWays;
  localparam int SetWidth = $clog2(Sets);
  localparam int TagWidth = AddrWidth - LineOffWidth - SetWidth;
  localparam int EccData = TagWidth + 2;
  localparam int CheckWidth = crw_ecc_pkg::secded_check_bits(EccData);
  localparam int CodeWidth = EccData + CheckWidth;
  localparam int EntryWidth = CodeWidth + 6;
  localparam int OffShadowPar = CodeWidth;
  localparam int OffShadow = CodeWidth + 1;
  localparam int OffReplFirst = CodeWidth + 2;
  localparam int HotSets = 4;
  localparam int PoolTags = Ways + Ways / 2;
  localparam int Sevs = 3;

  // ERR_SYND of a lost-error event (section 8.2)
  localparam logic [7:0] SyndLost = 8'h80;

  typedef logic [TagWidth-1:0] tag_t;

  typedef struct {
    tag_t     tag;
    bit       valid;
    bit       dirty;
    bit [1:0] rrpv;
    bit       hint;
  } entry_t;

  // Bits flipped in one way before a read
  typedef struct {
    int code[$];
    int repl;
    int shadow;
  } way_flips_t;

  typedef struct {
    err_sev_e sev;
    int       set;
    int       way;
    bit       tag_kind;
    bit       addr_valid;
    bit       addr_known;
    addr_t    addr;
    int       record;
  } event_t;

  // Errors of one record, by counter and interrupt bit
  typedef struct {
    int cycle;
    int ce;
    int ue;
    bit contained;
    bit uncontained;
    bit lost;
  } record_info_t;

  typedef struct {
    int            cycle;
    addr_t         addr;
    int            set;
    tag_t          tag;
    int            part;
    bit [Ways-1:0] mask;
    bit [Ways-1:0] lock;
    int            flip_set;
    // at P3
    bit            hit;
    int            hit_way;
    bit [Ways-1:0] cand;
    int            vic_way;
    bit            vic_valid;
    bit            vic_line_valid;
    int            age;
  } pass_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic         rst_n;
  logic         init_valid;
  logic         init_tag_valid;
  sf_set_t      init_set;
  logic         init_done;
  logic         lkp_valid;
  addr_t        lkp_addr;
  part_id_t     lkp_part;
  part_cfg_t    part_cfg          [NumPartsMax];
  llc_way_vec_t lk_mask;
  logic         p3_hit;
  llc_way_t     p3_hit_way;
  logic         p3_hit_dirty;
  logic         p3_hit_locked;
  logic         p3_ue;
  logic         p3_ue_dirty;
  logic         p4_vic_valid;
  llc_way_t     p4_vic_way;
  logic         p4_vic_line_valid;
  logic         p4_vic_dirty;
  addr_t        p4_vic_addr;
  logic         upd_valid;
  tag_upd_t     upd;
  logic         err_valid;
  err_evt_t     err;
  err_lost_t    err_lost;

  crw_mnt #(
      .Cfg(Cfg)
  ) u_mnt (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid_o    (init_valid),
      .init_tag_valid_o(init_tag_valid),
      .init_set_o      (init_set),
      .init_done_o     (init_done),
      .slice_id_i      ('0),
      .ras_ctl_i       ('0),
      .req_valid_o     (),
      .req_o           (),
      .req_ready_i     (1'b0),
      .live_i          (1'b0),
      .busy_o          (),
      .done_o          ()
  );

  crw_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid_i       (init_tag_valid),
      .init_set_i         (llc_set_t'(init_set)),
      .lkp_valid_i        (lkp_valid),
      .lkp_addr_i         (lkp_addr),
      .lkp_part_i         (lkp_part),
      .lkp_way_valid_i    (1'b0),
      .lkp_way_i          ('0),
      .lkp_flush_i        (1'b0),
      .part_cfg_i         (part_cfg),
      .lk_mask_i          (lk_mask),
      .p3_hit_o           (p3_hit),
      .p3_hit_way_o       (p3_hit_way),
      .p3_hit_dirty_o     (p3_hit_dirty),
      .p3_hit_locked_o    (p3_hit_locked),
      .p3_ue_o            (p3_ue),
      .p3_ue_dirty_o      (p3_ue_dirty),
      .p4_vic_valid_o     (p4_vic_valid),
      .p4_vic_way_o       (p4_vic_way),
      .p4_vic_line_valid_o(p4_vic_line_valid),
      .p4_vic_dirty_o     (p4_vic_dirty),
      .p4_vic_addr_o      (p4_vic_addr),
      .p4_more_o          (),
      .upd_valid_i        (upd_valid),
      .upd_i              (upd),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .err_lost_o         (err_lost)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  entry_t     model         [   Sets] [    Ways];
  tag_t       pool          [HotSets] [PoolTags];
  int         hot_set       [HotSets];
  way_flips_t pending       [int]     [    Ways];
  event_t     expected      [      $];
  pass_t      flight        [      $];
  int         cycle;
  int         issued;
  int         hits;
  int         installs;
  int         aged;
  int         locked_hits;
  int         no_cand;
  int         events_seen;
  int         ue_seen;
  int         ue_dirty_seen;
  int         flips_made;

  // Queue-full runs: records missing from the event stream and lost-error events, by severity
  bit         lost_allowed;
  int         flip_burst;
  int         min_lost;
  int         record_count;
  int         dropped       [   Sevs];
  int         lost_events   [   Sevs];
  err_evt_t   observed      [      $];
  int         align_steps;

  // Records and the counts that left past the queue, which must follow the
  // record's P3 within LostWait cycles
  localparam int LostWait = 2;
  record_info_t record_info[int];
  int           lost_ce;
  int           lost_ue;

  function automatic void fail(string message);
    errors_o++;
    $display("TEST FAILED %s: cycle %0d: %s", name_o, cycle, message);
    $error("%s", message);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        model[s][w] = '{tag: '0, valid: 0, dirty: 0, rrpv: 2'd3, hint: 0};
      end
    end
    pending.delete();
    expected.delete();
    flight.delete();
  endfunction

  function automatic int effective(entry_t entry);
    return (entry.hint && entry.rrpv != 0) ? int'(entry.rrpv) - 1 : int'(entry.rrpv);
  endfunction

  function automatic tag_t random_tag();
    return tag_t'({$urandom(), $urandom()});
  endfunction

  // Applies the flips waiting on a set to its model row and lists the
  // events, lowest way first, then tag code, replacement, shadow.
  function automatic void apply_flips(int set, output bit ue_any, output bit ue_dirty_any);
    ue_any       = 0;
    ue_dirty_any = 0;
    if (!pending.exists(set)) return;
    for (int w = 0; w < Ways; w++) begin
      way_flips_t flips;
      bit         ue;
      bit         shadow_read;
      bit         parity_read;
      flips = pending[set][w];
      ue = (flips.code.size() == 2);
      shadow_read = model[set][w].dirty ^ (flips.shadow == OffShadow);
      parity_read = model[set][w].dirty ^ (flips.shadow == OffShadowPar);
      // The tag of a way invalidated by a double-bit error is not modelled,
      // so a later single-bit error there is checked for ADDR_VALID only
      if (flips.code.size() == 1) begin
        expected.push_back('{sev: SevCorrected, set: set, way: w, tag_kind: 1, addr_valid: 1,
                           addr_known: model[set][w].valid,
                           addr: {model[set][w].tag, SetWidth'(set), LineOffWidth'(0)},
                           record: record_count});
      end else if (ue) begin
        bit dirty_possible = !(shadow_read == parity_read && !shadow_read);
        expected.push_back('{sev: dirty_possible ? SevUncontained : SevContained, set: set,
                           way: w, tag_kind: 1, addr_valid: 0, addr_known: 0, addr: '0,
                           record: record_count});
        ue_any = 1;
        ue_dirty_any |= dirty_possible;
        model[set][w].valid = 0;
        model[set][w].dirty = 0;
      end
      if (flips.repl >= 0) begin
        expected.push_back('{sev: SevCorrected, set: set, way: w, tag_kind: 0, addr_valid: 0,
                           addr_known: 0, addr: '0, record: record_count});
        model[set][w].rrpv = 2'd2;
        model[set][w].hint = 0;
      end
      if (flips.shadow >= 0 && !ue) begin
        expected.push_back('{sev: SevCorrected, set: set, way: w, tag_kind: 0, addr_valid: 0,
                           addr_known: 0, addr: '0, record: record_count});
      end
    end
    pending.delete(set);
    begin
      record_info_t info;
      info = '{cycle: cycle, ce: 0, ue: 0, contained: 0, uncontained: 0, lost: 0};
      foreach (expected[i]) begin
        if (expected[i].record != record_count) continue;
        if (expected[i].sev == SevCorrected) info.ce++;
        else info.ue++;
        info.contained |= (expected[i].sev == SevContained);
        info.uncontained |= (expected[i].sev == SevUncontained);
      end
      record_info[record_count] = info;
    end
    record_count++;
  endfunction

  // Counts past the queue belong to the newest record at P3 no later than
  // now, and must match its errors exactly
  function automatic void lost_count(err_lost_t seen);
    int record;
    int sev;
    record = -1;
    for (int r = record_count - 1; r >= 0 && record < 0; r--) begin
      if (record_info.exists(r) && record_info[r].cycle <= cycle) record = r;
    end
    if (!lost_allowed) fail("lost count in a run whose queue never fills");
    sev = seen.uncontained ? int'(SevUncontained) : (seen.contained ? int'(SevContained) :
        int'(SevCorrected));
    lost_events[sev]++;
    lost_ce += int'(seen.ce);
    lost_ue += int'(seen.ue);
    if (record < 0 || record_info[record].lost || cycle - record_info[record].cycle > LostWait) begin
      fail($sformatf(
           "lost count ce %0d ue %0d with no record at P3 in the last %0d cycles",
           seen.ce,
           seen.ue,
           LostWait
           ));
    end else if (int'(seen.ce) != record_info[record].ce ||
                 int'(seen.ue) != record_info[record].ue ||
                 seen.contained != record_info[record].contained ||
                 seen.uncontained != record_info[record].uncontained) begin
      fail($sformatf(
           "record %0d lost with ce %0d ue %0d contained %b uncontained %b, model %0d %0d %b %b",
           record,
           seen.ce,
           seen.ue,
           seen.contained,
           seen.uncontained,
           record_info[record].ce,
           record_info[record].ue,
           record_info[record].contained,
           record_info[record].uncontained
           ));
    end else begin
      record_info[record].lost = 1;
    end
  endfunction

  // The events seen must be exactly those of the records not lost, in order
  function automatic void check_kept();
    int seen_index;
    seen_index = 0;
    foreach (expected[i]) begin
      if (record_info.exists(expected[i].record) && record_info[expected[i].record].lost) continue;
      if (seen_index >= observed.size()) begin
        fail($sformatf("event of kept record %0d missing", expected[i].record));
        return;
      end
      if (event_differs(observed[seen_index], expected[i])) begin
        fail($sformatf(
             "event %0d set %0d way %0d differs from kept record %0d set %0d way %0d",
             seen_index,
             observed[seen_index].set,
             observed[seen_index].way,
             expected[i].record,
             expected[i].set,
             expected[i].way
             ));
        return;
      end
      seen_index++;
    end
    if (seen_index != observed.size()) begin
      fail($sformatf("%0d events seen beyond the kept records", observed.size() - seen_index));
    end
  endfunction

  function automatic bit event_differs(err_evt_t seen, event_t exp_event);
    return seen.src !== ErrSrcTag || seen.sev !== exp_event.sev ||
        int'(seen.set) != exp_event.set || int'(seen.way) != exp_event.way ||
        (exp_event.tag_kind && seen.syndrome == 0) ||
        (!exp_event.tag_kind && seen.syndrome != 0) ||
        seen.addr_valid !== exp_event.addr_valid ||
        (exp_event.addr_known && seen.addr !== exp_event.addr);
  endfunction

  // Finds the records that the queue had no room for: the events seen must be
  // the model's records in order with whole records left out. Records are kept
  // where they fit, and a failed choice is backtracked, so that a record whose
  // events look like its neighbour's is not taken for it. Returns 0 when no
  // such choice exists or the search runs past its step limit.
  function automatic bit align_records();
    int          first       [$];
    int          length      [$];
    int          worst       [$];
    bit          kept        [$];
    int          at          [$];
    bit          failed      [longint];
    int          records;
    int          record;
    int          seen_index;
    bit          fits;

    // Record boundaries in the model list
    foreach (expected[i]) begin
      if (i == 0 || expected[i].record != expected[i-1].record) begin
        first.push_back(i);
        length.push_back(0);
        worst.push_back(0);
      end
      length[length.size()-1]++;
      if (int'(expected[i].sev) > worst[worst.size()-1]) begin
        worst[worst.size()-1] = int'(expected[i].sev);
      end
    end
    records    = first.size();
    record     = 0;
    seen_index = 0;
    while (!(record == records && seen_index == observed.size())) begin
      align_steps++;
      if (align_steps > 10_000_000) return 0;
      fits = 0;
      if (record < records && !failed.exists({32'(record), 32'(seen_index)})) begin
        // Keep the record where its events come next
        fits = (seen_index + length[record] <= observed.size());
        for (int e = 0; fits && e < length[record]; e++) begin
          if (event_differs(observed[seen_index+e], expected[first[record]+e])) fits = 0;
        end
        if (fits) begin
          kept.push_back(1);
          at.push_back(seen_index);
          seen_index += length[record];
          record++;
        end else begin
          kept.push_back(0);
          at.push_back(seen_index);
          record++;
        end
      end else begin
        // Dead end: undo back to the last kept record and leave it out instead
        if (record < records) failed[{32'(record), 32'(seen_index)}] = 1;
        while (kept.size() != 0 && !kept[kept.size()-1]) begin
          record--;
          failed[{32'(record), 32'(at[at.size()-1])}] = 1;
          void'(kept.pop_back());
          void'(at.pop_back());
        end
        if (kept.size() == 0) return 0;
        record--;
        seen_index = at[at.size()-1];
        kept[kept.size()-1] = 0;
        record++;
      end
    end
    foreach (kept[i]) begin
      if (!kept[i]) dropped[worst[i]]++;
    end
    return 1;
  endfunction

  // Victim among candidates: invalid first, else largest effective RRPV
  function automatic void choose_victim(inout pass_t pass);
    int best_level = -1;
    pass.vic_valid = (pass.cand != 0);
    pass.vic_way = 0;
    pass.vic_line_valid = 0;
    pass.age = 0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (pass.cand[w] && !model[pass.set][w].valid) pass.vic_way = w;
    end
    if (pass.vic_valid && !(|(pass.cand & ~valid_vec(pass.set)))) begin
      for (int w = 0; w < Ways; w++) begin
        if (pass.cand[w] && effective(model[pass.set][w]) > best_level) begin
          best_level   = effective(model[pass.set][w]);
          pass.vic_way = w;
        end
      end
      pass.vic_line_valid = 1;
      pass.age = 3 - best_level;
    end
  endfunction

  function automatic bit [Ways-1:0] valid_vec(int set);
    bit [Ways-1:0] valid;
    for (int w = 0; w < Ways; w++) valid[w] = model[set][w].valid;
    return valid;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic bit set_busy(int set, int window);
    foreach (flight[i]) begin
      if (flight[i].set == set && cycle - flight[i].cycle <= window) return 1;
    end
    return 0;
  endfunction

  task automatic inject_flips();
    int added  [$];
    int set;
    int way;
    int choice;
    set = (($urandom_range(3) == 0) ? $urandom_range(Sets - 1) :
           hot_set[$urandom_range(HotSets-1)]);
    if (set_busy(set, 5)) return;
    way = $urandom_range(Ways - 1);
    if (!pending.exists(set)) begin
      for (int w = 0; w < Ways; w++) begin
        pending[set][w].code.delete();
        pending[set][w].repl   = -1;
        pending[set][w].shadow = -1;
      end
    end
    choice = $urandom_range(99);
    added.delete();
    if (choice < 45) begin
      if (pending[set][way].code.size() == 0) begin
        pending[set][way].code.push_back($urandom_range(CodeWidth - 1));
        added.push_back(pending[set][way].code[0]);
      end
    end else if (choice < 65) begin
      if (pending[set][way].code.size() == 0) begin
        int first = $urandom_range(CodeWidth - 1);
        int second = $urandom_range(CodeWidth - 2);
        if (second >= first) second++;
        pending[set][way].code.push_back(first);
        pending[set][way].code.push_back(second);
        added.push_back(first);
        added.push_back(second);
      end
    end else if (choice < 85) begin
      if (pending[set][way].repl < 0) begin
        pending[set][way].repl = OffReplFirst + $urandom_range(3);
        added.push_back(pending[set][way].repl);
      end
    end else begin
      if (pending[set][way].shadow < 0) begin
        pending[set][way].shadow = $urandom_range(1) ? OffShadow : OffShadowPar;
        added.push_back(pending[set][way].shadow);
      end
    end
    foreach (added[i]) begin
      u_tag.u_set.u_ram.gen_model.u_model.flip_bit(set, way * EntryWidth + added[i]);
      flips_made++;
    end
  endtask

  function automatic pass_t new_pass();
    pass_t pass;
    int    hot;
    pass.cycle = cycle;
    if ($urandom_range(3) != 0) begin
      hot = $urandom_range(HotSets - 1);
      pass.set = hot_set[hot];
      pass.tag = pool[hot][$urandom_range(PoolTags-1)];
    end else begin
      pass.set = $urandom_range(Sets - 1);
      pass.tag = ($urandom_range(1) != 0) ? pool[0][$urandom_range(PoolTags-1)] : random_tag();
    end
    pass.part = $urandom_range(NumPartsMax - 1);
    pass.mask = part_cfg[pass.part].way_mask[Ways-1:0];
    pass.lock = ($urandom_range(2) == 0) ? Ways'($urandom() & $urandom()) : '0;
    pass.addr = {pass.tag, SetWidth'(pass.set), LineOffWidth'($urandom())};
    return pass;
  endfunction

  task automatic randomize_partitions();
    for (int p = 0; p < NumPartsMax; p++) begin
      case ($urandom_range(
          19
      ))
        0, 1, 2, 3, 4, 5: part_cfg[p].way_mask = '1;
        6: part_cfg[p].way_mask = '0;
        default: part_cfg[p].way_mask = llc_way_vec_t'($urandom());
      endcase
      part_cfg[p].alloc = alloc_pol_e'($urandom_range(3));
    end
  endtask

  // ===========================================================================
  // Pipeline checks
  // ===========================================================================

  task automatic check_p3(inout pass_t pass);
    bit ue_any;
    bit ue_dirty_any;
    apply_flips(pass.flip_set, ue_any, ue_dirty_any);
    pass.hit     = 0;
    pass.hit_way = 0;
    for (int w = 0; w < Ways; w++) begin
      if (model[pass.set][w].valid && model[pass.set][w].tag == pass.tag) begin
        if (pass.hit) fail($sformatf("model holds set %0d tag %h twice", pass.set, pass.tag));
        pass.hit     = 1;
        pass.hit_way = w;
      end
    end
    lk_mask = llc_way_vec_t'(pass.lock);
    #1;
    if (p3_hit !== pass.hit)
      fail($sformatf("set %0d tag %h hit %b, model %b", pass.set, pass.tag, p3_hit, pass.hit));
    if (pass.hit) begin
      hits++;
      if (p3_hit_way !== llc_way_t'(pass.hit_way))
        fail($sformatf("hit way %0d, model %0d", p3_hit_way, pass.hit_way));
      if (p3_hit_dirty !== model[pass.set][pass.hit_way].dirty)
        fail($sformatf("hit dirty %b", p3_hit_dirty));
      if (p3_hit_locked !== pass.lock[pass.hit_way])
        fail($sformatf("hit locked %b, lock %b", p3_hit_locked, pass.lock));
      locked_hits += pass.lock[pass.hit_way];
    end
    if (p3_ue !== ue_any || p3_ue_dirty !== ue_dirty_any)
      fail($sformatf("ue %b ue_dirty %b, model %b %b", p3_ue, p3_ue_dirty, ue_any, ue_dirty_any));
    ue_seen += ue_any;
    ue_dirty_seen += ue_dirty_any;
    pass.cand = pass.mask & ~pass.lock;
    choose_victim(pass);
  endtask

  task automatic check_p4(inout pass_t pass);
    int       roll;
    int       way;
    bit [1:0] old_hint;
    if (p4_vic_valid !== pass.vic_valid)
      fail($sformatf("vic valid %b, model %b", p4_vic_valid, pass.vic_valid));
    if (pass.vic_valid) begin
      if (p4_vic_way !== llc_way_t'(pass.vic_way) || p4_vic_line_valid !== pass.vic_line_valid)
        fail($sformatf(
             "set %0d victim %0d line %b, model %0d line %b cand %b",
             pass.set,
             p4_vic_way,
             p4_vic_line_valid,
             pass.vic_way,
             pass.vic_line_valid,
             pass.cand
             ));
      if (pass.vic_line_valid) begin
        if (p4_vic_dirty !== model[pass.set][pass.vic_way].dirty)
          fail($sformatf("vic dirty %b", p4_vic_dirty));
        if (p4_vic_addr !== {model[pass.set][pass.vic_way].tag, SetWidth'(pass.set),
                             LineOffWidth'(0)})
          fail($sformatf("vic addr %h", p4_vic_addr));
      end
    end else begin
      no_cand++;
    end

    // Decision
    upd_valid = ($urandom_range(9) != 0);
    upd       = '0;
    upd.dirty = $urandom_range(1);
    upd.hint  = $urandom_range(1);
    roll      = $urandom_range(99);
    if (pass.hit && roll < 85) begin
      way = pass.hit_way;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: upd.op = TagTouch;
        4: upd.op = TagSetDirty;
        5: upd.op = TagClean;
        6: upd.op = TagInvalidate;
        7: upd.op = TagClearHint;
        default: upd.op = TagNone;
      endcase
    end else if (!pass.hit && pass.vic_valid && roll < 85) begin
      way    = pass.vic_way;
      upd.op = TagInstall;
      // Now and then fill another candidate to check the aging of the rest
      if ($urandom_range(9) == 0) begin
        do way = $urandom_range(Ways - 1); while (!pass.cand[way]);
      end
    end else begin
      way = $urandom_range(Ways - 1);
      case ($urandom_range(
          4
      ))
        0: upd.op = TagSetDirty;
        1: upd.op = TagClean;
        2: upd.op = TagInvalidate;
        3: upd.op = TagClearHint;
        default: upd.op = TagNone;
      endcase
    end
    upd.way = llc_way_t'(way);

    // Model row update, applied at once because the set is locked out
    // until this pass has written it.
    if (upd_valid) begin
      unique case (upd.op)
        TagTouch: begin
          model[pass.set][way].rrpv = 0;
          model[pass.set][way].hint |= upd.hint;
        end
        TagInstall: begin
          installs++;
          if (pass.age != 0) aged++;
          for (int w = 0; w < Ways; w++) begin
            if (w != way && pass.cand[w]) begin
              model[pass.set][w].rrpv = 2'((int'(model[pass.set][w].rrpv) + pass.age > 3) ? 3 :
                                           int'(model[pass.set][w].rrpv) + pass.age);
            end
          end
          model[pass.set][way] = '{
              tag: pass.tag,
              valid: 1,
              dirty: upd.dirty,
              rrpv: 2,
              hint: upd.hint
          };
        end
        TagSetDirty: model[pass.set][way].dirty = 1;
        TagClean: model[pass.set][way].dirty = 0;
        TagInvalidate: begin
          model[pass.set][way].valid = 0;
          model[pass.set][way].dirty = 0;
        end
        TagClearHint: model[pass.set][way].hint = 0;
        default: ;
      endcase
    end
  endtask

  // Events are compared in the order the model lists them
  always @(negedge clk) begin
    if (start_i && rst_n && (err_lost.ce != '0 || err_lost.ue != '0)) lost_count(err_lost);
    if (start_i && rst_n && err_valid) begin
      events_seen++;
      if (err.syndrome == SyndLost) begin
        fail($sformatf("lost-error event on the lane, sev %0d", err.sev));
      end else if (lost_allowed) begin
        observed.push_back(err);
      end else if (expected.size() == 0) begin
        fail($sformatf("unexpected event set %0d way %0d sev %s", err.set, err.way, err.sev.name()
             ));
      end else begin
        event_t exp_event;
        exp_event = expected.pop_front();
        if (event_differs(err, exp_event))
          fail($sformatf(
               "event set %0d way %0d sev %s syndrome %h address %b %h, model set %0d way %0d sev %s %s address %b %h",
               err.set,
               err.way,
               err.sev.name(),
               err.syndrome,
               err.addr_valid,
               err.addr,
               exp_event.set,
               exp_event.way,
               exp_event.sev.name(),
               exp_event.tag_kind ? "tag" : "state",
               exp_event.addr_valid,
               exp_event.addr
               ));
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_and_init();
    int walked = 0;
    rst_n     = 1'b0;
    lkp_valid = 1'b0;
    upd_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    while (!init_done) begin
      if (init_valid !== 1'b1 || int'(init_set) != walked ||
          init_tag_valid !== (walked < Sets)) begin
        fail($sformatf("init walk at %0d shows valid %b tag valid %b set %0d", walked, init_valid,
                       init_tag_valid, init_set));
      end
      walked++;
      @(negedge clk);
      cycle++;
      if (walked > WalkSets + 2) break;
    end
    if (walked != WalkSets) begin
      fail($sformatf("init walk took %0d cycles for %0d sets", walked, WalkSets));
    end
  endtask

  initial begin
    int reset_at[$];
    name_o        = (Ways == 16 && Sets == 2048) ? "full" : "small";
    done_o        = 0;
    errors_o      = 0;
    rst_n         = 1'b0;
    lkp_valid     = 1'b0;
    lkp_addr      = '0;
    lkp_part      = '0;
    lk_mask       = '0;
    upd_valid     = 1'b0;
    upd           = '0;
    cycle         = 0;
    issued        = 0;
    hits          = 0;
    installs      = 0;
    aged          = 0;
    locked_hits   = 0;
    no_cand       = 0;
    events_seen   = 0;
    ue_seen       = 0;
    ue_dirty_seen = 0;
    flips_made    = 0;
    record_count  = 0;
    lost_ce       = 0;
    lost_ue       = 0;
    lost_allowed  = $test$plusargs("lost_allowed");
    if (!$value$plusargs("flip_burst=%d", flip_burst)) flip_burst = 1;
    if (!$value$plusargs("min_lost=%d", min_lost)) min_lost = 0;
    for (int sev = 0; sev < Sevs; sev++) begin
      dropped[sev]     = 0;
      lost_events[sev] = 0;
    end
    for (int p = 0; p < NumPartsMax; p++) part_cfg[p] = PartCfgReset;
    wait (start_i);

    for (int h = 0; h < HotSets; h++) begin
      hot_set[h] = (h == 0) ? 0 : (h == 1) ? Sets - 1 : $urandom_range(Sets - 1);
      for (int t = 0; t < PoolTags; t++) pool[h][t] = random_tag();
    end
    for (int r = 0; r < resets_i; r++) reset_at.push_back($urandom_range(passes_i - 1));
    randomize_partitions();
    part_cfg[0].way_mask = '1;

    @(negedge clk);
    reset_and_init();

    // One pass may issue every other cycle
    while (issued < passes_i || flight.size() != 0) begin
      bit issue;
      lkp_valid = 1'b0;
      upd_valid = 1'b0;
      lk_mask   = llc_way_vec_t'(Ways'($urandom()));

      if (cycle % 2 == 0 && $urandom_range(99) < flip_pct_i) begin
        repeat (flip_burst) inject_flips();
      end

      foreach (flight[i]) begin
        pass_t pass;
        pass = flight[i];
        if (cycle - pass.cycle == 3) check_p3(pass);
        if (cycle - pass.cycle == 4) check_p4(pass);
        flight[i] = pass;
      end
      while (flight.size() != 0 && cycle - flight[0].cycle > 4) void'(flight.pop_front());

      // The partition registers change between lookups now and then
      if ($urandom_range(499) == 0) randomize_partitions();

      issue = (cycle % 2 == 0) && issued < passes_i && $urandom_range(9) < 8;
      if (issue) begin
        pass_t pass;
        pass = new_pass();
        if (!set_busy(pass.set, 4)) begin
          pass.flip_set = pass.set;
          lkp_valid = 1'b1;
          lkp_addr = pass.addr;
          lkp_part = part_id_t'(pass.part);
          flight.push_back(pass);
          issued++;
        end
      end

      @(negedge clk);
      cycle++;

      // Reset in the middle of traffic, then walk again
      if (reset_at.size() != 0 && issued >= reset_at[0]) begin
        void'(reset_at.pop_front());
        reset_and_init();
      end
    end

    // Drain the event queue
    repeat (Ways * 3 * 6) @(negedge clk);

    // Wait for the lane to go quiet
    if (lost_allowed) begin
      int quiet;
      int waited;
      quiet  = 0;
      waited = 0;
      while (quiet < 100 && waited < 100_000) begin
        quiet = err_valid ? 0 : quiet + 1;
        waited++;
        @(negedge clk);
      end
      if (quiet < 100) fail("events still arriving 100,000 cycles after the last pass");
    end
    if (lost_allowed) begin
      int lost_total;
      lost_total  = 0;
      align_steps = 0;
      if (!align_records()) begin
        fail($sformatf("%0d events seen do not follow the model's %0d records after %0d steps",
                       observed.size(), record_count, align_steps));
      end
      check_kept();
      begin
        int dropped_ce;
        int dropped_ue;
        dropped_ce = 0;
        dropped_ue = 0;
        foreach (record_info[r]) begin
          if (!record_info[r].lost) continue;
          dropped_ce += record_info[r].ce;
          dropped_ue += record_info[r].ue;
        end
        if (dropped_ce != lost_ce || dropped_ue != lost_ue) begin
          fail($sformatf(
               "lost records hold %0d CE and %0d UE, counted %0d and %0d",
               dropped_ce,
               dropped_ue,
               lost_ce,
               lost_ue
               ));
        end
        $display("%s: %0d corrected and %0d uncorrected errors counted past the queue", name_o,
                 lost_ce, lost_ue);
      end
      expected.delete();
      for (int sev = 0; sev < Sevs; sev++) begin
        if (dropped[sev] != lost_events[sev]) begin
          fail($sformatf(
               "%0d records of severity %0d missing, %0d lost counts",
               dropped[sev],
               sev,
               lost_events[sev]
               ));
        end
        lost_total += lost_events[sev];
      end
      $display("%s: %0d records, %0d lost (%0d corrected, %0d contained, %0d uncontained)", name_o,
               record_count, lost_total, lost_events[0], lost_events[1], lost_events[2]);
      if (lost_total < min_lost) fail($sformatf("only %0d records met a full queue", lost_total));
    end
    if (expected.size() != 0) fail($sformatf("%0d events never reported", expected.size()));
    $display(
        "%s: %0d passes, %0d hits (%0d locked), %0d installs (%0d aged), %0d without candidate",
        name_o, issued, hits, locked_hits, installs, aged, no_cand);
    $display("%s: %0d events, %0d ue passes (%0d possibly dirty), %0d bit flips", name_o,
             events_seen, ue_seen, ue_dirty_seen, u_tag.u_set.u_ram.gen_model.u_model.flip_count);
    if (flips_made != u_tag.u_set.u_ram.gen_model.u_model.flip_count)
      fail($sformatf(
           "%0d flips made, RAM model counted %0d",
           flips_made,
           u_tag.u_set.u_ram.gen_model.u_model.flip_count
           ));
    if (flip_pct_i > 0 && (events_seen == 0 || ue_seen == 0 || ue_dirty_seen == 0))
      fail("injection run without corrected or uncorrectable events");
    if (hits == 0 || installs == 0 || aged == 0 || locked_hits == 0 || no_cand == 0)
      fail("traffic missed a hit, locked hit, fill, aging or empty candidate set");
    done_o = 1;
  end

endmodule
