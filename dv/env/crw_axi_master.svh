// =============================================================================
// crw_axi_master.svh : AXI4 manager model of one I/O port
// =============================================================================

class crw_axi_master;
  typedef struct {
    bit              write;
    axi_id_t         id;
    addr_t           addr;
    int unsigned     beats;
    logic [2:0]      size;
    axi_burst_e      burst;
    beat_t           data[$];
    beat_be_t        strb[$];
    longint unsigned issued;
    bit              exact;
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

  op_t              ar_q        [       $];
  op_t              aw_q        [       $];
  op_t              w_q         [       $];
  int unsigned      w_beat;
  op_t              rd_open     [axi_id_t] [$];
  op_t              wr_open     [axi_id_t] [$];
  done_t            rd_part     [axi_id_t];
  done_t            done_q      [       $];
  axi_req_t         req;
  int unsigned      ready_bp;

  longint unsigned  ar_accepted;
  longint unsigned  aw_accepted;
  longint unsigned  w_accepted;
  longint unsigned  r_seen;
  longint unsigned  b_seen;
  int unsigned      open_ops;

  function new(int unsigned port, crw_tb_cfg cfg, crw_scoreboard sb, virtual crw_tb_if vif);
    this.port = port;
    this.cfg = cfg;
    this.sb = sb;
    this.ref_model = sb.ref_model;
    this.vif = vif;
    rng = new(cfg.stream("io", port));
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
    rd_open.delete();
    wr_open.delete();
    rd_part.delete();
    req = '0;
    open_ops = 0;
  endfunction

  function bit idle();
    return open_ops == 0 && ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0;
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  // INCR read of whole beats; exact asks for the current golden value
  function void read(axi_id_t id, addr_t addr, int unsigned beats, bit exact);
    op_t op;
    op.write = 0;
    op.id = id;
    op.addr = addr;
    op.beats = beats;
    op.size = 3'd5;
    op.burst = AxiBurstIncr;
    op.exact = exact;
    ar_q.push_back(op);
    open_ops++;
  endfunction

  function void write(axi_id_t id, addr_t addr, beat_t data[$], beat_be_t strb[$]);
    op_t op;
    op.write = 1;
    op.id = id;
    op.addr = addr;
    op.beats = data.size();
    op.size = 3'd5;
    op.burst = AxiBurstIncr;
    op.data = data;
    op.strb = strb;
    op.exact = 1;
    aw_q.push_back(op);
    w_q.push_back(op);
    open_ops++;
  endfunction

  function axi_ax_t make_ax(op_t op);
    axi_ax_t ax;
    ax = '0;
    ax.id = op.id;
    ax.addr = op.addr;
    ax.len = 8'(op.beats - 1);
    ax.size = op.size;
    ax.burst = op.burst;
    ax.cache = 4'b1111;
    return ax;
  endfunction

  // ===========================================================================
  // Checks at completion
  // ===========================================================================

  function void finish_read(op_t op, done_t done);
    line_addr_t line;
    line_t value;
    int unsigned beat_in_line;
    for (int beat = 0; beat < done.data.size(); beat++) begin
      addr_t addr;
      addr = op.addr + addr_t'(beat * BeatBytes);
      line = addr[AddrWidth-1:LineOffWidth];
      beat_in_line = addr[5];
      value = ref_model.value_of(line);
      if (done.resp[beat] != AxiRespOkay) begin
        if (!ref_model.golden[line].maybe_poison && !ref_model.golden[line].unknown) begin
          sb.fail(name(), $sformatf(
                  "read of %h beat %0d answered %s with no error injected",
                  addr,
                  beat,
                  done.resp[beat].name()
                  ));
        end
      end else if (op.exact && done.data[beat] !== value[beat_in_line*BeatWidth+:BeatWidth]) begin
        sb.fail(name(), $sformatf(
                "read of %h beat %0d: expected version %0d, word0 %h seen %h",
                addr,
                beat,
                ref_model.version_of(
                    line
                ),
                value[beat_in_line*BeatWidth+:64],
                done.data[beat][63:0]
                ));
      end
    end
  endfunction

  // Byte-merged store into the line, in coherence order at the B response
  function void finish_write(op_t op, axi_resp_e resp);
    for (int beat = 0; beat < op.beats; beat++) begin
      addr_t addr;
      line_addr_t line;
      line_t value;
      int unsigned base;
      string problem;
      addr = op.addr + addr_t'(beat * BeatBytes);
      line = addr[AddrWidth-1:LineOffWidth];
      base = addr[5] * BeatBytes;
      if (resp != AxiRespOkay) begin
        sb.fail(name(), $sformatf("write of %h answered %s", addr, resp.name()));
        continue;
      end
      value = ref_model.value_of(line);
      for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        if (op.strb[beat][byte_index])
          value[(base+byte_index)*8+:8] = op.data[beat][byte_index*8+:8];
      end
      for (int core = 0; core < MaxCores; core++) begin
        if (ref_model.state_of(core, line) != StI) begin
          sb.fail(name(), $sformatf(
                  "write of %h completed while core %0d holds the line in %s",
                  addr,
                  core,
                  crw_state_name(
                      ref_model.state_of(core, line)
                  )
                  ));
        end
      end
      problem = ref_model.io_store(line, value, 1'b0);
      if (problem != "") sb.fail(name(), problem);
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
      req.ar_valid = 1'b1;
      req.ar = make_ax(ar_q[0]);
    end
    if (!req.aw_valid && aw_q.size() > 0) begin
      req.aw_valid = 1'b1;
      req.aw = make_ax(aw_q[0]);
    end
    if (!req.w_valid && w_q.size() > 0) begin
      req.w_valid = 1'b1;
      req.w.data  = w_q[0].data[w_beat];
      req.w.strb  = w_q[0].strb[w_beat];
      req.w.last  = (w_beat == w_q[0].beats - 1);
      req.w.user  = '0;
    end
    req.r_ready = !rng.percent(ready_bp);
    req.b_ready = !rng.percent(ready_bp);
    vif.io_req[port] = req;
  endfunction

  function void sample (bit in_reset);
    axi_rsp_t rsp;
    rsp = vif.io_rsp[port];
    if (in_reset) return;

    if (req.ar_valid && rsp.ar_ready) begin
      op_t op;
      op = ar_q.pop_front();
      op.issued = sb.cycle;
      rd_open[op.id].push_back(op);
      req.ar_valid = 1'b0;
      ar_accepted++;
    end
    if (req.aw_valid && rsp.aw_ready) begin
      op_t op;
      op = aw_q.pop_front();
      op.issued = sb.cycle;
      wr_open[op.id].push_back(op);
      req.aw_valid = 1'b0;
      aw_accepted++;
    end
    if (req.w_valid && rsp.w_ready) begin
      w_accepted++;
      req.w_valid = 1'b0;
      if (++w_beat == w_q[0].beats) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end

    if (rsp.r_valid && req.r_ready) begin
      axi_id_t id;
      id = rsp.r.id;
      r_seen++;
      if (!rd_open.exists(id) || rd_open[id].size() == 0) begin
        sb.fail(name(), $sformatf("R beat for ID %0d with no read outstanding", id));
      end else begin
        if (!rd_part.exists(id)) begin
          done_t fresh;
          fresh.write = 0;
          fresh.id = id;
          fresh.addr = rd_open[id][0].addr;
          fresh.issued = rd_open[id][0].issued;
          rd_part[id] = fresh;
        end
        rd_part[id].data.push_back(rsp.r.data);
        rd_part[id].resp.push_back(rsp.r.resp);
        rd_part[id].user.push_back(rsp.r.user[0]);
        if (rsp.r.last != (rd_part[id].data.size() == rd_open[id][0].beats)) begin
          sb.fail(name(), $sformatf(
                  "R of ID %0d: last=%0d on beat %0d of %0d",
                  id,
                  rsp.r.last,
                  rd_part[id].data.size(),
                  rd_open[id][0].beats
                  ));
        end
        if (rd_part[id].data.size() == rd_open[id][0].beats) begin
          op_t   op;
          done_t done;
          op = rd_open[id].pop_front();
          done = rd_part[id];
          done.finished = sb.cycle;
          rd_part.delete(id);
          finish_read(op, done);
          done_q.push_back(done);
          open_ops--;
          sb.progress();
        end
      end
    end

    if (rsp.b_valid && req.b_ready) begin
      axi_id_t id;
      id = rsp.b.id;
      b_seen++;
      if (!wr_open.exists(id) || wr_open[id].size() == 0) begin
        sb.fail(name(), $sformatf("B for ID %0d with no write outstanding", id));
      end else begin
        op_t   op;
        done_t done;
        op = wr_open[id].pop_front();
        finish_write(op, rsp.b.resp);
        done.write = 1;
        done.id = id;
        done.addr = op.addr;
        done.resp.push_back(rsp.b.resp);
        done.issued   = op.issued;
        done.finished = sb.cycle;
        done_q.push_back(done);
        open_ops--;
        sb.progress();
      end
    end
  endfunction
endclass
