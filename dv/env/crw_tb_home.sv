// =============================================================================
// crw_tb_home.sv : Behavioral home for testbench self-test only
// =============================================================================

// This model lets the environment run without the design. It keeps a full
// directory, serializes each line and snoops like the specified home, but
// has no LLC replacement and writes every dirty line through to memory. Its
// results never count as a test of the design.
module crw_tb_home
  import crw_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  port_in_t  core_in_i    [ MaxCores],
    output port_out_t core_out_o   [ MaxCores],
    input  axi_req_t  io_axi_req_i [    MaxIo],
    output axi_rsp_t  io_axi_rsp_o [    MaxIo],
    output axi_req_t  mem_axi_req_o[MaxSlices],
    input  axi_rsp_t  mem_axi_rsp_i[MaxSlices],
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  localparam int unsigned InitCycles = 200;
  localparam int unsigned GenSlots = 8;
  localparam int unsigned WbSlots = 4;
  localparam int unsigned HitDelay = 10;
  localparam int unsigned SnoopSlots = 64;

  typedef struct {
    req_flit_t       req;
    longint unsigned due;
    line_t           data;
    logic [1:0]      poison;
    moesi_e          state;
  } job_t;

  typedef struct {
    axi_id_t     id;
    line_addr_t  line;
    req_flit_t   req;
    moesi_e      state;
    int unsigned beats;
    line_t       data;
    logic [1:0]  poison;
    bit          atomic;
  } fill_t;

  typedef struct {
    line_addr_t line;
    line_t      data;
    logic [1:0] poison;
  } wr_t;

  typedef struct {
    core_vec_t present;
    int        owner;
  } dir_t;

  // One snoop round of a read: answers still due, data beats seen
  typedef struct {
    bit          active;
    req_flit_t   req;
    moesi_e      state;
    bit          upgrade;
    int unsigned answers;
    int unsigned copies;
    int unsigned beats;
    bit          fwded;
    bit          acked;
    line_t       data;
    logic [1:0]  poison;
  } snoop_t;

  line_t                 llc         [line_addr_t];
  logic            [1:0] llc_poison  [line_addr_t];
  dir_t                  dir         [line_addr_t];
  bit                    line_busy   [line_addr_t];
  req_flit_t             line_q      [line_addr_t] [            $];
  snoop_t                snoops      [ SnoopSlots];
  job_t                  jobs        [          $];
  fill_t                 fills       [  MaxSlices] [            $];
  fill_t                 ar_wait     [  MaxSlices] [            $];
  wr_t                   aw_wait     [  MaxSlices] [            $];
  wr_t                   w_wait      [  MaxSlices] [            $];
  int unsigned           w_beat      [  MaxSlices];
  int unsigned           b_open      [  MaxSlices];
  bit                    read_id     [  MaxSlices] [           32];
  bit                    write_id    [  MaxSlices] [           16];
  line_addr_t            write_line  [  MaxSlices] [           16];
  bit                    writing     [line_addr_t];
  rsp_flit_t             rsp_q       [   MaxCores] [            $];
  dat_flit_t             dat_q       [   MaxCores] [            $];
  snp_flit_t             snp_q       [   MaxCores] [            $];
  int unsigned           snp_cred    [   MaxCores];
  int unsigned           rsp_cred    [   MaxCores];
  int unsigned           dat_cred    [   MaxCores];
  int unsigned           req_give    [   MaxCores];
  int unsigned           rsp_give    [   MaxCores];
  int unsigned           dat_give    [   MaxCores];
  int unsigned           fwd_give    [   MaxCores];
  int unsigned           gen_busy    [  MaxSlices];
  int unsigned           wb_busy     [  MaxSlices];
  int unsigned           pending     [  MaxSlices] [NumRetryPools] [MaxCores];
  int unsigned           reserved    [  MaxSlices] [NumRetryPools];
  int unsigned           rr          [  MaxSlices] [NumRetryPools];
  req_flit_t             open_req    [   MaxCores] [          256];
  int                    slot_of     [   MaxCores] [          256];
  dat_flit_t             wb_low      [   MaxCores] [          256];
  longint unsigned       now;
  longint unsigned       since_reset;

  function automatic int unsigned slice_of(addr_t addr);
    return int'(slice_hash(addr));
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrWidth-1:LineOffWidth];
  endfunction

  function automatic node_id_t home_node(addr_t addr);
    return slice_node(3'(slice_of(addr)));
  endfunction

  // ===========================================================================
  // Messages
  // ===========================================================================

  function automatic void send_rsp(int unsigned core, rsp_op_e op, node_id_t src, txn_id_t txn,
                                   dbid_t dbid, moesi_e state, pool_e pool);
    rsp_flit_t flit;
    flit = '0;
    flit.op = op;
    flit.src = src;
    flit.tgt = node_id_t'(core);
    flit.txn = txn;
    flit.dbid = dbid;
    flit.state = state;
    flit.pool = pool;
    rsp_q[core].push_back(flit);
  endfunction

  function automatic void send_data(req_flit_t req, moesi_e state, line_t data, logic [1:0] poison);
    for (int beat = 0; beat < 2; beat++) begin
      dat_flit_t flit;
      flit = '0;
      flit.op = DatCompData;
      flit.src = home_node(req.addr);
      flit.tgt = req.src;
      flit.txn = req.txn;
      flit.state = state;
      flit.beat = beat[0];
      flit.last = (beat == 1);
      flit.poison = poison[beat];
      flit.be = '1;
      flit.data = data[beat*BeatWidth+:BeatWidth];
      dat_q[req.src].push_back(flit);
    end
  endfunction

  function automatic void send_snoop(core_vec_t targets, snp_op_e op, bit copy, bit fwd,
                                     req_flit_t req, int unsigned slot);
    for (int core = 0; core < MaxCores; core++) begin
      if (targets[core]) begin
        snp_flit_t flit;
        flit = '0;
        flit.op = op;
        flit.src = home_node(req.addr);
        flit.htid = dbid_t'(slot);
        flit.addr = {line_of(req.addr), 6'b0};
        flit.copy = copy;
        flit.fwd = fwd;
        flit.fwd_tgt = req.src;
        flit.fwd_txn = req.txn;
        snp_q[core].push_back(flit);
      end
    end
  endfunction

  // Data from the LLC after a hit delay, or from memory
  function automatic void supply(req_flit_t req, moesi_e state);
    line_addr_t line;
    line = line_of(req.addr);
    if (llc.exists(line)) begin
      job_t job;
      job.req = req;
      job.due = now + HitDelay;
      job.data = llc[line];
      job.poison = llc_poison[line];
      job.state = state;
      jobs.push_back(job);
    end else begin
      fill_t fill;
      fill.req = req;
      fill.line = line;
      fill.state = state;
      fill.beats = 0;
      fill.poison = 2'b00;
      fill.atomic = (req.op == ReqAtomic);
      ar_wait[slice_of(req.addr)].push_back(fill);
    end
  endfunction

  function automatic void write_home(line_addr_t line, line_t data, logic [1:0] poison);
    wr_t write;
    int unsigned slice;
    slice = slice_of({line, 6'b0});
    llc[line] = data;
    llc_poison[line] = poison;
    write.line = line;
    write.data = data;
    write.poison = poison;
    aw_wait[slice].push_back(write);
    w_wait[slice].push_back(write);
  endfunction

  // ===========================================================================
  // Trackers and retry
  // ===========================================================================

  // Frees an entry; a pending grant takes it as a reservation
  function automatic void release_entry(int unsigned slice, int unsigned pool);
    if (pool == 0) gen_busy[slice]--;
    else wb_busy[slice]--;
    for (int step = 0; step < MaxCores; step++) begin
      int unsigned core;
      core = (rr[slice][pool] + step) % MaxCores;
      if (pending[slice][pool][core] > 0) begin
        pending[slice][pool][core]--;
        reserved[slice][pool]++;
        rr[slice][pool] = (core + 1) % MaxCores;
        send_rsp(core, RspGrant, slice_node(3'(slice)), '0, '0, StI, pool_e'(pool));
        break;
      end
    end
  endfunction

  function automatic bit take_entry(req_flit_t req, int unsigned slice, int unsigned pool);
    int unsigned limit;
    int unsigned used;
    limit = (pool == 0) ? GenSlots : WbSlots;
    used  = (pool == 0) ? gen_busy[slice] : wb_busy[slice];
    if (req.granted) begin
      reserved[slice][pool]--;
    end else if (used + reserved[slice][pool] >= limit) begin
      pending[slice][pool][req.src]++;
      send_rsp(req.src, RspRetry, slice_node(3'(slice)), req.txn, '0, StI, pool_e'(pool));
      return 0;
    end
    if (pool == 0) gen_busy[slice]++;
    else wb_busy[slice]++;
    return 1;
  endfunction

  // ===========================================================================
  // Line order and flows
  // ===========================================================================

  function automatic void finish_line(line_addr_t line);
    line_busy.delete(line);
    if (line_q.exists(line) && line_q[line].size() > 0) begin
      req_flit_t next;
      next = line_q[line].pop_front();
      start(next);
    end
  endfunction

  function automatic int unsigned free_slot();
    for (int slot = 0; slot < SnoopSlots; slot++) if (!snoops[slot].active) return slot;
    return 0;
  endfunction

  function automatic void open_snoop(req_flit_t req, core_vec_t targets, snp_op_e op, bit copy,
                                     bit fwd, moesi_e state, bit upgrade);
    int unsigned slot;
    slot = free_slot();
    snoops[slot] = '{
        active: 1'b1,
        req: req,
        state: state,
        upgrade: upgrade,
        answers: $countones(targets),
        default: '0
    };
    slot_of[req.src][req.txn] = int'(slot);
    send_snoop(targets, op, copy, fwd, req, slot);
  endfunction

  // Old line in the LLC first, then the operand
  function automatic void atomic_next(req_flit_t req);
    if (llc.exists(line_of(req.addr))) begin
      send_rsp(req.src, RspDbid, home_node(req.addr), req.txn, 6'(req.txn[4:0]), StI, PoolGen);
    end else begin
      supply(req, StI);
    end
  endfunction

  function automatic void atomic_apply(int unsigned core, req_flit_t req, dat_flit_t flit);
    line_addr_t line;
    line_t value;
    logic [63:0] old_bits;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] mask;
    logic [63:0] result;
    int unsigned offset;
    int unsigned bytes;
    dat_flit_t reply;
    line = line_of(req.addr);
    value = llc[line];
    offset = req.addr[5:0];
    bytes = req.atom_dw ? 8 : 4;
    mask = req.atom_dw ? '1 : 64'hFFFF_FFFF;
    old_bits = value[offset*8+:64] & mask;
    operand = flit.data[63:0] & mask;
    compare = (req.atom_dw ? flit.data[127:64] : {32'b0, flit.data[63:32]}) & mask;
    case (req.atom_op)
      AtomAdd:  result = (old_bits + operand) & mask;
      AtomAnd:  result = old_bits & operand;
      AtomOr:   result = old_bits | operand;
      AtomXor:  result = old_bits ^ operand;
      AtomSwap: result = operand;
      AtomCas:  result = (old_bits == compare) ? operand : old_bits;
      AtomSmin, AtomSmax: begin
        bit less;
        if (req.atom_dw) less = $signed(old_bits) < $signed(operand);
        else less = $signed(old_bits[31:0]) < $signed(operand[31:0]);
        result = ((req.atom_op == AtomSmin) == less) ? old_bits : operand;
      end
      AtomUmin: result = (old_bits < operand) ? old_bits : operand;
      AtomUmax: result = (old_bits > operand) ? old_bits : operand;
      default:  result = old_bits;
    endcase
    for (int index = 0; index < bytes; index++) value[(offset+index)*8+:8] = result[index*8+:8];
    write_home(line, value, llc_poison[line]);
    reply = '0;
    reply.op = DatCompData;
    reply.src = home_node(req.addr);
    reply.tgt = req.src;
    reply.txn = req.txn;
    reply.state = StI;
    reply.last = 1'b1;
    reply.poison = (llc_poison[line] != 2'b00);
    reply.be = (bytes == 8) ? 32'hFF : 32'hF;
    reply.data = {192'b0, old_bits};
    dat_q[req.src].push_back(reply);
    release_entry(slice_of(req.addr), 0);
    finish_line(line);
  endfunction

  function automatic void close_snoop(int unsigned slot);
    snoop_t round;
    line_addr_t line;
    round = snoops[slot];
    if (round.active == 0 || round.answers != 0 || round.beats != 2 * round.copies) return;
    snoops[slot].active = 0;
    slot_of[round.req.src][round.req.txn] = -1;
    line = line_of(round.req.addr);
    if (round.copies > 0) write_home(line, round.data, round.poison);
    if (round.req.op == ReqAtomic) begin
      atomic_next(round.req);
    end else if (round.upgrade) begin
      send_rsp(round.req.src, RspComp, home_node(round.req.addr), round.req.txn, '0, StE, PoolGen);
    end else if (!round.fwded) begin
      supply(round.req, round.state);
    end
    // a forwarded read may have sent its CompAck before the copy arrived
    if (round.acked) begin
      release_entry(slice_of(round.req.addr), 0);
      finish_line(line);
    end
  endfunction

  function automatic void start(req_flit_t req);
    line_addr_t line;
    dir_t entry;
    core_vec_t mine;
    core_vec_t others;
    line = line_of(req.addr);
    line_busy[line] = 1;
    if (!dir.exists(line)) dir[line] = '{present: '0, owner: -1};
    entry = dir[line];
    mine = core_vec_t'(1) << req.src;
    others = entry.present & ~mine;
    open_req[req.src][req.txn] = req;
    slot_of[req.src][req.txn] = -1;
    case (req.op)
      ReqReadShared: begin
        if (others == '0) begin
          supply(req, StE);
          dir[line] = '{present: mine, owner: int'(req.src)};
        end else if (entry.owner >= 0 && entry.owner != int'(req.src)) begin
          open_snoop(req, core_vec_t'(1) << entry.owner, SnpShared, 1'b1, 1'b1, StS, 1'b0);
          dir[line] = '{present: entry.present | mine, owner: -1};
        end else begin
          supply(req, StS);
          dir[line] = '{present: entry.present | mine, owner: -1};
        end
      end
      ReqReadUnique, ReqCleanUnique: begin
        if (req.op == ReqCleanUnique && (entry.present & mine) != '0) begin
          if (others == '0)
            send_rsp(req.src, RspComp, home_node(req.addr), req.txn, '0, StE, PoolGen);
          else open_snoop(req, others, SnpInvalidate, 1'b0, 1'b0, StE, 1'b1);
        end else if (others == '0) begin
          supply(req, StE);
        end else if (entry.owner >= 0 && others == (core_vec_t'(1) << entry.owner)) begin
          open_snoop(req, others, SnpUnique, 1'b0, 1'b1, StE, 1'b0);
        end else begin
          open_snoop(req, others, SnpInvalidate, 1'b0, 1'b0, StE, 1'b0);
        end
        dir[line] = '{present: mine, owner: int'(req.src)};
      end
      ReqWriteBack: begin
        send_rsp(req.src, RspDbid, home_node(req.addr), req.txn, 6'(32 + req.txn[2:0]), StI,
                 PoolGen);
        dir[line] = '{
            present: entry.present & ~mine,
            owner: (entry.owner == int'(req.src)) ? -1 : entry.owner
        };
      end
      ReqAtomic: begin
        if ((req.atom_dw ? req.addr[2:0] : {1'b0, req.addr[1:0]}) != 3'd0) begin
          rsp_flit_t flit;
          flit = '0;
          flit.op = RspComp;
          flit.src = home_node(req.addr);
          flit.tgt = req.src;
          flit.txn = req.txn;
          flit.state = StI;
          flit.err = RespErr;
          rsp_q[req.src].push_back(flit);
          release_entry(slice_of(req.addr), 0);
          finish_line(line);
        end else begin
          dir[line] = '{present: '0, owner: -1};
          if (entry.present != '0)
            open_snoop(req, entry.present, SnpInvalidate, 1'b0, 1'b0, StI, 1'b0);
          else atomic_next(req);
        end
      end
      ReqEvictClean: begin
        send_rsp(req.src, RspComp, home_node(req.addr), req.txn, '0, StI, PoolGen);
        dir[line] = '{
            present: entry.present & ~mine,
            owner: (entry.owner == int'(req.src)) ? -1 : entry.owner
        };
        release_entry(slice_of(req.addr), 1);
        finish_line(line);
      end
      default: ;
    endcase
  endfunction

  function automatic void take_req(req_flit_t req);
    int unsigned pool;
    line_addr_t  line;
    if (!(req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvictClean,
                         ReqAtomic}))
      return;
    pool = (req.op inside {ReqWriteBack, ReqEvictClean}) ? 1 : 0;
    if (!take_entry(req, slice_of(req.addr), pool)) return;
    line = line_of(req.addr);
    if (line_busy.exists(line)) line_q[line].push_back(req);
    else start(req);
  endfunction

  function automatic void take_rsp(int unsigned core, rsp_flit_t flit);
    req_flit_t req;
    case (flit.op)
      RspCompAck: begin
        int slot;
        req  = open_req[core][flit.txn];
        slot = slot_of[core][flit.txn];
        if (slot >= 0 && snoops[slot].active) begin
          snoops[slot].acked = 1;
        end else begin
          release_entry(slice_of(req.addr), 0);
          finish_line(line_of(req.addr));
        end
      end
      RspSnpResp: begin
        snoops[flit.dbid].answers--;
        if (flit.fwded) snoops[flit.dbid].fwded = 1;
        if (flit.copy) snoops[flit.dbid].copies++;
        close_snoop(flit.dbid);
      end
      default: ;
    endcase
  endfunction

  function automatic void take_dat(int unsigned core, dat_flit_t flit);
    req_flit_t req;
    case (flit.op)
      DatCompData: dat_q[flit.tgt].push_back(flit);
      DatSnpRespData: begin
        snoops[flit.dbid].data[flit.beat*BeatWidth+:BeatWidth] = flit.data;
        snoops[flit.dbid].poison[flit.beat] = flit.poison;
        snoops[flit.dbid].beats++;
        close_snoop(flit.dbid);
      end
      DatWriteData: begin
        if (open_req[core][flit.txn].op == ReqAtomic) begin
          atomic_apply(core, open_req[core][flit.txn], flit);
          return;
        end
        if (!flit.last) begin
          wb_low[core][flit.txn] = flit;
          return;
        end
        req = open_req[core][flit.txn];
        if (!flit.cancel) begin
          write_home(line_of(req.addr), {flit.data, wb_low[core][flit.txn].data}, {
                     flit.poison, wb_low[core][flit.txn].poison});
        end
        release_entry(slice_of(req.addr), 1);
        finish_line(line_of(req.addr));
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < MaxCores; core++) begin
        core_out_o[core] <= '0;
        rsp_q[core].delete();
        dat_q[core].delete();
        snp_q[core].delete();
        snp_cred[core] = 0;
        rsp_cred[core] = 0;
        dat_cred[core] = 0;
        req_give[core] = CrwCfgFull.XbarReqDepth;
        rsp_give[core] = CrwCfgFull.XbarRspDepth;
        dat_give[core] = CrwCfgFull.XbarDatDepth;
        fwd_give[core] = xbar_fwd_depth(CrwCfgFull);
      end
      for (int slice = 0; slice < MaxSlices; slice++) begin
        mem_axi_req_o[slice] <= '0;
        fills[slice].delete();
        ar_wait[slice].delete();
        aw_wait[slice].delete();
        w_wait[slice].delete();
        w_beat[slice]   = 0;
        b_open[slice]   = 0;
        gen_busy[slice] = 0;
        wb_busy[slice]  = 0;
        for (int id = 0; id < 32; id++) read_id[slice][id] = 0;
        for (int id = 0; id < 16; id++) write_id[slice][id] = 0;
        for (int pool = 0; pool < NumRetryPools; pool++) begin
          reserved[slice][pool] = 0;
          rr[slice][pool] = 0;
          for (int core = 0; core < MaxCores; core++) pending[slice][pool][core] = 0;
        end
      end
      foreach (snoops[slot]) snoops[slot].active = 0;
      jobs.delete();
      llc.delete();
      llc_poison.delete();
      dir.delete();
      line_busy.delete();
      line_q.delete();
      writing.delete();
      since_reset = 0;
      now = 0;
    end else begin
      now++;
      since_reset++;

      // inputs from cores
      for (int core = 0; core < MaxCores; core++) begin
        port_in_t port;
        port = core_in_i[core];
        if (port.snp_credit) snp_cred[core]++;
        if (port.rsp_credit) rsp_cred[core]++;
        if (port.dat_credit) dat_cred[core]++;
        if (port.req_valid) begin
          req_give[core]++;
          take_req(port.req);
        end
        if (port.rsp_valid) begin
          rsp_give[core]++;
          take_rsp(core, port.rsp);
        end
        if (port.dat_valid) begin
          if (int'(port.dat.tgt) < CrwCfgFull.NumCores + CrwCfgFull.NumIo) fwd_give[core]++;
          else dat_give[core]++;
          take_dat(core, port.dat);
        end
      end

      // hits due
      while (jobs.size() > 0 && jobs[0].due <= now) begin
        job_t job;
        job = jobs.pop_front();
        send_data(job.req, job.state, job.data, job.poison);
      end

      // memory
      for (int slice = 0; slice < MaxSlices; slice++) begin
        axi_req_t req;
        axi_rsp_t rsp;
        req = mem_axi_req_o[slice];
        rsp = mem_axi_rsp_i[slice];
        if (req.ar_valid && rsp.ar_ready) req.ar_valid = 1'b0;
        if (req.aw_valid && rsp.aw_ready) req.aw_valid = 1'b0;
        if (req.w_valid && rsp.w_ready) begin
          req.w_valid = 1'b0;
          if (++w_beat[slice] == 2) begin
            w_beat[slice] = 0;
            void'(w_wait[slice].pop_front());
          end
        end
        if (rsp.b_valid && req.b_ready) begin
          b_open[slice]--;
          write_id[slice][rsp.b.id] = 0;
          writing.delete(write_line[slice][rsp.b.id]);
        end
        if (rsp.r_valid && req.r_ready) begin
          foreach (fills[slice][index]) begin
            if (fills[slice][index].id == rsp.r.id) begin
              int unsigned beat;
              beat = fills[slice][index].beats;
              fills[slice][index].data[beat*BeatWidth+:BeatWidth] = rsp.r.data;
              fills[slice][index].poison[beat] = rsp.r.user[0] || (rsp.r.resp != AxiRespOkay);
              if (++fills[slice][index].beats == 2) begin
                logic [1:0] poison;
                poison = fills[slice][index].poison;
                if (poison != 2'b00) poison = 2'b11;
                llc[fills[slice][index].line] = fills[slice][index].data;
                llc_poison[fills[slice][index].line] = poison;
                if (fills[slice][index].atomic) atomic_next(fills[slice][index].req);
                else
                  send_data(fills[slice][index].req, fills[slice][index].state,
                            fills[slice][index].data, poison);
                read_id[slice][fills[slice][index].id] = 0;
                fills[slice].delete(index);
              end
              break;
            end
          end
        end
        if (!req.ar_valid && ar_wait[slice].size() > 0 && !writing.exists(
                ar_wait[slice][0].line
            )) begin
          for (int id = 0; id < 32; id++) begin
            if (!read_id[slice][id]) begin
              fill_t fill;
              fill = ar_wait[slice].pop_front();
              fill.id = axi_id_t'(id);
              read_id[slice][id] = 1;
              fills[slice].push_back(fill);
              req.ar_valid = 1'b1;
              req.ar = '0;
              req.ar.id = fill.id;
              req.ar.addr = {fill.line, 6'b0};
              req.ar.len = 8'd1;
              req.ar.size = 3'd5;
              req.ar.burst = AxiBurstIncr;
              req.ar.cache = 4'b0011;
              break;
            end
          end
        end
        if (!req.aw_valid && aw_wait[slice].size() > 0 && b_open[slice] < 16 && !writing.exists(
                aw_wait[slice][0].line
            )) begin
          wr_t write;
          write = aw_wait[slice].pop_front();
          req.aw_valid = 1'b1;
          req.aw = '0;
          for (int id = 0; id < 16; id++) begin
            if (!write_id[slice][id]) begin
              req.aw.id = axi_id_t'(id);
              write_id[slice][id] = 1;
              write_line[slice][id] = write.line;
              writing[write.line] = 1;
              break;
            end
          end
          req.aw.addr  = {write.line, 6'b0};
          req.aw.len   = 8'd1;
          req.aw.size  = 3'd5;
          req.aw.burst = AxiBurstIncr;
          req.aw.cache = 4'b0011;
          b_open[slice]++;
        end
        if (!req.w_valid && w_wait[slice].size() > 0) begin
          req.w_valid = 1'b1;
          req.w.data  = w_wait[slice][0].data[w_beat[slice]*BeatWidth+:BeatWidth];
          req.w.strb  = '1;
          req.w.last  = (w_beat[slice] == 1);
          req.w.user  = w_wait[slice][0].poison[w_beat[slice]];
        end
        req.r_ready = 1'b1;
        req.b_ready = 1'b1;
        mem_axi_req_o[slice] <= req;
      end

      // outputs to cores
      for (int core = 0; core < MaxCores; core++) begin
        port_out_t port;
        port = '0;
        if (since_reset > InitCycles) begin
          if (req_give[core] > 0) begin
            port.req_credit = 1'b1;
            req_give[core]--;
          end
          if (rsp_give[core] > 0) begin
            port.rsp_credit = 1'b1;
            rsp_give[core]--;
          end
          if (dat_give[core] > 0) begin
            port.dat_credit = 1'b1;
            dat_give[core]--;
          end
          if (fwd_give[core] > 0) begin
            port.fwd_credit = 1'b1;
            fwd_give[core]--;
          end
        end
        if (snp_q[core].size() > 0 && snp_cred[core] > 0) begin
          port.snp_valid = 1'b1;
          port.snp = snp_q[core].pop_front();
          snp_cred[core]--;
        end
        if (rsp_q[core].size() > 0 && rsp_cred[core] > 0) begin
          port.rsp_valid = 1'b1;
          port.rsp = rsp_q[core].pop_front();
          rsp_cred[core]--;
        end
        if (dat_q[core].size() > 0 && dat_cred[core] > 0) begin
          port.dat_valid = 1'b1;
          port.dat = dat_q[core].pop_front();
          dat_cred[core]--;
        end
        core_out_o[core] <= port;
      end
    end
  end

  assign io_axi_rsp_o[0] = '0;
  assign io_axi_rsp_o[1] = '0;
  assign apb_rsp_o = '{pready: rst_n, prdata: '0, pslverr: 1'b1};
  assign irq_o = 1'b0;

endmodule
