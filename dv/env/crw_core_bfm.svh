// =============================================================================
// crw_core_bfm.svh : MOESI private cache model of one core port
// =============================================================================

class crw_core_bfm;
  // Node IDs below this are ports, and the FWD credits that a core port returns
  localparam int unsigned NumPortNodes = CrwCfgFull.NumCores + CrwCfgFull.NumIo;
  localparam int unsigned HomeFwdDepth = xbar_fwd_depth(CrwCfgFull);

  typedef enum int {
    TxFree,
    TxQueued,
    TxSent,
    TxRetried,
    TxAckWait,
    TxDataOut
  } tx_phase_e;

  typedef struct {
    tx_phase_e       phase;
    req_op_e         op;
    line_addr_t      line;
    addr_t           addr;
    bit              granted;
    int unsigned     slice;
    pool_e           pool;
    longint unsigned sent_cycle;
    longint unsigned latency;
    logic [1:0]      beats;
    line_t           data;
    logic [1:0]      poison;
    moesi_e          gstate;
    node_id_t        data_src;
    bit              store_after;
    moesi_e          buf_state;
    line_t           buf_data;
    logic [1:0]      buf_poison;
    bit              buf_cancel;
    bit              lost_copy;
    bit              had_copy;
    longint unsigned ack_cycle;
    longint unsigned grants_at_retry;
    longint unsigned retry_cycle;
    dbid_t           done_dbid;
    int unsigned     retry_rank;
    atom_op_e        atom_op;
    logic            atom_dw;
    logic [63:0]     atom_operand;
    logic [63:0]     atom_compare;
    int unsigned     cov_own;
    int unsigned     cov_others;
    longint unsigned cov_reads;
  } txn_t;

  typedef struct {
    moesi_e     state;
    line_t      data;
    logic [1:0] poison;
  } cline_t;

  typedef struct {
    snp_flit_t       flit;
    longint unsigned ready;
    longint unsigned arrived;
  } snp_entry_t;

  typedef struct {
    longint unsigned cycle;
    snp_op_e         op;
    line_addr_t      line;
    bit              fwd;
    bit              copy;
  } snoop_seen_t;

  typedef struct {
    req_op_e         op;
    line_addr_t      line;
    moesi_e          state;
    longint unsigned latency;
    node_id_t        data_src;
    logic [1:0]      poison;
    bit              by_dbid;
  } done_t;

  // ===========================================================================
  // State
  // ===========================================================================

  int unsigned      id;
  node_id_t         node;
  crw_tb_cfg        cfg;
  crw_scoreboard    sb;
  crw_ref_model     ref_model;
  crw_rng           rng;
  virtual crw_tb_if vif;

  cline_t           cache                      [            line_addr_t];
  int unsigned      line_txn                   [            line_addr_t];
  txn_t             txns                       [                    256];
  int unsigned      busy;
  int unsigned      next_txn;
  int unsigned      txn_limit;

  int unsigned      req_q                      [                      $];
  rsp_flit_t        rsp_q                      [                      $];
  int               rsp_q_txn                  [                      $];
  dat_flit_t        dat_q                      [                      $];
  int               dat_q_txn                  [                      $];
  snp_entry_t       snp_q                      [                      $];
  int unsigned      ack_q                      [                      $];
  int unsigned      wdata_q                    [                      $];
  int unsigned      retry_q                    [MaxSlices*NumRetryPools] [$];

  // credits this core may spend, and credits it owes the home
  int unsigned      req_credits;
  int unsigned      rsp_credits;
  int unsigned      dat_credits;
  int unsigned      fwd_credits;
  int unsigned      snp_owed;
  int unsigned      rsp_owed;
  int unsigned      dat_owed;
  int unsigned      snp_free;
  int unsigned      rsp_free;
  int unsigned      dat_free;
  longint           first_credit;

  // behaviour
  bit               traffic;
  bit               stream_reads;
  bit               stream_fresh;
  int unsigned      stream_next;
  int unsigned      stream_depth;
  bit               auto_drop;
  bit               record;
  bit               snoop_mute;
  bit               hold_snp_credits;
  bit               hold_dat_credits;
  bit               hold_rsp_credits;
  longint unsigned  rsp_held_cycle;
  bit               fwd_resp_withheld;
  bit               hold_atomic_operand;
  int unsigned      held_operands              [                      $];
  longint unsigned  withheld_answers;
  bit               stalled;
  bit               disabled;
  longint unsigned  disabled_cycle;
  bit               log_snoops;
  snoop_seen_t      snoop_log                  [                      $];
  int unsigned      snoop_extra;
  int unsigned      ack_extra;
  int unsigned      wdata_extra;
  bit               hold_requests;
  bit               hold_rsp;
  bit               split_dat;
  bit               split_dat_held;
  int unsigned      txn_alias[int unsigned];
  int unsigned      rsp_delay;
  rsp_flit_t        rsp_in_q                   [                      $];
  longint unsigned  rsp_in_ready               [                      $];
  longint unsigned  last_ack_sent;
  longint unsigned  last_fill_cycle;
  part_id_t         part;
  line_addr_t       pool                       [                      $];
  done_t            done_q                     [                      $];
  bit               partial[int unsigned];
  bit               stale[int unsigned];
  int unsigned      stale_grants[int unsigned];
  longint unsigned  stale_messages;

  // Requests that a core may not send, each answered by an error Comp
  bit               probe[int unsigned];
  rsp_flit_t        probe_comp[int unsigned];
  longint unsigned  probe_served;

  // counters
  longint unsigned  sent_reqs;
  longint unsigned  done_reqs;
  longint unsigned  snoops_seen;
  longint unsigned  retries;
  longint unsigned  stores;
  longint unsigned  forwards;
  longint unsigned  crossings;
  longint unsigned  fwd_arrivals               [                      $];
  longint unsigned  last_fwd_hold;

  function new(int unsigned id, crw_tb_cfg cfg, crw_scoreboard sb, virtual crw_tb_if vif);
    this.id = id;
    this.node = node_id_t'(id);
    this.cfg = cfg;
    this.sb = sb;
    this.ref_model = sb.ref_model;
    this.vif = vif;
    rng = new(cfg.stream("core", id));
    txn_limit = 256;
    part = '0;
    reset();
  endfunction

  function string name();
    return $sformatf("core%0d", id);
  endfunction

  function void reset();
    cache.delete();
    line_txn.delete();
    foreach (txns[index]) txns[index].phase = TxFree;
    busy = 0;
    next_txn = 0;
    req_q.delete();
    rsp_q.delete();
    rsp_q_txn.delete();
    dat_q.delete();
    dat_q_txn.delete();
    snp_q.delete();
    ack_q.delete();
    wdata_q.delete();
    rsp_in_q.delete();
    rsp_in_ready.delete();
    foreach (retry_q[index]) retry_q[index].delete();
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    fwd_credits = 0;
    snp_owed = cfg.snp_depth;
    rsp_owed = cfg.rsp_depth;
    dat_owed = cfg.dat_depth;
    snp_free = 0;
    rsp_free = 0;
    dat_free = 0;
    first_credit = -1;
    partial.delete();
    snoop_log.delete();
    stale.delete();
    probe.delete();
    stale_grants.delete();
    stalled  = 0;
    disabled = 0;
    held_operands.delete();
  endfunction

  // ===========================================================================
  // Cache state
  // ===========================================================================

  function moesi_e state_of(line_addr_t line);
    if (!cache.exists(line)) return StI;
    return cache[line].state;
  endfunction

  function void set_line(line_addr_t line, moesi_e state, line_t data, logic [1:0] poison);
    string problem;
    problem = ref_model.change(id, line, state, sb.cycle);
    if (problem != "") sb.fail(name(), problem);
    if (ref_model.disabled[id] && state != StI) ref_model.lost_line(line, 1'b0);
    if (state == StI) begin
      cache.delete(line);
    end else begin
      cache[line].state  = state;
      cache[line].data   = data;
      cache[line].poison = poison;
    end
  endfunction

  function void set_state(line_addr_t line, moesi_e state);
    if (state == StI) begin
      set_line(line, StI, '0, 2'b00);
    end else begin
      set_line(line, state, cache[line].data, cache[line].poison);
    end
  endfunction

  // CompData to another port spends FWD credits (Interface Specification 4.2)
  function bit is_forward(dat_flit_t flit);
    return int'(flit.tgt) < NumPortNodes;
  endfunction

  function bit line_busy(line_addr_t line);
    return line_txn.exists(line);
  endfunction

  function bit idle();
    return busy == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 &&
        snp_q.size() == 0 && rsp_in_q.size() == 0;
  endfunction

  // Local store by the program. Stores write whole lines, so a store also
  // clears poison.
  function bit store(line_addr_t line);
    line_t value;
    string problem;
    if (!crw_is_unique(state_of(line))) return 0;
    value   = ref_model.next_value(line, id, rng);
    problem = ref_model.store(id, line, value);
    if (problem != "") sb.fail(name(), problem);
    cache[line].data   = value;
    cache[line].poison = 2'b00;
    if (cache[line].state != StM) set_line(line, StM, value, 2'b00);
    stores++;
    return 1;
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  function int alloc_txn(req_op_e op, line_addr_t line);
    int unsigned index;
    if (line_busy(line) || busy >= txn_limit) return -1;
    for (int probe = 0; probe < 256; probe++) begin
      index = (next_txn + probe) % 256;
      if (txns[index].phase == TxFree && !stale.exists(index)) begin
        next_txn = (index + 1) % 256;
        txns[index] = '{
            phase: TxFree,
            op: ReqReadShared,
            pool: PoolGen,
            gstate: StI,
            buf_state: StI,
            atom_op: AtomAdd,
            default: '0
        };
        txns[index].phase = TxQueued;
        txns[index].op = op;
        txns[index].line = line;
        txns[index].addr = crw_line_addr(line);
        txns[index].slice = crw_slice_of(line);
        txns[index].pool = (op inside {ReqWriteBack, ReqEvictClean}) ? PoolWb : PoolGen;
        txns[index].gstate = StI;
        txns[index].buf_state = StI;
        txns[index].had_copy = cache.exists(line);
        txns[index].cov_own = int'(state_of(line));
        txns[index].cov_others =
            int'(crw_coverage::others_of(ref_model.holders_of(line), id, ref_model, line));
        txns[index].cov_reads = sb.cov.mem_reads_of(line);
        line_txn[line] = index;
        busy++;
        req_q.push_back(index);
        ref_model.touch(line);
        return int'(index);
      end
    end
    return -1;
  endfunction

  function void record_evict(int unsigned index, bit by_dbid);
    done_t done;
    if (!record) return;
    done = '{op: ReqReadShared, state: StI, default: '0};
    done.op = txns[index].op;
    done.line = txns[index].line;
    done.state = txns[index].buf_state;
    done.by_dbid = by_dbid;
    done_q.push_back(done);
  endfunction

  function bit misaligned(int unsigned index);
    if (!crw_ref_model::atom_op_known(txns[index].atom_op)) return 1;
    return txns[index].atom_dw ? (txns[index].addr[2:0] != 3'd0) : (txns[index].addr[1:0] != 2'd0);
  endfunction

  function void cover_done(int unsigned index, bit with_data);
    crw_coverage::source_e source;
    source = crw_coverage::DataNone;
    if (with_data) begin
      if (txns[index].data_src < MaxCores) source = crw_coverage::DataForward;
      else if (sb.cov.mem_reads_of(txns[index].line) != txns[index].cov_reads)
        source = crw_coverage::DataMiss;
      else source = crw_coverage::DataHit;
    end
    sb.cov.request(txns[index].op, moesi_e'(txns[index].cov_own),
                   crw_coverage::others_e'(txns[index].cov_others), source,
                   with_data && txns[index].poison != 2'b00);
    if (txns[index].op == ReqAtomic && with_data) begin
      logic [63:0] mask;
      mask = txns[index].atom_dw ? '1 : 64'hFFFF_FFFF;
      sb.cov.atomic(txns[index].atom_op, txns[index].atom_dw, txns[index].poison[0],
                    crw_ref_model::atom_alu(
                    txns[index].atom_op,
                    txns[index].atom_dw,
                    txns[index].data[63:0],
                    txns[index].atom_operand,
                    txns[index].atom_compare
                    ) != (txns[index].data[63:0] & mask), source);
    end
  endfunction

  function void free_txn(int unsigned index);
    if (line_txn.exists(txns[index].line) && line_txn[txns[index].line] == index) begin
      line_txn.delete(txns[index].line);
    end
    sb.note(name(), $sformatf(
            "txn %0d %s of line %h done", index, txns[index].op.name(), txns[index].line));
    txns[index].phase = TxFree;
    if (txn_alias.exists(index)) txn_alias.delete(index);
    busy--;
    done_reqs++;
    sb.completions++;
    sb.progress();
  endfunction

  function int read_shared(line_addr_t line);
    if (state_of(line) != StI) return -1;
    return alloc_txn(ReqReadShared, line);
  endfunction

  function int read_unique(line_addr_t line, bit store_after);
    int index;
    if (state_of(line) != StI) return -1;
    index = alloc_txn(ReqReadUnique, line);
    if (index >= 0) txns[index].store_after = store_after;
    return index;
  endfunction

  function int clean_unique(line_addr_t line, bit store_after);
    int index;
    if (state_of(line) != StS) return -1;
    index = alloc_txn(ReqCleanUnique, line);
    if (index >= 0) txns[index].store_after = store_after;
    return index;
  endfunction

  // The line moves into the writeback buffer and is I in the cache
  function int write_back(line_addr_t line);
    int index;
    if (!crw_is_dirty(state_of(line)) || line_busy(line)) return -1;
    index = alloc_txn(ReqWriteBack, line);
    if (index < 0) return -1;
    txns[index].buf_state  = cache[line].state;
    txns[index].buf_data   = cache[line].data;
    txns[index].buf_poison = cache[line].poison;
    set_state(line, StI);
    return index;
  endfunction

  function int evict_clean(line_addr_t line);
    int index;
    if (!(state_of(line) inside {StE, StS}) || line_busy(line)) return -1;
    index = alloc_txn(ReqEvictClean, line);
    if (index < 0) return -1;
    txns[index].buf_state  = cache[line].state;
    txns[index].buf_data   = cache[line].data;
    txns[index].buf_poison = cache[line].poison;
    set_state(line, StI);
    return index;
  endfunction

  // E may fall to S without a message
  function bit downgrade(line_addr_t line);
    if (state_of(line) != StE || line_busy(line)) return 0;
    set_state(line, StS);
    return 1;
  endfunction

  function bit silent_drop(line_addr_t line);
    if (!(state_of(line) inside {StE, StS}) || line_busy(line)) return 0;
    set_state(line, StI);
    return 1;
  endfunction

  // Far atomic on the naturally aligned operand at addr
  function int atomic(addr_t addr, atom_op_e op, logic dw, logic [63:0] operand,
                      logic [63:0] compare);
    int index;
    line_addr_t line;
    line  = addr[AddrWidth-1:LineOffWidth];
    index = alloc_txn(ReqAtomic, line);
    if (index < 0) return -1;
    txns[index].addr = addr;
    txns[index].atom_op = op;
    txns[index].atom_dw = dw;
    txns[index].atom_operand = operand;
    txns[index].atom_compare = compare;
    ref_model.atomic_sent(crw_ref_model::atom_key(id, index), addr, op, dw, operand, compare);
    return index;
  endfunction

  // A request with an opcode that a core may not send. Its Comp is kept in
  // probe_comp, and any other answer fails as a request that was served.
  function int probe_request(req_op_e op, line_addr_t line);
    int index;
    index = alloc_txn(op, line);
    if (index >= 0) probe[index] = 1;
    return index;
  endfunction

  function void take_probe_rsp(int unsigned index, rsp_flit_t flit);
    if (flit.op == RspComp) begin
      probe_comp[index] = flit;
      probe.delete(index);
      free_txn(index);
      return;
    end
    probe_served++;
    sb.fail(name(), $sformatf(
            "%s for request opcode %0d of line %h, which must end with an error Comp",
            flit.op.name(),
            txns[index].op,
            txns[index].line
            ));
    if (flit.op == RspRetry) begin
      probe.delete(index);
      free_txn(index);
    end
  endfunction

  function void take_probe_dat(int unsigned index, dat_flit_t flit);
    if (flit.beat == 1'b0) begin
      probe_served++;
      sb.fail(name(), $sformatf(
              "CompData from node %0d for request opcode %0d of line %h, which must end with an error Comp",
              flit.src,
              txns[index].op,
              txns[index].line
              ));
    end
    if (flit.last) begin
      probe.delete(index);
      free_txn(index);
    end
  endfunction

  // Evict one line of any state; returns 0 when nothing could be evicted
  function bit evict(line_addr_t line);
    case (state_of(
        line
    ))
      StM, StO: return write_back(line) >= 0;
      StE, StS: begin
        if (rng.percent(cfg.silent_drop_pct)) return silent_drop(line);
        return evict_clean(line) >= 0;
      end
      default:  return 0;
    endcase
  endfunction

  function void evict_all();
    line_addr_t lines[$];
    foreach (cache[line]) lines.push_back(line);
    foreach (lines[index]) void'(evict(lines[index]));
  endfunction

  // ===========================================================================
  // Flits
  // ===========================================================================

  function req_flit_t make_req(int unsigned index);
    req_flit_t flit;
    flit = '0;
    flit.op = txns[index].op;
    flit.src = node;
    flit.txn = sent_txn(index);
    flit.addr = txns[index].addr;
    flit.granted = txns[index].granted;
    flit.part = part;
    flit.atom_op = txns[index].atom_op;
    flit.atom_dw = txns[index].atom_dw;
    return flit;
  endfunction

  // A test may send a transaction under another ID to break the requester
  // rules. Messages for that ID go to the aliased transaction while the
  // owner of the ID is not waiting for them.
  function txn_id_t sent_txn(int unsigned index);
    return txn_id_t'(txn_alias.exists(index) ? txn_alias[index] : index);
  endfunction

  function txn_id_t route_txn(txn_id_t txn);
    foreach (txn_alias[index]) begin
      if (txn_alias[index] == txn && txns[index].phase == TxSent && txns[txn].phase != TxSent)
        return txn_id_t'(index);
    end
    return txn;
  endfunction

  function void push_rsp(rsp_flit_t flit, int finish);
    rsp_q.push_back(flit);
    rsp_q_txn.push_back(finish);
  endfunction

  // Queue a one- or two-beat DAT message; finish names a transaction that
  // ends when its last beat has left
  function void push_dat(dat_op_e op, node_id_t tgt, txn_id_t txn, dbid_t dbid, moesi_e state,
                         line_t data, logic [1:0] poison, bit cancel, int finish, bit one_beat,
                         line_be_t be);
    dat_flit_t flit;
    int beats;
    beats = one_beat ? 1 : 2;
    for (int beat = 0; beat < beats; beat++) begin
      flit = '0;
      flit.op = op;
      flit.src = node;
      flit.tgt = tgt;
      flit.txn = txn;
      flit.dbid = dbid;
      flit.state = state;
      flit.beat = beat[0];
      flit.last = (beat == beats - 1);
      flit.poison = poison[beat];
      flit.cancel = cancel;
      flit.err = RespOk;
      flit.be = be[beat*BeatBytes+:BeatBytes];
      flit.data = data[beat*BeatWidth+:BeatWidth];
      dat_q.push_back(flit);
      dat_q_txn.push_back((beat == beats - 1) ? finish : -1);
    end
  endfunction

  function node_id_t home_of(line_addr_t line);
    return slice_node(3'(crw_slice_of(line)));
  endfunction

  // ===========================================================================
  // Snoops
  // ===========================================================================

  function void take_snoop(snp_flit_t flit);
    snp_entry_t entry;
    line_addr_t line;
    line = flit.addr[AddrWidth-1:LineOffWidth];
    snoops_seen++;
    if (log_snoops) snoop_log.push_back('{sb.cycle, flit.op, line, flit.fwd, flit.copy});
    if (disabled && sb.cycle > disabled_cycle + 64) begin
      sb.fail(name(), $sformatf("%s for line %h sent to a snoop-disabled core", flit.op.name(), line
              ));
    end
    if (snp_free == 0) sb.fail(name(), $sformatf("SNP for line %h without a credit", line));
    else snp_free--;
    if (flit.src != home_of(line)) begin
      sb.fail(name(), $sformatf(
              "SNP for line %h from node %0d, its home is %0d", line, flit.src, home_of(line)));
    end
    if (line_busy(line) && txns[line_txn[line]].phase == TxAckWait) begin
      sb.fail(
          name(), $sformatf(
          "SNP %s for line %h reached the core before its CompAck was sent", flit.op.name(), line));
    end
    entry.flit = flit;
    entry.arrived = sb.cycle;
    entry.ready = sb.cycle + rng.between(cfg.snp_delay_min, cfg.snp_delay_max) + snoop_extra;
    snp_q.push_back(entry);
  endfunction

  // Answer one snoop from the cache or from a waiting writeback buffer
  function void answer_snoop(snp_flit_t flit, longint unsigned arrived);
    line_addr_t        line;
    moesi_e            held;
    moesi_e            after;
    line_t             data;
    logic        [1:0] poison;
    bit                from_buffer;
    int unsigned       wb;
    bit                forward;
    moesi_e            fwd_state;
    bit                to_home;
    rsp_flit_t         rsp;

    line = flit.addr[AddrWidth-1:LineOffWidth];
    if ((flit.op inside {SnpShared, SnpUnique, SnpOnce}) != flit.fwd ||
        (flit.copy && flit.op != SnpShared) || flit.addr[5:0] != 6'd0) begin
      sb.fail(name(), $sformatf(
              "%s for line %h with fwd=%0d copy=%0d addr[5:0]=%0d",
              flit.op.name(),
              line,
              flit.fwd,
              flit.copy,
              flit.addr[5:0]
              ));
    end
    held = StI;
    from_buffer = 0;
    data = '0;
    poison = 2'b00;
    if (cache.exists(line)) begin
      held   = cache[line].state;
      data   = cache[line].data;
      poison = cache[line].poison;
    end else if (line_busy(line)) begin
      wb = line_txn[line];
      if (txns[wb].op == ReqWriteBack && txns[wb].phase inside {TxQueued, TxSent, TxRetried}) begin
        held = txns[wb].buf_state;
        data = txns[wb].buf_data;
        poison = txns[wb].buf_poison;
        from_buffer = 1;
      end
    end

    after = held;
    forward = 0;
    fwd_state = StI;
    to_home = 0;
    case (flit.op)
      SnpShared: begin
        if (crw_is_owner(held)) begin
          forward   = flit.fwd;
          fwd_state = StS;
          if (flit.copy || (!flit.fwd && crw_is_dirty(held))) begin
            to_home = 1;
            after   = StS;
          end else begin
            after = crw_is_dirty(held) ? StO : StS;
          end
        end
      end
      SnpUnique: begin
        if (crw_is_owner(held)) begin
          forward   = flit.fwd;
          fwd_state = crw_is_dirty(held) ? StM : StE;
          to_home   = !flit.fwd && crw_is_dirty(held);
        end
        after = StI;
      end
      SnpOnce: begin
        if (crw_is_owner(held)) begin
          forward   = flit.fwd;
          fwd_state = StI;
          to_home   = !flit.fwd && crw_is_dirty(held);
        end
      end
      SnpInvalidate: begin
        to_home = crw_is_dirty(held);
        after   = StI;
      end
      SnpMakeInvalid: begin
        after = StI;
      end
      SnpClean: begin
        to_home = crw_is_dirty(held);
        if (held != StI) after = StS;
      end
      default: sb.fail(name(), $sformatf("SNP with unknown opcode %0d", flit.op));
    endcase

    if (forward) begin
      push_dat(DatCompData, flit.fwd_tgt, flit.fwd_txn, flit.htid, fwd_state, data, poison, 1'b0,
               -1, 1'b0, '1);
      fwd_arrivals.push_back(arrived);
      forwards++;
    end
    if (from_buffer) crossings++;

    // A core that goes silent after forwarding sends the home nothing more
    // for this snoop, so the home must end it by timeout or disable
    if (forward && fwd_resp_withheld) begin
      withheld_answers++;
      to_home = 0;
    end
    if (to_home) begin
      push_dat(DatSnpRespData, flit.src, '0, flit.htid, after, data, poison, 1'b0, -1, 1'b0, '1);
    end
    sb.cov.snoop(flit.op, held, after, forward, flit.copy, to_home,
                 from_buffer ? crw_coverage::CrossBeforeDbid : (line_busy(line
                 ) && txns[line_txn[line]].op == ReqWriteBack) ? crw_coverage::CrossAfterDbid :
                     crw_coverage::CrossNone);
    rsp = '0;
    rsp.op = RspSnpResp;
    rsp.src = node;
    rsp.tgt = flit.src;
    rsp.dbid = flit.htid;
    rsp.state = after;
    rsp.fwded = forward;
    rsp.copy = to_home;
    if (!(forward && fwd_resp_withheld)) push_rsp(rsp, -1);

    // A writeback whose dirty data went away sends cancelled WriteData
    if (from_buffer) begin
      if (to_home || (crw_is_dirty(
              held
          ) && forward && crw_is_dirty(
              fwd_state
          )) || (crw_is_dirty(
              held
          ) && after == StI)) begin
        txns[wb].buf_cancel = 1;
        txns[wb].buf_state  = StI;
      end else begin
        txns[wb].buf_state = after;
      end
    end else if (cache.exists(line) && after != held) begin
      set_state(line, after);
    end

    if (after == StI && line_busy(line) && txns[line_txn[line]].op == ReqCleanUnique) begin
      txns[line_txn[line]].lost_copy = 1;
    end
    sb.note(name(), $sformatf(
            "%s line %h: %s -> %s%s%s%s",
            flit.op.name(),
            line,
            crw_state_name(
                held
            ),
            crw_state_name(
                after
            ),
            from_buffer ? " (wb buffer)" : "",
            forward ? " fwd" : "",
            to_home ? " data-to-home" : ""
            ));
  endfunction

  function void run_snoops();
    while (snp_q.size() > 0 && snp_q[0].ready <= sb.cycle && !snoop_mute) begin
      snp_entry_t entry;
      entry = snp_q.pop_front();
      answer_snoop(entry.flit, entry.arrived);
      snp_owed++;
    end
  endfunction

  // ===========================================================================
  // Responses from the home
  // ===========================================================================

  function bit txn_ok(rsp_flit_t flit, string what);
    if (txns[flit.txn].phase == TxFree) begin
      sb.fail(name(), $sformatf("%s for txn %0d, which is not outstanding", what, flit.txn));
      return 0;
    end
    if (flit.src != home_of(txns[flit.txn].line)) begin
      sb.fail(name(), $sformatf(
              "%s for txn %0d (line %h) from node %0d, its home is %0d",
              what,
              flit.txn,
              txns[flit.txn].line,
              flit.src,
              home_of(
                  txns[flit.txn].line
              )
              ));
    end
    if (txns[flit.txn].phase != TxSent) begin
      sb.fail(name(), $sformatf(
              "%s for txn %0d (%s line %h) in phase %s",
              what,
              flit.txn,
              txns[flit.txn].op.name(),
              txns[flit.txn].line,
              txns[flit.txn].phase.name()
              ));
      return 0;
    end
    return 1;
  endfunction

  function void take_rsp(rsp_flit_t flit);
    int unsigned index;
    int unsigned retry_list;
    if (rsp_free == 0) sb.fail(name(), $sformatf("RSP %s without a credit", flit.op.name()));
    else rsp_free--;
    rsp_owed++;
    if (flit.tgt != node)
      sb.fail(name(), $sformatf("RSP %s with tgt %0d", flit.op.name(), flit.tgt));
    if (flit.op != RspGrant) flit.txn = route_txn(flit.txn);
    index = flit.txn;
    if (flit.op != RspGrant && take_stale(flit.op.name(), index)) return;
    if (flit.op != RspGrant && probe.exists(index) && txns[index].phase == TxSent) begin
      take_probe_rsp(index, flit);
      return;
    end
    sb.rsp_seen[flit.op]++;
    if (flit.op == RspComp && txns[index].phase != TxFree) sb.comp_seen[txns[index].op]++;
    if (flit.op == RspDbid && txns[index].phase != TxFree) sb.dbid_seen[txns[index].op]++;
    if (flit.op != RspComp && flit.state != StI) begin
      sb.fail(name(), $sformatf("%s with state %s", flit.op.name(), crw_state_name(flit.state)));
    end
    if (flit.op != RspComp && flit.err != RespOk)
      sb.fail(name(), $sformatf("%s with err %s", flit.op.name(), flit.err.name()));
    if (flit.op == RspRetry && flit.dbid != '0) sb.fail(name(), "Retry with nonzero dbid");
    if (flit.op == RspGrant && (flit.txn != '0 || flit.dbid != '0))
      sb.fail(name(), "Grant with nonzero txn or dbid");
    case (flit.op)
      RspComp: begin
        if (!txn_ok(flit, "Comp")) return;
        txns[index].done_dbid = flit.dbid;
        if (txns[index].op != ReqCleanUnique && flit.state != StI) begin
          sb.fail(name(), $sformatf(
                  "Comp of %s with state %s", txns[index].op.name(), crw_state_name(flit.state)));
        end
        if (txns[index].op != ReqAtomic && flit.err != RespOk) begin
          sb.fail(name(), $sformatf("Comp of %s with err %s", txns[index].op.name(), flit.err.name()
                  ));
        end
        if (txns[index].op != ReqWriteBack) cover_done(index, 1'b0);
        case (txns[index].op)
          ReqEvictClean: begin
            record_evict(index, 1'b0);
            free_txn(index);
          end
          ReqWriteBack: begin
            record_evict(index, 1'b0);
            sb.fail(name(), $sformatf(
                    "WriteBack of line %h answered Comp instead of DBID", txns[index].line));
            free_txn(index);
          end
          ReqCleanUnique: begin
            if (txns[index].lost_copy || !cache.exists(txns[index].line)) begin
              sb.fail(name(), $sformatf(
                      "CleanUnique of line %h answered Comp without data after its copy was invalidated",
                      txns[index].line
                      ));
              free_txn(index);
              return;
            end
            if (flit.state != StE) begin
              sb.fail(name(), $sformatf("CleanUnique Comp grants %s", crw_state_name(flit.state)));
            end
            set_state(txns[index].line, StE);
            txns[index].gstate  = flit.state;
            txns[index].latency = sb.cycle - txns[index].sent_cycle;
            finish_read(index);
          end
          ReqAtomic: begin
            if (!misaligned(index)) begin
              sb.fail(name(), $sformatf(
                      "aligned Atomic %s at %h answered Comp with err %s",
                      txns[index].atom_op.name(),
                      txns[index].addr,
                      flit.err.name()
                      ));
            end else if (flit.err != RespErr) begin
              sb.fail(name(), "misaligned Atomic answered Comp without an error");
            end
            ref_model.atomic_drop(crw_ref_model::atom_key(id, index));
            free_txn(index);
          end
          default: begin
            sb.fail(name(), $sformatf(
                    "%s of line %h answered Comp", txns[index].op.name(), txns[index].line));
            free_txn(index);
          end
        endcase
      end
      RspDbid: begin
        if (!txn_ok(flit, "DBID")) return;
        case (txns[index].op)
          ReqWriteBack, ReqEvictClean: begin
            cover_done(index, 1'b0);
            record_evict(index, 1'b1);
            txns[index].phase = TxDataOut;
            txns[index].done_dbid = flit.dbid;
            txns[index].ack_cycle = sb.cycle + cfg.wdata_delay + wdata_extra;
            wdata_q.push_back(index);
          end
          ReqAtomic: begin
            txns[index].phase = TxSent;
            if (hold_atomic_operand) held_operands.push_back(index);
            else send_operand(index, flit);
          end
          default:
          sb.fail(name(), $sformatf(
                  "DBID for %s of line %h", txns[index].op.name(), txns[index].line));
        endcase
      end
      RspRetry: begin
        if (!txn_ok(flit, "Retry")) return;
        if (txns[index].granted) begin
          sb.fail(name(), $sformatf(
                  "Retry of a granted %s (line %h)", txns[index].op.name(), txns[index].line));
        end
        if (flit.pool != txns[index].pool) begin
          sb.fail(name(), $sformatf(
                  "Retry of %s names pool %s", txns[index].op.name(), flit.pool.name()));
        end
        retry_list = txns[index].slice * NumRetryPools + int'(txns[index].pool);
        sb.cov.flow(RspRetry, flit.pool, txns[index].op, 0);
        txns[index].phase = TxRetried;
        txns[index].grants_at_retry = sb.grants_seen[txns[index].slice][txns[index].pool];
        txns[index].retry_cycle = sb.cycle;
        txns[index].retry_rank = retry_q[retry_list].size() + 1;
        retry_q[retry_list].push_back(index);
        retries++;
        sb.retries_seen[txns[index].slice][txns[index].pool]++;
      end
      RspGrant: begin
        int unsigned slice;
        int unsigned waited;
        if (flit.src < NodeSliceBase || flit.src >= NodeSliceBase + MaxSlices) begin
          sb.fail(name(), $sformatf("Grant from node %0d", flit.src));
          return;
        end
        if (int'(flit.pool) >= NumRetryPools) begin
          sb.fail(name(), $sformatf("Grant for pool %s", flit.pool.name()));
          return;
        end
        slice = flit.src - NodeSliceBase;
        sb.grants_seen[slice][flit.pool]++;
        retry_list = slice * NumRetryPools + int'(flit.pool);
        if (retry_q[retry_list].size() == 0 && stale_grants.exists(
                retry_list
            ) && stale_grants[retry_list] > 0) begin
          stale_grants[retry_list]--;
          void'(take_stale("Grant", -1));
          return;
        end
        if (retry_q[retry_list].size() == 0) begin
          sb.fail(name(), $sformatf(
                  "Grant from slice %0d pool %s with no retried request", slice, flit.pool.name()));
          return;
        end
        index  = retry_q[retry_list].pop_front();
        waited = sb.grants_seen[slice][flit.pool] - txns[index].grants_at_retry;
        sb.cov.flow(RspGrant, flit.pool, txns[index].op, waited);
        if (waited > sb.worst_grant_wait) sb.worst_grant_wait = waited;
        // Grants are counted as they arrive, not as the home sent them, so a
        // few may have left before this Retry. Withheld RSP credits delay them
        // without bound, and the check is then skipped, also for a core that
        // held its credits at any time since this Retry.
        if (cfg.core_bp == 0 && rsp_held_cycle < txns[index].retry_cycle &&
            waited > 16 * txns[index].retry_rank + 4) begin
          sb.fail(name(), $sformatf(
                  "retried %s (line %h) granted after %0d grants of its pool, rank %0d",
                  txns[index].op.name(),
                  txns[index].line,
                  waited,
                  txns[index].retry_rank
                  ));
        end
        txns[index].granted = 1;
        txns[index].phase   = TxQueued;
        req_q.push_front(index);
      end
      default: sb.fail(name(), $sformatf("RSP with opcode %s sent to a core", flit.op.name()));
    endcase
  endfunction

  // Atomic operand: one beat, operand in the low W bits, compare value above it
  function void send_operand(int unsigned index, rsp_flit_t flit);
    line_t data;
    line_be_t be;
    int unsigned bytes;
    bytes = txns[index].atom_dw ? 8 : 4;
    data = '0;
    be = '0;
    for (int byte_index = 0; byte_index < bytes; byte_index++) begin
      data[byte_index*8+:8] = txns[index].atom_operand[byte_index*8+:8];
      be[byte_index] = 1'b1;
      if (txns[index].atom_op == AtomCas) begin
        data[(bytes+byte_index)*8+:8] = txns[index].atom_compare[byte_index*8+:8];
        be[bytes+byte_index] = 1'b1;
      end
    end
    push_dat(DatWriteData, flit.src, txn_id_t'(index), flit.dbid, StI, data, 2'b00, 1'b0, -1, 1'b1,
             be);
  endfunction

  // ===========================================================================
  // Data from the home or a forwarding core
  // ===========================================================================

  function void take_dat(dat_flit_t flit);
    int unsigned index;
    line_addr_t line;
    bit one_beat;
    if (dat_free == 0) sb.fail(name(), $sformatf("DAT beat without a credit (txn %0d)", flit.txn));
    else dat_free--;
    dat_owed++;
    if (flit.tgt != node) sb.fail(name(), $sformatf("DAT with tgt %0d", flit.tgt));
    if (flit.op != DatCompData) begin
      sb.fail(name(), $sformatf("DAT %s sent to a core", flit.op.name()));
      return;
    end
    flit.txn = route_txn(flit.txn);
    index = flit.txn;
    if (take_stale($sformatf("CompData beat %0d", flit.beat), index)) return;
    if (probe.exists(index) && txns[index].phase == TxSent) begin
      take_probe_dat(index, flit);
      return;
    end
    if (txns[index].phase != TxSent ||
        !(txns[index].op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqAtomic})) begin
      sb.fail(name(), $sformatf(
              "CompData beat %0d for txn %0d, which waits for no data (%s, %s)",
              flit.beat,
              index,
              txns[index].op.name(),
              txns[index].phase.name()
              ));
      return;
    end
    line = txns[index].line;
    one_beat = (txns[index].op == ReqAtomic);
    if (one_beat && misaligned(index))
      sb.fail(name(), $sformatf("misaligned Atomic at %h answered CompData", txns[index].addr));
    if (txns[index].beats == 2'b00) begin
      if (flit.beat != 1'b0 && !one_beat)
        sb.fail(name(), $sformatf("CompData of line %h starts with beat 1", line));
      if (flit.last != one_beat)
        sb.fail(name(), $sformatf("CompData of line %h: last=%0d on the first beat", line, flit.last
                ));
      txns[index].data_src = flit.src;
      txns[index].gstate = flit.state;
      txns[index].done_dbid = flit.dbid;
      txns[index].latency = sb.cycle - txns[index].sent_cycle;
      partial[index] = 1;
      if (flit.src >= NodeSliceBase) begin
        if (flit.src != home_of(line)) begin
          sb.fail(
              name(), $sformatf(
              "CompData of line %h from node %0d, its home is %0d", line, flit.src, home_of(line)));
        end
      end else if (flit.src >= MaxCores || flit.src == node) begin
        sb.fail(name(), $sformatf("CompData of line %h from node %0d", line, flit.src));
      end
    end else begin
      if (flit.beat != 1'b1 || !flit.last) begin
        sb.fail(name(), $sformatf(
                "CompData of line %h: second beat has beat=%0d last=%0d", line, flit.beat, flit.last
                ));
      end
      if (flit.src != txns[index].data_src || flit.state != txns[index].gstate) begin
        sb.fail(name(), $sformatf("CompData of line %h: beats disagree on src or state", line));
      end
    end
    if (flit.err != RespOk) begin
      sb.fail(name(), $sformatf("CompData of line %h with err %s", line, flit.err.name()));
    end
    txns[index].beats[flit.beat] = 1'b1;
    txns[index].data[flit.beat*BeatWidth+:BeatWidth] = flit.data;
    txns[index].poison[flit.beat] = flit.poison;
    if (flit.last) begin
      partial.delete(index);
      if (one_beat) finish_atomic(index);
      else finish_fill(index);
    end
  endfunction

  function void finish_fill(int unsigned index);
    line_addr_t line;
    moesi_e granted;
    string problem;
    line = txns[index].line;
    granted = txns[index].gstate;
    problem = ref_model.check_delivery(line, txns[index].data, txns[index].poison);
    if (problem != "") sb.fail(name(), problem);
    case (txns[index].op)
      ReqReadShared: begin
        if (!(granted inside {StS, StE})) begin
          sb.fail(name(), $sformatf(
                  "ReadShared of line %h granted %s", line, crw_state_name(granted)));
        end
      end
      default: begin
        if (!(granted inside {StE, StM})) begin
          sb.fail(name(), $sformatf(
                  "%s of line %h granted %s", txns[index].op.name(), line, crw_state_name(granted)
                  ));
        end
      end
    endcase
    if (granted == StM && txns[index].data_src >= NodeSliceBase) begin
      sb.fail(name(), $sformatf("line %h granted M with data from the home", line));
    end
    if (!(granted inside {StS, StE, StM})) granted = StS;
    cover_done(index, 1'b1);
    set_line(line, granted, txns[index].data, txns[index].poison);
    sb.lines_to_core[id]++;
    last_fill_cycle = sb.cycle;
    if (txns[index].data_src >= NodeSliceBase)
      sb.lines_from_slice[txns[index].data_src-NodeSliceBase]++;
    finish_read(index);
  endfunction

  // Common end of ReadShared, ReadUnique and CleanUnique: optional store, CompAck
  function void finish_read(int unsigned index);
    done_t done;
    if (txns[index].store_after && !ref_model.disabled[id]) void'(store(txns[index].line));
    txns[index].phase = TxAckWait;
    txns[index].ack_cycle = sb.cycle + ack_extra +
        ((cfg.ack_delay_max == 0) ? 0 : rng.below(cfg.ack_delay_max + 1));
    if (ack_q.size() > 0 && txns[ack_q[$]].ack_cycle > txns[index].ack_cycle) begin
      txns[index].ack_cycle = txns[ack_q[$]].ack_cycle;
    end
    ack_q.push_back(index);
    if (record) begin
      done = '{op: ReqReadShared, state: StI, default: '0};
      done.op = txns[index].op;
      done.line = txns[index].line;
      done.state = state_of(txns[index].line);
      done.latency = txns[index].latency;
      done.data_src = txns[index].data_src;
      done.poison = txns[index].poison;
      done_q.push_back(done);
    end
  endfunction

  // Atomics need no CompAck; the old value is checked against the reference,
  // which then applies the operation in coherence order
  function void finish_atomic(int unsigned index);
    done_t done;
    logic [63:0] old_value;
    logic [63:0] seen;
    logic [63:0] mask;
    string problem;
    mask = txns[index].atom_dw ? '1 : 64'hFFFF_FFFF;
    seen = txns[index].data[63:0] & mask;
    cover_done(index, 1'b1);
    ref_model.atomic_reply = seen;
    problem = ref_model.atomic(
        crw_ref_model::atom_key(
            id, index
        ),
        txns[index].addr,
        txns[index].atom_op,
        txns[index].atom_dw,
        txns[index].atom_operand,
        txns[index].atom_compare,
        txns[index].poison[0],
        old_value
    );
    if (problem != "") sb.fail(name(), problem);
    if (!txns[index].poison[0] && seen !== (old_value & mask)) begin
      sb.fail(name(), $sformatf(
              "Atomic %s at %h returned %h, expected %h",
              txns[index].atom_op.name(),
              txns[index].addr,
              seen,
              old_value & mask
              ));
    end
    if (txns[index].data[BeatWidth-1:0] >> (txns[index].atom_dw ? 64 : 32) != '0) begin
      sb.fail(name(), $sformatf(
              "Atomic CompData at %h has nonzero bits above the old value", txns[index].addr));
    end
    if (txns[index].gstate != StI) begin
      sb.fail(name(), $sformatf("Atomic CompData in state %s", crw_state_name(txns[index].gstate)));
    end
    if (record) begin
      done = '{op: ReqReadShared, state: StI, default: '0};
      done.op = ReqAtomic;
      done.line = txns[index].line;
      done.state = StI;
      done.latency = txns[index].latency;
      done.data_src = txns[index].data_src;
      done.poison = txns[index].poison;
      done_q.push_back(done);
    end
    free_txn(index);
  endfunction

  // WriteData may wait after its DBID; the writeback tracker holds meanwhile
  function void run_wdata();
    while (wdata_q.size() > 0 && txns[wdata_q[0]].ack_cycle <= sb.cycle) begin
      int unsigned index;
      index = wdata_q.pop_front();
      push_dat(DatWriteData, home_of(txns[index].line), txn_id_t'(index), txns[index].done_dbid,
               StI, txns[index].buf_data, txns[index].buf_poison, txns[index].buf_cancel,
               int'(index), 1'b0, '1);
    end
  endfunction

  function void run_acks();
    while (ack_q.size() > 0 && txns[ack_q[0]].ack_cycle <= sb.cycle) begin
      push_ack(ack_q.pop_front());
    end
  endfunction

  function void push_ack(int unsigned index);
    rsp_flit_t rsp;
    rsp = '0;
    rsp.op = RspCompAck;
    rsp.src = node;
    rsp.tgt = home_of(txns[index].line);
    rsp.txn = sent_txn(index);
    rsp.dbid = txns[index].done_dbid;
    push_rsp(rsp, int'(index));
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  function void make_traffic();
    line_addr_t  line;
    int unsigned roll;
    if (pool.size() == 0) return;
    if (stream_fresh) begin
      while (busy < stream_depth && stream_next < pool.size()) begin
        if (read_shared(pool[stream_next]) < 0) break;
        stream_next++;
      end
      return;
    end
    if (stream_reads) begin
      for (int attempt = 0; attempt < 4 && busy < stream_depth; attempt++) begin
        line = pool[rng.below(pool.size())];
        if (!line_busy(line) && state_of(line) == StI) void'(read_shared(line));
      end
      return;
    end
    if (!rng.percent(cfg.issue_pct) || busy >= cfg.max_outstanding) return;
    if (cache.num() > cfg.cache_lines) begin
      line_addr_t held[$];
      foreach (cache[key]) held.push_back(key);
      void'(evict(held[rng.below(held.size())]));
      return;
    end
    line = pool[rng.below(pool.size())];
    if (line_busy(line)) return;
    if (cfg.atomic_pct > 0 && rng.percent(cfg.atomic_pct)) begin
      random_atomic(line);
      return;
    end
    roll = rng.below(100);
    case (state_of(
        line
    ))
      StI: begin
        if (roll < cfg.store_pct) void'(read_unique(line, 1'b1));
        else void'(read_shared(line));
      end
      StS: begin
        if (roll < cfg.store_pct / 2) void'(clean_unique(line, 1'b1));
        else if (roll < 70) void'(evict(line));
      end
      StE: begin
        if (roll < cfg.store_pct) void'(store(line));
        else void'(evict(line));
      end
      StO: void'(write_back(line));
      StM: begin
        if (roll < cfg.store_pct) void'(store(line));
        else void'(write_back(line));
      end
      default: ;
    endcase
  endfunction

  // Aligned operand of either width, any listed operation
  function void random_atomic(line_addr_t line);
    atom_op_e ops[$] = '{
        AtomAdd,
        AtomAnd,
        AtomOr,
        AtomXor,
        AtomSwap,
        AtomCas,
        AtomSmin,
        AtomSmax,
        AtomUmin,
        AtomUmax
    };
    logic dw;
    addr_t addr;
    dw   = rng.percent(50);
    addr = crw_line_addr(line) | addr_t'(dw ? rng.below(8) * 8 : rng.below(16) * 4);
    void'(atomic(
        addr,
        ops[rng.below(
            ops.size()
        )],
        dw,
        {
          rng.below(1 << 16), rng.below(1 << 16)
        },
        {
          32'h0, rng.below(4)
        }
    ));
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  function void drive(bit in_reset);
    port_in_t port;
    port = '0;
    if (in_reset || stalled) begin
      vif.core_in[id] = port;
      return;
    end

    if (traffic) make_traffic();
    while (!hold_rsp_credits && rsp_in_q.size() > 0 && rsp_in_ready[0] <= sb.cycle) begin
      void'(rsp_in_ready.pop_front());
      rsp_free++;
      take_rsp(rsp_in_q.pop_front());
    end
    run_snoops();
    run_acks();
    run_wdata();

    // REQ
    if (req_q.size() > 0 && req_credits > 0 && !hold_requests) begin
      int unsigned index;
      index = req_q.pop_front();
      port.req_valid = 1'b1;
      port.req = make_req(index);
      req_credits--;
      txns[index].phase = TxSent;
      txns[index].sent_cycle = sb.cycle;
      sent_reqs++;
      sb.requests_sent++;
    end

    // RSP
    // With hold_rsp set, every RSP message (SnpResp and CompAck alike) waits
    if (rsp_q.size() > 0 && rsp_credits > 0 && !hold_rsp) begin
      int finish;
      port.rsp_valid = 1'b1;
      port.rsp = rsp_q.pop_front();
      if (port.rsp.op == RspCompAck) last_ack_sent = sb.cycle;
      finish = rsp_q_txn.pop_front();
      rsp_credits--;
      if (finish >= 0) begin
        line_addr_t line;
        line = txns[finish].line;
        free_txn(finish);
        if (auto_drop) void'(silent_drop(line));
      end
    end

    // DAT
    // With split_dat set, the beats after a first beat wait until the test clears it.
    // Forwarded CompData and DAT for the home spend credits of their own, so the oldest beat
    // whose counter has a credit goes and a forward never holds back the home's DAT.
    if (dat_q.size() > 0 && !(split_dat && split_dat_held)) begin
      int finish;
      int pick;
      bit seen[2];
      pick = -1;
      seen = '{0, 0};
      foreach (dat_q[index]) begin
        bit fwd;
        fwd = is_forward(dat_q[index]);
        if (seen[fwd]) continue;
        seen[fwd] = 1;
        if (fwd ? fwd_credits > 0 : dat_credits > 0) begin
          pick = index;
          break;
        end
      end
      if (pick >= 0) begin
        port.dat_valid = 1'b1;
        port.dat = dat_q[pick];
        dat_q.delete(pick);
        split_dat_held = !port.dat.last;
        finish = dat_q_txn[pick];
        dat_q_txn.delete(pick);
        if (port.dat.op == DatCompData && port.dat.beat == 1'b0 && fwd_arrivals.size() > 0) begin
          last_fwd_hold = sb.cycle - fwd_arrivals.pop_front();
        end
        if (is_forward(port.dat)) fwd_credits--;
        else dat_credits--;
        if (finish >= 0) free_txn(finish);
      end
    end

    // credit returns, withheld at random
    if (snp_owed > 0 && !hold_snp_credits && !rng.percent(cfg.core_bp)) begin
      port.snp_credit = 1'b1;
      snp_owed--;
      snp_free++;
    end
    if (hold_rsp_credits) rsp_held_cycle = sb.cycle;
    if (rsp_owed > 0 && !hold_rsp_credits && !rng.percent(cfg.core_bp)) begin
      port.rsp_credit = 1'b1;
      rsp_owed--;
      rsp_free++;
    end
    if (dat_owed > 0 && !hold_dat_credits && !rng.percent(cfg.core_bp)) begin
      port.dat_credit = 1'b1;
      dat_owed--;
      dat_free++;
    end

    vif.core_in[id] = port;
  endfunction

  function void sample (bit in_reset);
    port_out_t port;
    port = vif.core_out[id];
    if (in_reset) return;
    if (port.req_credit) begin
      req_credits++;
      if (first_credit < 0) first_credit = longint'(sb.cycle);
      if (req_credits > cfg.home_req_depth)
        sb.fail(name(), $sformatf("holds %0d REQ credits", req_credits));
    end
    if (port.rsp_credit) begin
      rsp_credits++;
      if (rsp_credits > cfg.home_rsp_depth)
        sb.fail(name(), $sformatf("holds %0d RSP credits", rsp_credits));
    end
    if (port.dat_credit) begin
      dat_credits++;
      if (dat_credits > cfg.home_dat_depth)
        sb.fail(name(), $sformatf("holds %0d DAT credits", dat_credits));
    end
    if (port.fwd_credit) begin
      fwd_credits++;
      if (fwd_credits > HomeFwdDepth)
        sb.fail(name(), $sformatf("holds %0d FWD credits", fwd_credits));
    end
    if (port.snp_valid) take_snoop(port.snp);
    if (port.rsp_valid) begin
      // A delayed core, or one that holds its RSP credits, keeps the message
      // and its credit in its buffer until it consumes it
      if (rsp_delay > 0 || rsp_in_q.size() > 0 || hold_rsp_credits) begin
        if (rsp_free == 0)
          sb.fail(name(), $sformatf("RSP %s without a credit", port.rsp.op.name()));
        else rsp_free--;
        rsp_in_q.push_back(port.rsp);
        rsp_in_ready.push_back(sb.cycle + rsp_delay);
      end else begin
        take_rsp(port.rsp);
      end
    end
    if (port.dat_valid) take_dat(port.dat);
  endfunction

  // A message for a transaction lost in a reset of the core is sunk. Its
  // transaction ID is never used again, so it cannot be taken for a new one.
  function bit take_stale(string what, int index);
    if (index >= 0 && (txns[index].phase != TxFree || !stale.exists(index))) return 0;
    stale_messages++;
    sb.note(name(), $sformatf("%s for txn %0d, lost in the core's reset, sunk", what, index));
    return 1;
  endfunction

  // A core that the home has snoop-disabled is reset by software. What it
  // still waits for is lost at the home, so its model starts again empty.
  // The snoops and responses it held are sunk and their credits returned,
  // because the home counts them as consumed.
  // A core that stays disabled after its reset keeps the lines it owned
  // poisoned at the home, so with keep_disabled set the reference model is
  // not relaxed for them.
  function void abandon(bit keep_disabled = 0);
    foreach (txns[index]) begin
      if (txns[index].phase != TxFree) begin
        sb.note(name(), $sformatf(
                "txn %0d %s of line %h abandoned", index, txns[index].op.name(), txns[index].line));
        stale[index] = 1;
      end
    end
    foreach (retry_q[list]) begin
      if (retry_q[list].size() == 0) continue;
      if (!stale_grants.exists(list)) stale_grants[list] = 0;
      stale_grants[list] += retry_q[list].size();
    end
    snp_owed += snp_q.size();
    rsp_owed += rsp_in_q.size();
    if (!keep_disabled) begin
      foreach (cache[line]) begin
        if (crw_is_dirty(cache[line].state)) ref_model.lost_value(line);
      end
      ref_model.core_reset(id);
    end
    foreach (cache[line]) ref_model.forget(id, line);
    cache.delete();
    line_txn.delete();
    foreach (txns[index]) txns[index].phase = TxFree;
    busy = 0;
    req_q.delete();
    rsp_q.delete();
    rsp_q_txn.delete();
    dat_q.delete();
    dat_q_txn.delete();
    snp_q.delete();
    ack_q.delete();
    wdata_q.delete();
    foreach (retry_q[index]) retry_q[index].delete();
    rsp_in_q.delete();
    rsp_in_ready.delete();
    partial.delete();
    held_operands.delete();
    traffic = 0;
  endfunction

  // Messages left half done at the end of a test
  function void final_check();
    foreach (partial[index])
    sb.fail(name(), $sformatf("CompData for txn %0d stopped after one beat", index));
    foreach (txns[index]) begin
      if (txns[index].phase != TxFree) begin
        sb.fail(name(), $sformatf(
                "txn %0d %s of line %h never completed (phase %s)",
                index,
                txns[index].op.name(),
                txns[index].line,
                txns[index].phase.name()
                ));
      end
    end
  endfunction
endclass
