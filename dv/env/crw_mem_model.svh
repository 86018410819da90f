// =============================================================================
// crw_mem_model.svh : AXI4 memory subordinate of one slice
// =============================================================================

class crw_mem_model;
  typedef struct {
    axi_id_t         id;
    line_addr_t      line;
    longint unsigned ready;
    int unsigned     sent;
    line_t           data;
    logic [1:0]      poison;
    axi_resp_e       resp[BeatsPerLine];
  } read_t;

  typedef struct {
    axi_id_t    id;
    line_addr_t line;
  } aw_t;

  typedef struct {
    axi_id_t         id;
    line_addr_t      line;
    longint unsigned ready;
    axi_resp_e       resp;
  } b_t;

  int unsigned            slice;
  crw_tb_cfg              cfg;
  crw_scoreboard          sb;
  crw_ref_model           ref_model;
  crw_rng                 rng;
  crw_rng                 latency_rng;
  virtual crw_tb_if       vif;

  line_t                  store             [line_addr_t];
  logic             [1:0] store_poison      [line_addr_t];
  bit                     store_lost        [line_addr_t];
  int unsigned            force_error       [line_addr_t];
  int unsigned            force_poison      [line_addr_t];
  bit                     error_lines       [line_addr_t];

  read_t                  reads             [          $];
  aw_t                    aw_q              [          $];
  axi_w_t                 w_q               [          $];
  b_t                     b_q               [          $];
  int unsigned            writes_open;
  int unsigned            writing           [line_addr_t];
  bit                     read_ids          [   axi_id_t];
  bit                     write_ids         [   axi_id_t];

  axi_rsp_t               rsp;
  int                     r_pick;
  int                     b_pick;
  axi_req_t               last_req;
  axi_rsp_t               last_rsp;
  bit                     home_ready;
  int unsigned            extra_latency;

  // Test holds: AW and W not ready, and R paused after a first beat
  bit                     hold_aw;
  bit                     hold_w;
  bit                     split_r;
  bit                     split_r_held;

  // counters
  longint unsigned        reads_accepted;
  longint unsigned        writes_accepted;
  longint unsigned        read_errors;
  longint unsigned        write_errors;
  longint unsigned        reads_overtaking;
  longint unsigned        writes_overtaking;
  int unsigned            max_reads_open;
  longint unsigned        open_sum;
  longint unsigned        open_cycles;

  function new(int unsigned slice, crw_tb_cfg cfg, crw_scoreboard sb, virtual crw_tb_if vif);
    this.slice = slice;
    this.cfg = cfg;
    this.sb = sb;
    this.ref_model = sb.ref_model;
    this.vif = vif;
    rng = new(cfg.stream("mem", slice));
    latency_rng = new(cfg.stream("mem_latency", slice));
    reset();
  endfunction

  function string name();
    return $sformatf("mem%0d", slice);
  endfunction

  // In-flight transactions die with the manager; the backing store stays
  function void reset();
    reads.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    writes_open = 0;
    writing.delete();
    read_ids.delete();
    write_ids.delete();
    rsp = '0;
    r_pick = -1;
    b_pick = -1;
    last_req = '0;
    last_rsp = '0;
  endfunction

  function line_t peek(line_addr_t line);
    if (store.exists(line)) return store[line];
    return crw_pattern(line, cfg.pattern_seed);
  endfunction

  function logic [1:0] peek_poison(line_addr_t line);
    if (store_poison.exists(line)) return store_poison[line];
    return 2'b00;
  endfunction

  // The latency draws come from their own stream, so a run with a fixed
  // latency makes exactly the draws it made before the range existed
  function int unsigned read_latency();
    if (cfg.mem_latency_max <= cfg.mem_latency) return cfg.mem_latency;
    return latency_rng.between(cfg.mem_latency, cfg.mem_latency_max);
  endfunction

  function int unsigned write_latency();
    if (cfg.mem_wr_latency_max <= cfg.mem_wr_latency) return cfg.mem_wr_latency;
    return latency_rng.between(cfg.mem_wr_latency, cfg.mem_wr_latency_max);
  endfunction

  function bit idle();
    return reads.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && writes_open == 0;
  endfunction

  function int unsigned reads_open();
    return reads.size();
  endfunction

  // ===========================================================================
  // Address channels
  // ===========================================================================

  function bit check_ax(axi_ax_t ax, string what);
    bit good;
    good = 1;
    if (ax.len != 8'd1 || ax.size != 3'd5 || ax.burst != AxiBurstIncr) begin
      sb.fail(name(), $sformatf(
              "%s %h: len %0d size %0d burst %0d, expected a two-beat INCR line burst",
              what,
              ax.addr,
              ax.len,
              ax.size,
              ax.burst
              ));
      good = 0;
    end
    if (ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'd0 || ax.qos != 4'd0) begin
      sb.fail(name(), $sformatf(
              "%s %h: lock %0d cache %b prot %0d qos %0d",
              what,
              ax.addr,
              ax.lock,
              ax.cache,
              ax.prot,
              ax.qos
              ));
    end
    if (ax.addr[5:0] != 6'd0) begin
      sb.fail(name(), $sformatf("%s %h is not line-aligned", what, ax.addr));
      good = 0;
    end
    if (int'(slice_hash(ax.addr)) != slice) begin
      sb.fail(name(), $sformatf("%s %h belongs to slice %0d", what, ax.addr, slice_hash(ax.addr)));
    end
    return good;
  endfunction

  function void accept_read(axi_ax_t ax);
    read_t entry;
    line_addr_t line;
    logic [1:0] bad;
    void'(check_ax(ax, "AR"));
    line = ax.addr[AddrWidth-1:LineOffWidth];
    sb.cov.note_mem_read(line);
    if (read_ids.exists(ax.id))
      sb.fail(name(), $sformatf("AR ID %0d reused while outstanding", ax.id));
    if (ax.id >= CrwCfgFull.MemRd) sb.fail(name(), $sformatf("AR ID %0d out of range", ax.id));
    if (writing.exists(line))
      sb.fail(name(), $sformatf("AR of line %h while a write of it is in flight", line));
    read_ids[ax.id] = 1;
    entry.id = ax.id;
    entry.line = line;
    entry.ready = sb.cycle + read_latency() + extra_latency;
    entry.sent = 0;
    entry.data = peek(line);
    entry.poison = peek_poison(line);
    entry.resp[0] = AxiRespOkay;
    entry.resp[1] = AxiRespOkay;
    bad = 2'b00;
    if (force_error.exists(line) || rng.per10k(cfg.mem_rd_err)) begin
      if (force_error.exists(line)) begin
        if (--force_error[line] == 0) force_error.delete(line);
      end
      bad = 2'(rng.between(1, 3));
      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        if (bad[beat]) begin
          entry.resp[beat] = rng.percent(50) ? AxiRespSlvErr : AxiRespDecErr;
          entry.data[beat*BeatWidth+:BeatWidth] = rng.line_value() [BeatWidth-1:0];
        end
      end
      read_errors++;
      error_lines[line] = 1;
      ref_model.mem_read_error(line);
      sb.note(name(), $sformatf("read error on line %h beats %b", line, bad));
    end
    if (force_poison.exists(line) || rng.per10k(cfg.mem_rd_poison)) begin
      if (force_poison.exists(line)) begin
        if (--force_poison[line] == 0) force_poison.delete(line);
      end
      entry.poison |= 2'(rng.between(1, 3));
      ref_model.mem_read_error(line);
    end
    if (entry.poison != 2'b00 && !ref_model.golden[line].maybe_poison)
      ref_model.mem_read_error(line);
    reads.push_back(entry);
    reads_accepted++;
    if (reads.size() > max_reads_open) max_reads_open = reads.size();
  endfunction

  function void accept_write(axi_ax_t ax);
    aw_t entry;
    line_addr_t line;
    void'(check_ax(ax, "AW"));
    line = ax.addr[AddrWidth-1:LineOffWidth];
    if (write_ids.exists(ax.id))
      sb.fail(name(), $sformatf("AW ID %0d reused while outstanding", ax.id));
    if (ax.id >= CrwCfgFull.MemWr) sb.fail(name(), $sformatf("AW ID %0d out of range", ax.id));
    foreach (reads[index]) begin
      if (reads[index].line == line)
        sb.fail(name(), $sformatf("AW of line %h while a read of it is outstanding", line));
    end
    if (writing.exists(line))
      sb.fail(name(), $sformatf("second AW of line %h while a write of it is in flight", line));
    write_ids[ax.id] = 1;
    if (writing.exists(line)) writing[line]++;
    else writing[line] = 1;
    entry.id   = ax.id;
    entry.line = line;
    aw_q.push_back(entry);
    writes_open++;
    writes_accepted++;
  endfunction

  // Pair write beats with addresses in order, two beats per burst
  function void bind_writes();
    while (aw_q.size() > 0 && w_q.size() >= 2) begin
      aw_t entry;
      axi_w_t low;
      axi_w_t high;
      line_t data;
      logic [1:0] poison;
      b_t done;
      string problem;
      entry = aw_q.pop_front();
      low   = w_q.pop_front();
      high  = w_q.pop_front();
      if (low.last || !high.last)
        sb.fail(name(), $sformatf(
                "W of line %h: last flags %0d %0d", entry.line, low.last, high.last));
      if (low.strb != '1 || high.strb != '1)
        sb.fail(name(), $sformatf("W of line %h with partial strobes", entry.line));
      data = {high.data, low.data};
      poison = {high.user[0], low.user[0]};
      problem = ref_model.check_mem_write(entry.line, data, poison);
      if (problem != "") sb.fail(name(), problem);
      done.id = entry.id;
      done.line = entry.line;
      done.ready = sb.cycle + write_latency();
      done.resp = AxiRespOkay;
      if (rng.per10k(cfg.mem_wr_err)) begin
        done.resp = rng.percent(50) ? AxiRespSlvErr : AxiRespDecErr;
        write_errors++;
        ref_model.mem_write_error(entry.line);
        store_lost[entry.line] = 1;
        sb.note(name(), $sformatf("write error on line %h, data dropped", entry.line));
      end else begin
        store[entry.line] = data;
        store_poison[entry.line] = poison;
        store_lost.delete(entry.line);
      end
      b_q.push_back(done);
    end
  endfunction

  // ===========================================================================
  // Response choice
  // ===========================================================================

  // Oldest ready burst of each ID is eligible; a started burst finishes first
  // unless beats may interleave.
  function int pick_read();
    int eligible[$];
    bit seen[axi_id_t];
    if (!cfg.mem_interleave) begin
      foreach (reads[index]) if (reads[index].sent > 0) return index;
    end
    foreach (reads[index]) begin
      if (seen.exists(reads[index].id)) continue;
      seen[reads[index].id] = 1;
      if (reads[index].ready <= sb.cycle) eligible.push_back(index);
    end
    if (eligible.size() == 0) return -1;
    if (!cfg.mem_reorder && !cfg.mem_interleave) return eligible[0];
    return eligible[rng.below(eligible.size())];
  endfunction

  function int pick_write();
    int eligible[$];
    bit seen[axi_id_t];
    foreach (b_q[index]) begin
      if (seen.exists(b_q[index].id)) continue;
      seen[b_q[index].id] = 1;
      if (b_q[index].ready <= sb.cycle) eligible.push_back(index);
    end
    if (eligible.size() == 0) return -1;
    if (!cfg.mem_reorder) return eligible[0];
    return eligible[rng.below(eligible.size())];
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  function void drive(bit in_reset);
    if (in_reset) begin
      rsp = '0;
      vif.mem_rsp[slice] = rsp;
      return;
    end

    rsp.ar_ready = (reads.size() < CrwCfgFull.MemRd) && !rng.percent(cfg.mem_bp);
    rsp.aw_ready = (writes_open < CrwCfgFull.MemWr) && !rng.percent(cfg.mem_bp) && !hold_aw;
    rsp.w_ready  = (w_q.size() < 4 * CrwCfgFull.MemWr) && !rng.percent(cfg.mem_bp) && !hold_w;

    // R holds its beat until taken
    if (!rsp.r_valid && !(split_r && split_r_held)) begin
      r_pick = pick_read();
      if (r_pick >= 0) begin
        int unsigned beat;
        beat = reads[r_pick].sent;
        rsp.r_valid = 1'b1;
        rsp.r.id = reads[r_pick].id;
        rsp.r.data = reads[r_pick].data[beat*BeatWidth+:BeatWidth];
        rsp.r.resp = reads[r_pick].resp[beat];
        rsp.r.last = (beat == BeatsPerLine - 1);
        rsp.r.user = reads[r_pick].poison[beat];
      end
    end

    if (!rsp.b_valid) begin
      b_pick = pick_write();
      if (b_pick >= 0) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = b_q[b_pick].id;
        rsp.b.resp = b_q[b_pick].resp;
      end
    end

    vif.mem_rsp[slice] = rsp;
  endfunction

  function void sample (bit in_reset);
    axi_req_t req;
    req = vif.mem_req[slice];
    if (in_reset || !home_ready) begin
      if (req.ar_valid || req.aw_valid || req.w_valid) begin
        sb.fail(name(),
                in_reset ? "valid asserted during reset" : "valid asserted before the reset-time walk ended");
      end
    end
    if (in_reset) begin
      last_req = '0;
      last_rsp = '0;
      return;
    end

    // valid stays up and the payload holds until the handshake
    if (last_req.ar_valid && !last_rsp.ar_ready && (!req.ar_valid || req.ar != last_req.ar)) begin
      sb.fail(name(), "AR dropped or changed before its handshake");
    end
    if (last_req.aw_valid && !last_rsp.aw_ready && (!req.aw_valid || req.aw != last_req.aw)) begin
      sb.fail(name(), "AW dropped or changed before its handshake");
    end
    if (last_req.w_valid && !last_rsp.w_ready && (!req.w_valid || req.w != last_req.w)) begin
      sb.fail(name(), "W dropped or changed before its handshake");
    end

    if (req.ar_valid && rsp.ar_ready) accept_read(req.ar);
    if (req.aw_valid && rsp.aw_ready) accept_write(req.aw);
    if (req.w_valid && rsp.w_ready) w_q.push_back(req.w);
    bind_writes();

    if (rsp.r_valid && req.r_ready) begin
      split_r_held = !rsp.r.last;
      reads[r_pick].sent++;
      if (reads[r_pick].sent == BeatsPerLine) begin
        if (r_pick > 0) reads_overtaking++;
        read_ids.delete(reads[r_pick].id);
        reads.delete(r_pick);
      end
      rsp.r_valid = 1'b0;
      r_pick = -1;
    end
    if (rsp.b_valid && req.b_ready) begin
      line_addr_t line;
      line = b_q[b_pick].line;
      if (b_pick > 0) writes_overtaking++;
      write_ids.delete(b_q[b_pick].id);
      if (--writing[line] == 0) writing.delete(line);
      b_q.delete(b_pick);
      writes_open--;
      rsp.b_valid = 1'b0;
      b_pick = -1;
    end

    open_sum += reads.size();
    open_cycles++;
    last_req = req;
    last_rsp = rsp;
  endfunction

  function void final_check();
    if (w_q.size() > 0)
      sb.fail(name(), $sformatf("%0d write beats without an address", w_q.size()));
    if (aw_q.size() > 0)
      sb.fail(name(), $sformatf("%0d write addresses without data", aw_q.size()));
  endfunction
endclass
