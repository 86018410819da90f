// =============================================================================
// tb_sf_bench.sv : Filter error records against the error registers
// =============================================================================

module tb_sf_bench
  import crw_pkg::*;
  import crw_ras_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgSmall
) (
    input  logic  clk,
    input  logic  start_i,
    input  int    passes_i,
    input  int    flip_pct_i,
    input  int    flip_burst_i,
    input  int    min_lost_i,
    output logic  done_o,
    output int    errors_o,
    output string name_o
);

  // ===========================================================================
  // Geometry and entry layout
  // ===========================================================================

  localparam int Sets = Cfg.SfSets;
  localparam int Ways = Cfg.SfWays;
  localparam int SetWidth = $clog2(Sets);
  localparam int TagWidth = AddrWidth - LineOffWidth - SetWidth;
  localparam int CheckWidth = crw_ecc_pkg::secded_check_bits(TagWidth);
  localparam int CodeWidth = TagWidth + CheckWidth;
  localparam int StateWidth = $bits(sf_state_t);
  localparam int EntryWidth = CodeWidth + StateWidth + 1;

  // Bench cycles from the issue of a pass to its check in P2, from an event
  // at the unit's outputs to the counters, and from the counters to the
  // read data
  localparam int DetectDelay = 2;
  localparam int CountDelay = 3;
  localparam int ReadDelay = 1;
  localparam int LatencyLimit = 32;
  localparam int LostWait = 2;
  localparam int CeThreshold = 200;

  // ERR_SYND of a lost-error record (section 8.2)
  localparam logic [7:0] SyndLost = 8'h80;

  // Flips waiting in one way: tag code bits and state or parity bits
  typedef struct {
    int code;
    int state;
  } way_flips_t;

  typedef struct {
    err_sev_e sev;
    int       set;
    int       way;
    bit       tag_kind;
    int       record;
  } event_t;

  typedef struct {
    int detect;
    int ce;
    int ue;
    bit lost;
    int last_out;
  } record_info_t;

  // ===========================================================================
  // DUT: filter unit and the error record of one slice
  // ===========================================================================

  logic                        rst_n;
  logic                        init_valid;
  sf_set_t                     init_set;
  logic                        lkp_valid;
  addr_t                       lkp_addr;
  logic                        err_valid;
  err_evt_t                    err;
  err_lost_t                   err_lost;
  logic      [NumErrLanes-1:0] lane_valid;
  err_evt_t                    lane_evt   [NumErrLanes];
  err_lost_t                   lane_lost  [  NumErrSrc];
  count_t                      ce_thresh  [  NumErrSrc];
  reg_data_t                   rdata;
  logic                        ce_hit;
  logic                        uncorr;
  logic                        uncont;

  /* verilator lint_off PINCONNECTEMPTY */
  crw_sf #(
      .Cfg(Cfg)
  ) u_sf (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      ('0),
      .init_valid_i    (init_valid),
      .init_set_i      (init_set),
      .lkp_valid_i     (lkp_valid),
      .lkp_addr_i      (lkp_addr),
      .lkp_walk_i      (1'b0),
      .p3_hit_o        (),
      .p3_state_o      (),
      .p3_unknown_o    (),
      .p3_ue_o         (),
      .p3_full_o       (),
      .p4_par_other_o  (),
      .p4_par_own_o    (),
      .p4_more_o       (),
      .handoff_i       (1'b0),
      .handoff_own_i   (1'b0),
      .upd_valid_i     (1'b0),
      .upd_i           ('0),
      .p5_vic_valid_o  (),
      .p5_vic_addr_o   (),
      .p5_vic_targets_o(),
      .p5_vic_own_o    (),
      .p5_vic_owner_o  (),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .err_lost_o      (err_lost)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    lane_valid = '0;
    for (int lane = 0; lane < NumErrLanes; lane++) lane_evt[lane] = '0;
    for (int src = 0; src < NumErrSrc; src++) begin
      lane_lost[src] = '0;
      ce_thresh[src] = '0;
    end
    lane_valid[ErrSrcSf] = err_valid;
    lane_evt[ErrSrcSf]   = err;
    lane_lost[ErrSrcSf]  = err_lost;
    ce_thresh[ErrSrcSf]  = count_t'(CeThreshold);
  end

  // The filter's counter is read in every cycle
  crw_ras_err u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .err_valid_i(lane_valid),
      .err_evt_i  (lane_evt),
      .err_lost_i (lane_lost),
      .ce_thresh_i(ce_thresh),
      .acc_valid_i(1'b1),
      .acc_sel_i  (1'b1),
      .acc_reg_i  (err_reg_e'(4'(ErrRegCount0) + 4'(ErrSrcSf))),
      .acc_write_i(1'b0),
      .acc_wdata_i('0),
      .acc_wmask_i('0),
      .rdata_o    (rdata),
      .ce_hit_o   (ce_hit),
      .uncorr_o   (uncorr),
      .uncont_o   (uncont)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  way_flips_t   pending       [int]  [Ways];
  int           busy_until    [Sets];
  event_t       expected      [   $];
  err_evt_t     observed      [   $];
  int           observed_at   [   $];
  record_info_t record_info   [int];
  int           out_ce        [int];
  int           out_ue        [int];
  int           cycle;
  int           issued;
  int           record_count;
  int           lost_records;
  int           lost_ce;
  int           lost_ue;
  int           total_ce;
  int           total_ue;
  int           latency_max;
  int           ce_hits;
  int           uncont_pulses;
  int           uncorr_pulses;
  int           count_checks;

  function automatic void fail(string message);
    errors_o++;
    $display("TEST FAILED %s: cycle %0d: %s", name_o, cycle, message);
    $error("%s", message);
  endfunction

  // Flips in one way of a set: one or two tag code bits, or one state or
  // parity bit
  task automatic inject_flips();
    int set;
    int way;
    int choice;
    set = $urandom_range(Sets - 1);
    if (busy_until[set] > cycle) return;
    way = $urandom_range(Ways - 1);
    if (!pending.exists(set)) begin
      for (int w = 0; w < Ways; w++) pending[set][w] = '{code: 0, state: 0};
    end
    choice = $urandom_range(99);
    if (choice < 45 && pending[set][way].code == 0) begin
      u_sf.u_set.u_ram.gen_model.u_model.flip_bit(set, way * EntryWidth + $urandom_range(
                                                  CodeWidth - 1));
      pending[set][way].code = 1;
    end else if (choice < 65 && pending[set][way].code == 0) begin
      int first;
      int second;
      first  = $urandom_range(CodeWidth - 1);
      second = (first + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      u_sf.u_set.u_ram.gen_model.u_model.flip_bit(set, way * EntryWidth + first);
      u_sf.u_set.u_ram.gen_model.u_model.flip_bit(set, way * EntryWidth + second);
      pending[set][way].code = 2;
    end else if (pending[set][way].state == 0) begin
      u_sf.u_set.u_ram.gen_model.u_model.flip_bit(
          set, way * EntryWidth + CodeWidth + $urandom_range(StateWidth));
      pending[set][way].state = 1;
    end
  endtask

  // Errors of a pass, lowest way first and the tag code before the state.
  // A double-bit tag error hides a state error of its way.
  function automatic void take_flips(int set, int detect);
    record_info_t info;
    if (!pending.exists(set)) return;
    info = '{detect: detect, ce: 0, ue: 0, lost: 0, last_out: -1};
    for (int w = 0; w < Ways; w++) begin
      bit ue;
      ue = (pending[set][w].code == 2);
      if (pending[set][w].code != 0) begin
        expected.push_back('{sev: ue ? SevUncontained : SevCorrected, set: set, way: w,
                           tag_kind: 1, record: record_count});
        if (ue) info.ue++;
        else info.ce++;
      end
      if (pending[set][w].state != 0 && !ue) begin
        expected.push_back('{sev: SevCorrected, set: set, way: w, tag_kind: 0,
                           record: record_count});
        info.ce++;
      end
    end
    pending.delete(set);
    if (info.ce + info.ue != 0) begin
      record_info[record_count] = info;
      record_count++;
    end
  endfunction

  function automatic bit event_differs(err_evt_t seen, event_t exp_event);
    return seen.src !== ErrSrcSf || seen.sev !== exp_event.sev ||
        int'(seen.set) != exp_event.set || int'(seen.way) != exp_event.way ||
        seen.addr_valid !== (exp_event.sev == SevCorrected) ||
        (exp_event.tag_kind && seen.syndrome == 0) || (!exp_event.tag_kind && seen.syndrome != 0);
  endfunction

  // ===========================================================================
  // Unit outputs and counters
  // ===========================================================================

  function automatic void count_out(int at, int ce, int ue);
    if (out_ce.exists(at)) begin
      out_ce[at] += ce;
      out_ue[at] += ue;
    end else begin
      out_ce[at] = ce;
      out_ue[at] = ue;
    end
  endfunction

  // Counts past the queue belong to the newest record at P3 no later than now
  function automatic void lost_count(err_lost_t seen);
    int record;
    record = -1;
    for (int r = record_count - 1; r >= 0 && record < 0; r--) begin
      if (record_info.exists(r) && record_info[r].detect + 1 <= cycle) record = r;
    end
    count_out(cycle, int'(seen.ce), int'(seen.ue));
    lost_ce += int'(seen.ce);
    lost_ue += int'(seen.ue);
    if (seen.contained || (seen.uncontained != (seen.ue != '0))) begin
      fail($sformatf(
           "lost count contained %b uncontained %b with ue %0d",
           seen.contained,
           seen.uncontained,
           seen.ue
           ));
    end
    if (record < 0 || record_info[record].lost ||
        cycle - (record_info[record].detect + 1) > LostWait) begin
      fail($sformatf(
           "lost count ce %0d ue %0d with no record at P3 in the last %0d cycles",
           seen.ce,
           seen.ue,
           LostWait
           ));
    end else if (int'(seen.ce) != record_info[record].ce ||
                 int'(seen.ue) != record_info[record].ue) begin
      fail($sformatf(
           "record %0d lost with ce %0d ue %0d, model %0d %0d",
           record,
           seen.ce,
           seen.ue,
           record_info[record].ce,
           record_info[record].ue
           ));
    end else begin
      record_info[record].lost     = 1;
      record_info[record].last_out = cycle;
      lost_records++;
    end
  endfunction

  // The read data shows the counters of the cycle before, which hold every
  // output up to CountDelay cycles before that
  int seen_ce;
  int seen_ue;
  int cum_ce;
  int cum_ue;

  always @(negedge clk) begin
    if (start_i && rst_n && !done_o) begin
      if (err_lost.ce != '0 || err_lost.ue != '0) lost_count(err_lost);
      if (err_valid) begin
        if (err.syndrome == SyndLost) fail("lost-error event on the lane");
        observed.push_back(err);
        observed_at.push_back(cycle);
        count_out(cycle, int'(err.sev == SevCorrected), int'(err.sev != SevCorrected));
      end
      // The counters saturate at 0xFFFF
      if (out_ce.exists(cycle - CountDelay - ReadDelay)) begin
        cum_ce += out_ce[cycle-CountDelay-ReadDelay];
        cum_ue += out_ue[cycle-CountDelay-ReadDelay];
        if (cum_ce > 16'hFFFF) cum_ce = 16'hFFFF;
        if (cum_ue > 16'hFFFF) cum_ue = 16'hFFFF;
      end
      seen_ce = int'(rdata[CountWidth-1:0]);
      seen_ue = int'(rdata[2*CountWidth-1:CountWidth]);
      count_checks++;
      if (seen_ce != cum_ce || seen_ue != cum_ue) begin
        if (errors_o < 10) begin
          fail($sformatf(
               "ERR_COUNT CE %0d UE %0d, expected %0d %0d", seen_ce, seen_ue, cum_ce, cum_ue));
        end
        cum_ce = seen_ce;
        cum_ue = seen_ue;
      end
      ce_hits += ce_hit;
      uncont_pulses += uncont;
      uncorr_pulses += uncorr;
    end
  end

  // Lane events in the order of the kept records, each within the limit
  task automatic check_kept();
    int seen_index;
    seen_index = 0;
    foreach (expected[i]) begin
      int record;
      record = expected[i].record;
      if (record_info[record].lost) continue;
      if (seen_index >= observed.size()) begin
        fail($sformatf("event of kept record %0d missing", record));
        return;
      end
      if (event_differs(observed[seen_index], expected[i])) begin
        fail($sformatf(
             "event %0d set %0d way %0d sev %s, kept record %0d expects set %0d way %0d sev %s",
             seen_index,
             observed[seen_index].set,
             observed[seen_index].way,
             observed[seen_index].sev.name(),
             record,
             expected[i].set,
             expected[i].way,
             expected[i].sev.name()
             ));
        return;
      end
      record_info[record].last_out = observed_at[seen_index];
      seen_index++;
    end
    if (seen_index != observed.size()) begin
      fail($sformatf("%0d events seen beyond the kept records", observed.size() - seen_index));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_and_init();
    rst_n      = 1'b0;
    lkp_valid  = 1'b0;
    init_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int set = 0; set < Sets; set++) begin
      init_valid = 1'b1;
      init_set   = sf_set_t'(set);
      @(negedge clk);
    end
    init_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  initial begin
    name_o        = (Ways == 16) ? "full" : "small";
    done_o        = 0;
    errors_o      = 0;
    rst_n         = 1'b0;
    init_valid    = 1'b0;
    init_set      = '0;
    lkp_valid     = 1'b0;
    lkp_addr      = '0;
    cycle         = 0;
    issued        = 0;
    record_count  = 0;
    lost_records  = 0;
    lost_ce       = 0;
    lost_ue       = 0;
    total_ce      = 0;
    total_ue      = 0;
    latency_max   = 0;
    ce_hits       = 0;
    uncont_pulses = 0;
    uncorr_pulses = 0;
    count_checks  = 0;
    cum_ce        = 0;
    cum_ue        = 0;
    for (int set = 0; set < Sets; set++) busy_until[set] = 0;
    wait (start_i);
    @(negedge clk);
    reset_and_init();

    // One pass every other cycle at most, and none to a set still in flight
    while (issued < passes_i) begin
      lkp_valid = 1'b0;
      if (cycle % 2 == 0 && $urandom_range(99) < flip_pct_i) begin
        repeat (flip_burst_i) inject_flips();
      end
      if (cycle % 2 == 0 && $urandom_range(9) < 9) begin
        int set;
        set = $urandom_range(Sets - 1);
        if (busy_until[set] <= cycle) begin
          busy_until[set] = cycle + 8;
          take_flips(set, cycle + DetectDelay);
          lkp_valid = 1'b1;
          lkp_addr = addr_t'({$urandom(), $urandom()});
          lkp_addr[LineOffWidth+:SetWidth] = SetWidth'(set);
          issued++;
        end
      end
      @(negedge clk);
      cycle++;
    end
    lkp_valid = 1'b0;
    repeat (Ways * 2 * 8 + 40) begin
      @(negedge clk);
      cycle++;
    end

    // Every error counted once and within the limit
    check_kept();
    foreach (record_info[r]) begin
      int latency;
      total_ce += record_info[r].ce;
      total_ue += record_info[r].ue;
      if (record_info[r].last_out < 0) begin
        fail($sformatf("record %0d never left the unit", r));
        continue;
      end
      latency = record_info[r].last_out + CountDelay - record_info[r].detect;
      if (latency > latency_max) latency_max = latency;
      if (latency > LatencyLimit) begin
        fail($sformatf("record %0d reached the counters %0d cycles after its detection", r, latency
             ));
      end
    end
    if (cum_ce != ((total_ce > 16'hFFFF) ? 16'hFFFF : total_ce) ||
        cum_ue != ((total_ue > 16'hFFFF) ? 16'hFFFF : total_ue)) begin
      fail($sformatf(
           "ERR_COUNT CE %0d UE %0d for %0d and %0d errors", cum_ce, cum_ue, total_ce, total_ue));
    end
    if (ce_hits != (total_ce >= CeThreshold ? 1 : 0)) begin
      fail($sformatf(
           "CE threshold %0d raised %0d times for %0d errors", CeThreshold, ce_hits, total_ce));
    end
    if (uncorr_pulses != 0) fail("a filter error raised UNCORR");
    if (total_ue != 0 && uncont_pulses == 0) fail("no UNCONT pulse for uncorrectable errors");
    if (lost_records < min_lost_i) begin
      fail($sformatf("only %0d records met a full queue", lost_records));
    end
    if (count_checks < passes_i) fail("counter was not read in every cycle");
    $display(
        "%s: %0d passes, %0d records (%0d lost), %0d CE and %0d UE errors, %0d CE and %0d UE past the queue, worst latency %0d cycles",
        name_o, issued, record_count, lost_records, total_ce, total_ue, lost_ce, lost_ue,
        latency_max);
    done_o = 1;
  end

endmodule
