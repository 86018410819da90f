// =============================================================================
// crw_axi_master.svh : AXI4 manager model of one I/O port
// =============================================================================

typedef class crw_axi_loopback;

class crw_axi_master;
  typedef struct {
    line_addr_t  line;
    int unsigned low;
    int unsigned high;
    logic [1:0]  line_beat;
  } lane_t;

  typedef struct {
    bit              write;
    int unsigned     uid;
    axi_id_t         id;
    addr_t           addr;
    int unsigned     beats;
    logic [2:0]      size;
    axi_burst_e      burst;
    bit              lock;
    beat_t           data[$];
    beat_be_t        strb[$];
    bit              user[$];
    lane_t           lanes[$];
    longint unsigned issued;
    longint unsigned ready_at;
    int unsigned     handles[$];
    bit              w_done;
    bit              malformed;
    int              wlast_beat;
    int unsigned     watch;
  } op_t;

  typedef struct {
    bit              write;
    axi_id_t         id;
    addr_t           addr;
    beat_t           data[$];
    axi_resp_e       resp[$];
    logic            user[$];
    longint unsigned issued;
    longint unsigned finished;
  } done_t;

  int unsigned      port;
  crw_tb_cfg        cfg;
  crw_scoreboard    sb;
  crw_ref_model     ref_model;
  crw_rng           rng;
  virtual crw_tb_if vif;
  crw_axi_loopback  loopback;

  // knobs
  int unsigned      ready_bp;
  int unsigned      valid_gap_pct;
  int unsigned      valid_gap_max;
  bit               check_holders;

  op_t              ar_q                 [          $];
  op_t              aw_q                 [          $];
  op_t              w_q                  [          $];
  int unsigned      w_beat;
  op_t              rd_open              [   axi_id_t]          [          $];
  op_t              wr_open              [   axi_id_t]          [          $];
  done_t            rd_part              [   axi_id_t];
  done_t            done_q               [          $];
  bit               w_sent[int unsigned];
  int unsigned      writers              [line_addr_t][longint];
  axi_req_t         req;
  axi_rsp_t         last_rsp;
  axi_req_t         last_req;
  int unsigned      ar_gap;
  int unsigned      aw_gap;
  int unsigned      w_gap;
  int unsigned      next_uid;

  longint unsigned  ar_accepted;
  longint unsigned  aw_accepted;
  longint unsigned  w_accepted;
  longint unsigned  r_seen;
  longint unsigned  b_seen;
  longint unsigned  beats_checked;
  longint unsigned  beats_poisoned;
  longint unsigned  slverr_beats;
  int unsigned      open_ops;

  function new(int unsigned port, crw_tb_cfg cfg, crw_scoreboard sb, virtual crw_tb_if vif);
    int unsigned value;
    this.port = port;
    this.cfg = cfg;
    this.sb = sb;
    this.ref_model = sb.ref_model;
    this.vif = vif;
    rng = new(cfg.stream("io", port));
    ready_bp = 0;
    valid_gap_pct = 0;
    valid_gap_max = 0;
    check_holders = 1;
    if ($value$plusargs("io_bp=%d", value)) ready_bp = value;
    if ($value$plusargs("io_gap_pct=%d", value)) valid_gap_pct = value;
    if ($value$plusargs("io_gap_max=%d", value)) valid_gap_max = value;
    if ($test$plusargs("io_loopback"))
      loopback = new(cfg.stream("io_loopback", port), longint'(cfg.pattern_seed));
    reset();
  endfunction

  function string name();
    return $sformatf("io%0d", port);
  endfunction

  function void reset();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    w_beat = 0;
    foreach (rd_open[id]) begin
      foreach (rd_open[id][index]) ref_model.io_watch_end(rd_open[id][index].watch);
    end
    rd_open.delete();
    wr_open.delete();
    rd_part.delete();
    w_sent.delete();
    writers.delete();
    req = '0;
    last_req = '0;
    last_rsp = '0;
    ar_gap = 0;
    aw_gap = 0;
    w_gap = 0;
    open_ops = 0;
    if (loopback != null) loopback.reset();
  endfunction

  function bit idle();
    return open_ops == 0 && ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0;
  endfunction

  // ===========================================================================
  // Burst address map
  // ===========================================================================

  // Beat addresses and byte lanes of AXI4, with the bridge's burst lengths
  static function void beat_lanes(addr_t start, int unsigned beats, logic [2:0] size,
                                  axi_burst_e burst, int unsigned beat, output addr_t addr,
                                  output int unsigned low, output int unsigned high);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned boundary;
    longint unsigned offset;
    bytes   = longint'(1) << size;
    aligned = (longint'(start) / bytes) * bytes;
    case (burst)
      AxiBurstFixed: addr = start;
      AxiBurstWrap: begin
        wrap_bytes = bytes * beats;
        boundary = (longint'(start) / wrap_bytes) * wrap_bytes;
        offset = (longint'(start) - boundary + beat * bytes) % wrap_bytes;
        addr = addr_t'(boundary + offset);
      end
      default: addr = (beat == 0) ? start : addr_t'(aligned + beat * bytes);
    endcase
    low  = addr % BeatBytes;
    high = ((longint'(addr) / bytes) * bytes + bytes - 1) % BeatBytes;
    if (bytes == BeatBytes) high = BeatBytes - 1;
  endfunction

  // A burst outside the shapes the bridge accepts issues no request
  static function bit malformed_shape(addr_t addr, int unsigned beats, logic [2:0] size,
                                      logic [1:0] burst);
    if (burst == 2'b11 || size > 3'd5) return 1;
    if (burst == AxiBurstWrap) begin
      if (!(beats inside {2, 4, 8, 16})) return 1;
      if (addr % (longint'(1) << size) != 0) return 1;
    end
    if (burst == AxiBurstFixed && beats > 16) return 1;
    return 0;
  endfunction

  function void map_lanes(ref op_t op);
    op.lanes.delete();
    op.malformed = malformed_shape(op.addr, op.beats, op.size, op.burst);
    if (op.malformed) return;
    for (int beat = 0; beat < op.beats; beat++) begin
      addr_t addr;
      lane_t lane;
      beat_lanes(op.addr, op.beats, op.size, op.burst, beat, addr, lane.low, lane.high);
      lane.line = addr[AddrWidth-1:LineOffWidth];
      lane.line_beat = addr[5];
      op.lanes.push_back(lane);
    end
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  function longint stream_of(axi_id_t id);
    return longint'(port) * 64 + longint'(id);
  endfunction

  // Writes queued or open on each line, by AXI ID
  function void count_writer(op_t op, int step);
    bit seen[line_addr_t];
    foreach (op.lanes[beat]) begin
      line_addr_t line;
      line = op.lanes[beat].line;
      if (seen.exists(line)) continue;
      seen[line] = 1;
      if (step > 0) writers[line][stream_of(op.id)]++;
      else if (--writers[line][stream_of(op.id)] == 0) begin
        writers[line].delete(stream_of(op.id));
        if (writers[line].num() == 0) writers.delete(line);
      end
    end
  endfunction

  // A write from another ID is queued or open on the line
  function bit written_by_other(line_addr_t line, longint stream);
    if (!writers.exists(line)) return 0;
    foreach (writers[line][other]) if (other != stream) return 1;
    return 0;
  endfunction

  function void queue_op(op_t op);
    op.uid = next_uid++;
    map_lanes(op);
    if (op.write) count_writer(op, 1);
    if (op.write) begin
      aw_q.push_back(op);
      w_q.push_back(op);
    end else begin
      ar_q.push_back(op);
    end
    open_ops++;
  endfunction

  function void read_burst(axi_id_t id, addr_t addr, int unsigned beats, logic [2:0] size,
                           axi_burst_e burst, bit lock);
    op_t op;
    op.wlast_beat = -1;
    op.write = 0;
    op.id = id;
    op.addr = addr;
    op.beats = beats;
    op.size = size;
    op.burst = burst;
    op.lock = lock;
    queue_op(op);
  endfunction

  // Strobes outside the lanes of a beat are cleared, as AXI4 requires
  function void write_burst(axi_id_t id, addr_t addr, logic [2:0] size, axi_burst_e burst, bit lock,
                            beat_t data[$], beat_be_t strb[$], bit user[$],
                            int wlast_beat = -1, bit stray = 0);
    op_t op;
    op.wlast_beat = wlast_beat;
    op.write = 1;
    op.id = id;
    op.addr = addr;
    op.beats = data.size();
    op.size = size;
    op.burst = burst;
    op.lock = lock;
    op.data = data;
    op.strb = strb;
    op.user = user;
    while (op.user.size() < op.beats) op.user.push_back(1'b0);
    map_lanes(op);
    foreach (op.lanes[beat]) begin
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (lane < op.lanes[beat].low || lane > op.lanes[beat].high) op.strb[beat][lane] = stray;
      end
    end
    queue_op(op);
  endfunction

  // Whole-beat INCR bursts
  function void read(axi_id_t id, addr_t addr, int unsigned beats, bit exact);
    read_burst(id, addr, beats, 3'd5, AxiBurstIncr, 1'b0);
  endfunction

  function void write(axi_id_t id, addr_t addr, beat_t data[$], beat_be_t strb[$]);
    bit user[$];
    write_burst(id, addr, 3'd5, AxiBurstIncr, 1'b0, data, strb, user);
  endfunction

  function axi_ax_t make_ax(op_t op);
    axi_ax_t ax;
    ax = '0;
    ax.id = op.id;
    ax.addr = op.addr;
    ax.len = 8'(op.beats - 1);
    ax.size = op.size;
    ax.burst = op.burst;
    ax.lock = op.lock;
    ax.cache = 4'(rng.below(16));
    ax.prot = 3'(rng.below(8));
    ax.qos = 4'(rng.below(16));
    return ax;
  endfunction

  function int unsigned gap();
    if (valid_gap_max == 0 || !rng.percent(valid_gap_pct)) return 0;
    return rng.between(1, valid_gap_max);
  endfunction

  // ===========================================================================
  // Writes in coherence order
  // ===========================================================================

  // Lines of an INCR or WRAP burst get the union of their strobes, and a
  // FIXED burst one write per beat
  function void begin_write(ref op_t op);
    line_addr_t       lines  [          $];
    line_be_t         mask   [line_addr_t];
    line_t            data   [line_addr_t];
    logic       [1:0] poison [line_addr_t];
    longint           stream;
    stream = stream_of(op.id);
    op.handles.delete();
    if (op.malformed) return;
    for (int beat = 0; beat < op.beats; beat++) begin
      line_addr_t  line;
      int unsigned base;
      line = op.lanes[beat].line;
      base = op.lanes[beat].line_beat * BeatBytes;
      if (!mask.exists(line)) begin
        lines.push_back(line);
        mask[line]   = '0;
        data[line]   = '0;
        poison[line] = 2'b00;
      end
      for (int lane = op.lanes[beat].low; lane <= op.lanes[beat].high; lane++) begin
        if (op.strb[beat][lane]) begin
          mask[line][base+lane] = 1'b1;
          data[line][(base+lane)*8+:8] = op.data[beat][lane*8+:8];
          if (op.user[beat]) poison[line][op.lanes[beat].line_beat] = 1'b1;
        end
      end
      if (op.burst == AxiBurstFixed) begin
        if (mask[line] != '0)
          op.handles.push_back(ref_model.io_write_begin(
                               line, stream, mask[line], data[line], poison[line]));
        mask.delete(line);
        lines.delete();
      end
    end
    foreach (lines[index]) begin
      line_addr_t line;
      line = lines[index];
      if (mask[line] != '0)
        op.handles.push_back(ref_model.io_write_begin(
                             line, stream, mask[line], data[line], poison[line]));
    end
  endfunction

  // Malformed bursts and a misplaced WLAST give SLVERR; only the misplaced
  // WLAST still writes
  function void finish_write(op_t op, axi_resp_e resp);
    axi_resp_e expected;
    bit        performed;
    performed = !op.malformed;
    expected = (op.malformed || op.wlast_beat >= 0) ? AxiRespSlvErr : AxiRespOkay;
    if (resp != expected) begin
      sb.fail(name(), $sformatf(
              "write of %h ID %0d%s answered %s, expected %s",
              op.addr,
              op.id,
              op.malformed ? " (malformed)" : "",
              resp.name(),
              expected.name()
              ));
    end
    foreach (op.handles[index]) begin
      line_addr_t line;
      line = ref_model.io_ops[op.handles[index]].line;
      if (!performed) begin
        ref_model.io_write_drop(op.handles[index]);
        continue;
      end
      ref_model.io_write_end(op.handles[index]);
      if (!check_holders) continue;
      for (int core = 0; core < MaxCores; core++) begin
        if (ref_model.state_of(core, line) != StI) begin
          sb.fail(name(), $sformatf(
                  "write of line %h got its B while core %0d holds the line in %s",
                  line,
                  core,
                  crw_state_name(
                      ref_model.state_of(core, line)
                  )
                  ));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Reads against the line views
  // ===========================================================================

  // The reference records every value a line takes while a read is open
  function void open_views(ref op_t op);
    op.watch = ref_model.io_watch_begin();
    foreach (op.lanes[beat]) ref_model.io_watch_line(op.watch, op.lanes[beat].line);
  endfunction

  function bit view_fits(crw_ref_model::io_view_t view, lane_t lane, beat_t data, axi_resp_e resp);
    bit poisoned;
    poisoned = resp == AxiRespSlvErr;
    if (poisoned) return view.maybe || view.unknown;
    if (view.must[lane.line_beat] || view.incomplete) return 0;
    if (view.unknown) return 1;
    for (int byte_index = lane.low; byte_index <= lane.high; byte_index++) begin
      if (data[byte_index*8+:8] !== view.value[(lane.line_beat*BeatBytes+byte_index)*8+:8])
        return 0;
    end
    return 1;
  endfunction

  function void check_beat(op_t op, int unsigned beat, beat_t data, axi_resp_e resp, logic user);
    lane_t lane;
    bit    fits;
    beats_checked++;
    if (op.malformed) begin
      if (resp != AxiRespSlvErr || user !== 1'b0 || data != '0) begin
        sb.fail(name(), $sformatf(
                "malformed read of %h ID %0d beat %0d: %s RUSER %0d data %h, expected SLVERR RUSER 0 and zero data",
                op.addr,
                op.id,
                beat,
                resp.name(),
                user,
                data[63:0]
                ));
      end
      if (resp == AxiRespSlvErr) slverr_beats++;
      return;
    end
    lane = op.lanes[beat];
    if (!(resp inside {AxiRespOkay, AxiRespSlvErr})) begin
      sb.fail(name(), $sformatf(
              "read of %h ID %0d beat %0d answered %s", op.addr, op.id, beat, resp.name()));
      return;
    end
    if (user !== (resp == AxiRespSlvErr)) begin
      sb.fail(name(), $sformatf(
              "read of %h ID %0d beat %0d: RUSER %0d with RRESP %s",
              op.addr,
              op.id,
              beat,
              user,
              resp.name()
              ));
    end
    if (resp == AxiRespSlvErr) begin
      beats_poisoned++;
      slverr_beats++;
    end
    fits = 0;
    foreach (ref_model.io_views[op.watch][lane.line][index]) begin
      if (view_fits(ref_model.io_views[op.watch][lane.line][index], lane, data, resp)) begin
        fits = 1;
        break;
      end
    end
    if (!fits && resp == AxiRespOkay) begin
      line_t    value;
      line_be_t mask;
      value = '0;
      mask  = '0;
      for (int byte_index = lane.low; byte_index <= lane.high; byte_index++) begin
        value[(lane.line_beat*BeatBytes+byte_index)*8+:8] = data[byte_index*8+:8];
        mask[lane.line_beat*BeatBytes+byte_index] = 1'b1;
      end
      if (ref_model.io_resolve_masked(lane.line, value, mask, ref_model.io_watch_at(op.watch))) begin
        fits = view_fits(ref_model.io_view_at(lane.line, ref_model.io_watch_at(op.watch)), lane,
                         data, resp);
      end
    end
    if (!fits) begin
      crw_ref_model::io_view_t view;
      view = ref_model.io_view_now(lane.line);
      sb.fail(name(), $sformatf(
              "read of %h ID %0d beat %0d (line %h bytes %0d..%0d): %s %h, expected %s %h (version %0d, poison must %b may %0d)",
              op.addr,
              op.id,
              beat,
              lane.line,
              lane.line_beat * BeatBytes + lane.low,
              lane.line_beat * BeatBytes + lane.high,
              resp.name(),
              data[lane.low*8+:64],
              view.must[lane.line_beat] ? "SLVERR" : "OKAY",
              view.value[(lane.line_beat*BeatBytes+lane.low)*8+:64],
              view.version,
              view.must,
              view.maybe
              ));
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  function void drive(bit in_reset);
    if (in_reset) begin
      req = '0;
      vif.io_req[port] = req;
      return;
    end
    if (!req.ar_valid && ar_q.size() > 0) begin
      if (ar_gap > 0) ar_gap--;
      else begin
        req.ar_valid = 1'b1;
        req.ar = make_ax(ar_q[0]);
      end
    end
    if (!req.aw_valid && aw_q.size() > 0) begin
      if (aw_gap > 0) aw_gap--;
      else begin
        req.aw_valid = 1'b1;
        req.aw = make_ax(aw_q[0]);
      end
    end
    if (!req.w_valid && w_q.size() > 0) begin
      if (w_gap > 0) w_gap--;
      else begin
        req.w_valid = 1'b1;
        req.w.data  = w_q[0].data[w_beat];
        req.w.strb  = w_q[0].strb[w_beat];
        req.w.last  = (w_q[0].wlast_beat >= 0) ? (w_beat == w_q[0].wlast_beat) :
            (w_beat == w_q[0].beats - 1);
        req.w.user  = w_q[0].user[w_beat];
      end
    end
    req.r_ready = !rng.percent(ready_bp);
    req.b_ready = !rng.percent(ready_bp);
    vif.io_req[port] = req;
  endfunction

  // The subordinate holds VALID and its payload until the handshake
  function void check_stable(axi_rsp_t rsp);
    if (last_rsp.r_valid && !last_req.r_ready && (!rsp.r_valid || rsp.r != last_rsp.r))
      sb.fail(name(), "R dropped or changed before its handshake");
    if (last_rsp.b_valid && !last_req.b_ready && (!rsp.b_valid || rsp.b != last_rsp.b))
      sb.fail(name(), "B dropped or changed before its handshake");
  endfunction

  function void sample (bit in_reset);
    axi_rsp_t rsp;
    rsp = vif.io_rsp[port];
    if (loopback != null && !in_reset) rsp = loopback.respond(req);
    if (in_reset) begin
      last_req = '0;
      last_rsp = '0;
      return;
    end
    check_stable(rsp);

    if (req.ar_valid && rsp.ar_ready) begin
      op_t op;
      op = ar_q.pop_front();
      op.issued = sb.cycle;
      sb.cov.axi_burst_seen(1'b0, req.ar);
      open_views(op);
      rd_open[op.id].push_back(op);
      req.ar_valid = 1'b0;
      ar_gap = gap();
      ar_accepted++;
    end
    if (req.aw_valid && rsp.aw_ready) begin
      op_t op;
      op = aw_q.pop_front();
      op.issued = sb.cycle;
      sb.cov.axi_burst_seen(1'b1, req.aw);
      op.w_done = w_sent.exists(op.uid);
      w_sent.delete(op.uid);
      begin_write(op);
      wr_open[op.id].push_back(op);
      req.aw_valid = 1'b0;
      aw_gap = gap();
      aw_accepted++;
    end
    if (req.w_valid && rsp.w_ready) begin
      w_accepted++;
      req.w_valid = 1'b0;
      w_gap = gap();
      if (++w_beat == w_q[0].beats) begin
        op_t op;
        bit  found;
        op = w_q.pop_front();
        w_beat = 0;
        found = 0;
        if (wr_open.exists(op.id)) begin
          foreach (wr_open[op.id][index]) begin
            if (wr_open[op.id][index].uid == op.uid) begin
              wr_open[op.id][index].w_done = 1;
              found = 1;
            end
          end
        end
        if (!found) w_sent[op.uid] = 1;
      end
    end

    if (rsp.r_valid && req.r_ready) take_r(rsp.r);
    if (rsp.b_valid && req.b_ready) take_b(rsp.b);

    last_req = req;
    last_rsp = rsp;
  endfunction

  function void take_r(axi_r_t r);
    axi_id_t     id;
    op_t         op;
    int unsigned beat;
    id = r.id;
    r_seen++;
    sb.cov.axi_response(1'b0, r.resp);
    if (!rd_open.exists(id) || rd_open[id].size() == 0) begin
      sb.fail(name(), $sformatf("R beat for ID %0d with no read outstanding", id));
      return;
    end
    op = rd_open[id][0];
    if (!rd_part.exists(id)) begin
      done_t fresh;
      fresh.write = 0;
      fresh.id = id;
      fresh.addr = op.addr;
      fresh.issued = op.issued;
      rd_part[id] = fresh;
    end
    beat = rd_part[id].data.size();
    rd_part[id].data.push_back(r.data);
    rd_part[id].resp.push_back(r.resp);
    rd_part[id].user.push_back(r.user[0]);
    check_beat(op, beat, r.data, r.resp, r.user[0]);
    if (r.last != (beat + 1 == op.beats)) begin
      sb.fail(name(), $sformatf(
              "R of ID %0d: RLAST %0d on beat %0d of %0d", id, r.last, beat + 1, op.beats));
    end
    if (beat + 1 == op.beats) begin
      done_t done;
      void'(rd_open[id].pop_front());
      ref_model.io_watch_end(op.watch);
      done = rd_part[id];
      done.finished = sb.cycle;
      rd_part.delete(id);
      done_q.push_back(done);
      open_ops--;
      sb.progress();
    end
  endfunction

  function void take_b(axi_b_t b);
    axi_id_t id;
    op_t     op;
    done_t   done;
    id = b.id;
    b_seen++;
    sb.cov.axi_response(1'b1, b.resp);
    if (!wr_open.exists(id) || wr_open[id].size() == 0) begin
      sb.fail(name(), $sformatf("B for ID %0d with no write outstanding", id));
      return;
    end
    op = wr_open[id].pop_front();
    count_writer(op, -1);
    if (!op.w_done) sb.fail(name(), $sformatf("B for ID %0d before its last W beat", id));
    finish_write(op, b.resp);
    done.write = 1;
    done.id = id;
    done.addr = op.addr;
    done.resp.push_back(b.resp);
    done.issued   = op.issued;
    done.finished = sb.cycle;
    done_q.push_back(done);
    open_ops--;
    sb.progress();
  endfunction

  function void final_check();
    if (!idle()) sb.fail(name(), $sformatf("%0d AXI transactions still open", open_ops));
  endfunction
endclass

// Stand-in subordinate for testbench self-test only. It keeps its own lines,
// applies each burst whole after a random delay, orders responses per ID and
// interleaves R beats of different IDs. It never counts as a test of the
// design.
class crw_axi_loopback;
  typedef struct {
    axi_ax_t         ax;
    bit              write;
    axi_w_t          beats[$];
    longint unsigned due;
  } burst_t;

  crw_rng                rng;
  longint                pattern_seed;
  static line_t         store        [line_addr_t];
  static logic     [1:0] poison       [line_addr_t];
  burst_t                aw_open      [          $];
  burst_t                pending      [   axi_id_t] [$];
  axi_r_t                r_ready_q    [   axi_id_t] [$];
  axi_b_t                b_ready_q    [          $];
  axi_rsp_t              rsp;
  bit                    r_held;
  bit                    b_held;
  longint unsigned       now;
  int unsigned           latency_max;

  function new(longint unsigned seed, longint pattern_seed);
    rng = new(seed);
    this.pattern_seed = pattern_seed;
    latency_max = 40;
    reset();
  endfunction

  function void reset();
    aw_open.delete();
    pending.delete();
    r_ready_q.delete();
    b_ready_q.delete();
    rsp = '0;
    r_held = 0;
    b_held = 0;
  endfunction

  function line_t line_of(line_addr_t line);
    if (!store.exists(line)) begin
      store[line]  = crw_pattern(line, pattern_seed);
      poison[line] = 2'b00;
    end
    return store[line];
  endfunction

  function void perform(burst_t burst);
    int unsigned beats;
    beats = int'(burst.ax.len) + 1;
    for (int beat = 0; beat < beats; beat++) begin
      addr_t       addr;
      int unsigned low;
      int unsigned high;
      line_addr_t  line;
      line_t       value;
      int unsigned base;
      crw_axi_master::beat_lanes(burst.ax.addr, beats, burst.ax.size, axi_burst_e'(burst.ax.burst),
                                 beat, addr, low, high);
      line  = addr[AddrWidth-1:LineOffWidth];
      value = line_of(line);
      base  = addr[5] * BeatBytes;
      if (burst.write) begin
        for (int lane = low; lane <= high; lane++) begin
          if (burst.beats[beat].strb[lane]) begin
            value[(base+lane)*8+:8] = burst.beats[beat].data[lane*8+:8];
            if (burst.beats[beat].user[0]) poison[line][addr[5]] = 1'b1;
          end
        end
        store[line] = value;
      end else begin
        axi_r_t r;
        r = '0;
        r.id = burst.ax.id;
        r.data = value[base*8+:BeatWidth];
        r.user = poison[line][addr[5]];
        r.resp = r.user[0] ? AxiRespSlvErr : AxiRespOkay;
        r.last = (beat == beats - 1);
        r_ready_q[burst.ax.id].push_back(r);
      end
    end
    if (burst.write) begin
      axi_b_t b;
      b.id   = burst.ax.id;
      b.resp = AxiRespOkay;
      b_ready_q.push_back(b);
    end
  endfunction

  // Response of this cycle to the request the manager drives
  function axi_rsp_t respond(axi_req_t req);
    axi_rsp_t next;
    axi_id_t  ids  [$];
    now++;
    next = '0;

    // bursts due, in order within each ID
    foreach (pending[id]) begin
      while (pending[id].size() > 0 && pending[id][0].due <= now &&
             (!pending[id][0].write || pending[id][0].beats.size() == int'(pending[id][0].ax.len) + 1))
      begin
        perform(pending[id].pop_front());
      end
    end

    next.ar_ready = rng.percent(70);
    next.aw_ready = rng.percent(70);
    next.w_ready  = aw_open.size() > 0 && rng.percent(70);
    if (req.ar_valid && next.ar_ready) begin
      burst_t burst;
      burst.ax = req.ar;
      burst.write = 0;
      burst.due = now + rng.below(latency_max);
      pending[req.ar.id].push_back(burst);
    end
    if (req.aw_valid && next.aw_ready) begin
      burst_t burst;
      burst.ax = req.aw;
      burst.write = 1;
      burst.due = now + rng.below(latency_max);
      aw_open.push_back(burst);
      pending[req.aw.id].push_back(burst);
    end
    if (req.w_valid && next.w_ready) begin
      axi_id_t id;
      id = aw_open[0].ax.id;
      aw_open[0].beats.push_back(req.w);
      foreach (pending[id][index]) begin
        if (pending[id][index].write && pending[id][index].ax == aw_open[0].ax &&
            pending[id][index].beats.size() < aw_open[0].beats.size()) begin
          pending[id][index].beats = aw_open[0].beats;
          break;
        end
      end
      if (req.w.last) void'(aw_open.pop_front());
    end

    // an R beat stays up until taken, else any ID with a beat ready
    if (r_held) begin
      next.r_valid = 1'b1;
      next.r = rsp.r;
    end else begin
      foreach (r_ready_q[id]) if (r_ready_q[id].size() > 0) ids.push_back(id);
      if (ids.size() > 0 && rng.percent(80)) begin
        next.r_valid = 1'b1;
        next.r = r_ready_q[ids[rng.below(ids.size())]][0];
      end
    end
    if (b_ready_q.size() > 0 && (b_held || rng.percent(80))) begin
      next.b_valid = 1'b1;
      next.b = b_ready_q[0];
    end

    // handshakes of this cycle
    if (next.r_valid && req.r_ready) void'(r_ready_q[next.r.id].pop_front());
    if (next.b_valid && req.b_ready) void'(b_ready_q.pop_front());
    r_held = next.r_valid && !req.r_ready;
    b_held = next.b_valid && !req.b_ready;
    rsp = next;
    return next;
  endfunction
endclass
