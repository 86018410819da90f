// =============================================================================
// tb_xbar.sv : Crossbar unit testbench
// =============================================================================

module tb_xbar;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgFull;
  localparam int NumCores = Cfg.NumCores;
  localparam int NumIo = Cfg.NumIo;
  localparam int NumPorts = NumCores + NumIo;
  localparam int NumSlices = Cfg.NumSlices;
  localparam int NumPools = NumRetryPools;
  localparam int ReqDepth = Cfg.XbarReqDepth;
  localparam int RspDepth = Cfg.XbarRspDepth;
  localparam int DatDepth = Cfg.XbarDatDepth;
  localparam int FwdDepth = xbar_fwd_depth(Cfg);
  localparam int SnpDepth = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkVic + Cfg.TrkIo;
  // Slice link RSP and DAT buffers toward the ports
  localparam int LinkRspDepth = link_rsp_depth(Cfg);
  localparam int LinkDatDepth = link_dat_depth(Cfg);
  localparam int LinkRspCap = link_rsp_cap(Cfg);
  localparam int LinkDatCap = link_dat_cap(Cfg);
  localparam int GrantBound = 16;
  // Crossbar cycles per direction in the unloaded hit budget
  localparam int LatencyBudget = 2;
  // Lines per cycle the block must carry with 16 requesters
  localparam real LineRate = 3.6;
  localparam int StallLimit = 3000;
  localparam int DrainLimit = 40000;
  localparam int SendLimit = 12;
  // Snoop slots per slice link, one per tracker, and the trackers that can have a snoop out
  localparam int SnpTrackers = Cfg.TrkGen + Cfg.TrkVic + Cfg.TrkIo;
  // Core that withholds SNP credits in the stall tests
  localparam int StallCore = 15;
  localparam int StallDeadline = 2000;
  localparam int StreamWarmup = 200;
  // Cores that every slice treats as disabled in forward_disabled
  localparam core_vec_t FwdDisabled = 16'h4204;
  localparam int StreamCycles = 2000;
  // One snoop per cycle per slice link, the rate of the link itself
  localparam real SnpLinkRate = 1.0;
  // Requests a bridge keeps outstanding to one slice
  localparam int IoPerSlice = 2;
  // Core that stops taking messages in hung_core, the slice that retries it, and the core that
  // forwards lines to it
  localparam int HungCore = 6;
  localparam int HungSlice = 2;
  localparam int HungForwarder = 11;
  localparam int HungHold = 400;
  localparam int HungDeadline = 3000;
  // Cycles from the last slice's disable bit until the port takes nothing more: its register
  localparam int HungBound = 1;
  // Core disabled between the two beats of a message in cut_to_slice and cut_to_core, the
  // slice and the requester that the message goes to, and the lines the other ports send there
  localparam int CutCore = 4;
  localparam int CutSlice = 3;
  localparam int CutRequester = 12;
  localparam int CutLines = 4;
  localparam int CutLate = 300;
  // Owner that forwards to a requester holding its DAT input in fwd_stall, and what it sends
  localparam int StallOwner = 5;
  localparam int StallRequester = 8;
  localparam int StallForwards = 6;
  localparam int StallHomeLines = 20;
  localparam int StallHold = 600;
  localparam int StallHomeBound = 200;
  // Slice that streams RSP and DAT to the other ports in link_stall while one port takes
  // nothing, and the ports below LinkManyStalled that take nothing in link_stall_many
  localparam int LinkSlice = 1;
  localparam int LinkStalled = 9;
  localparam int LinkManyStalled = 12;
  localparam int LinkHeld = 8;
  localparam int LinkWarmup = 100;
  localparam int LinkWindow = 1000;
  // One RSP and one DAT beat per cycle, the rate of the slice link
  localparam real LinkRate = 1.0;
  // Cycles after a share bit is set in which a Grant loaded before the manager saw it may still
  // reach the core, and cycles in which reservations beyond the rejections that can be granted
  // must be given back
  localparam int HeldLag = 40;
  // A rejection, a reservation, a share bit and a stalled output each reach grant_pend a few
  // cycles apart in the model and in the crossbar, so changes that cancel in the model can leave
  // the crossbar's grant_pend different for up to three cycles
  localparam int PendLag = 4;
  localparam int GiveBackLimit = 40;
  // Core and slice of give_back, and the rejections of each of its two rounds
  localparam int GiveCore = 9;
  localparam int GiveSlice = 5;
  localparam int GiveReqs = 6;
  localparam int GiveDeadline = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  port_in_t   port_in  [ NumPorts];
  port_out_t  port_out [ NumPorts];
  port_in_t   core_in  [ NumCores];
  port_out_t  core_out [ NumCores];
  port_in_t   io_in    [    NumIo];
  port_out_t  io_out   [    NumIo];
  slice_in_t  slice_in [NumSlices];
  slice_out_t slice_out[NumSlices];
  core_vec_t  disabled [NumSlices];

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      core_in[core] = port_in[core];
    end
    for (int io = 0; io < NumIo; io++) begin
      io_in[io] = port_in[NumCores+io];
    end
  end

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      port_out[core] = core_out[core];
    end
    for (int io = 0; io < NumIo; io++) begin
      port_out[NumCores+io] = io_out[io];
    end
  end

  crw_xbar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_in_i  (core_in),
      .core_out_o (core_out),
      .io_in_i    (io_in),
      .io_out_o   (io_out),
      .slice_in_o (slice_in),
      .slice_out_i(slice_out),
      .disabled_i (disabled)
  );

  // Sender credit counters inside the crossbar, audited against the receiver depths at the end
  logic [4:0] dut_snp_count [ NumPorts];
  logic [4:0] dut_rsp_count [ NumPorts];
  logic [4:0] dut_dat_count [ NumPorts];
  logic [4:0] dut_sreq_count[NumSlices];
  logic [4:0] dut_srsp_count[NumSlices];
  logic [4:0] dut_sdat_count[NumSlices];

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_probe
    if (port < NumCores) begin : g_core
      assign dut_snp_count[port] = u_dut.g_port[port].u_port.g_snp.snp_count_unused;
    end else begin : g_io
      assign dut_snp_count[port] = '0;
    end
    assign dut_rsp_count[port] = u_dut.g_port[port].u_port.rsp_count_unused;
    assign dut_dat_count[port] = u_dut.g_port[port].u_port.dat_count_unused;
  end

  // Cycle in which each slice link and retry manager, and then every port, act on the disable bits
  core_vec_t dut_link_disabled [NumSlices];
  core_vec_t dut_port_disabled;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice_probe
    assign dut_sreq_count[slice] = u_dut.g_link[slice].u_link.req_credit_count;
    assign dut_srsp_count[slice] = u_dut.g_link[slice].u_link.rsp_count_unused;
    assign dut_sdat_count[slice] = u_dut.g_link[slice].u_link.dat_count_unused;
    assign dut_link_disabled[slice] = u_dut.g_link[slice].u_link.snp_drop_q &
                                      u_dut.g_link[slice].u_link.u_retry.disabled_q;
  end

  assign dut_port_disabled = u_dut.disabled_all_q;

  // Cores whose RSP output each retry manager counts as stalled, which its Grant round passes over
  logic      [NumCores-1:0] dut_stalled   [NumSlices];

  // Per pool, the retries the manager counts as grantable and its reservations not yet granted,
  // and per core its retries not yet granted, printed when grant_pend differs from the model
  int                       dut_grantable [NumSlices] [NumPools];
  int                       dut_owed      [NumSlices] [NumPools];
  int                       dut_pending   [NumSlices] [NumPools] [NumCores];
  // Cores with a Grant of each pool in either offer register. Such a Grant no longer counts at
  // the manager but still counts in the model until it arrives, also once its core is passed over.
  core_vec_t                dut_grant_held[NumSlices] [NumPools];

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_stall_probe
    assign dut_stalled[slice] = u_dut.g_link[slice].u_link.u_retry.stalled;
    for (genvar pool = 0; pool < NumPools; pool++) begin : g_pool
      assign dut_grantable[slice][pool] = int'(u_dut.g_link[slice].u_link.u_retry.u_pool.grantable[pool]);
      assign dut_owed[slice][pool] = int'(u_dut.g_link[slice].u_link.u_retry.u_pool.owed_q[pool]);
      assign dut_grant_held[slice][pool] =
          ((u_dut.g_link[slice].u_link.u_retry.offer_valid_q &&
            u_dut.g_link[slice].u_link.u_retry.offer_q.op == RspGrant &&
            int'(u_dut.g_link[slice].u_link.u_retry.offer_q.pool) == pool) ?
           core_vec_t'(u_dut.g_link[slice].u_link.u_retry.offer_dest_q) : '0) |
          ((u_dut.g_link[slice].u_link.u_retry.offer2_valid_q &&
            int'(u_dut.g_link[slice].u_link.u_retry.offer2_q.pool) == pool) ?
           core_vec_t'(u_dut.g_link[slice].u_link.u_retry.offer2_dest_q) : '0);
      for (genvar core = 0; core < NumCores; core++) begin : g_core
        assign dut_pending[slice][pool][core] =
            int'(u_dut.g_link[slice].u_link.u_retry.u_pool.pending[pool][core]);
      end
    end
  end

  // Disable bits that the ports act on in the next cycle
  core_vec_t dut_port_disabling;
  assign dut_port_disabling = u_dut.disabled_all;

  // A message that took its credit and sits in the hung core's port output register when the
  // port starts to sink is dropped there
  logic [2:0] dut_hung_out_held;

  assign dut_hung_out_held = {
    u_dut.g_port[HungCore].u_port.u_dat_out.valid_q,
    u_dut.g_port[HungCore].u_port.u_rsp_out.u_out.valid_q,
    u_dut.g_port[HungCore].u_port.g_snp.u_snp_out.u_out.valid_q
  };

  // A Grant owed to the hung core by its slice's retry manager, waiting in either offer
  // register or, once the stalled core has given it back, pending in the Grant round
  logic dut_hung_grant_held;

  assign dut_hung_grant_held =
      (u_dut.g_link[HungSlice].u_link.u_retry.offer_valid_q &&
       u_dut.g_link[HungSlice].u_link.u_retry.offer_q.op == RspGrant &&
       int'(u_dut.g_link[HungSlice].u_link.u_retry.offer_q.tgt) == HungCore) ||
      (u_dut.g_link[HungSlice].u_link.u_retry.offer2_valid_q &&
       int'(u_dut.g_link[HungSlice].u_link.u_retry.offer2_q.tgt) == HungCore) ||
      (u_dut.g_link[HungSlice].u_link.u_retry.u_pool.sent_q[0][HungCore] != '0) ||
      (u_dut.g_link[HungSlice].u_link.u_retry.u_pool.sent_q[1][HungCore] != '0);

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  string     test;
  int        traffic_cycles;
  int        port_req_rate;
  int        port_rsp_rate;
  int        port_dat_rate;
  int        port_fwd_rate;
  int        fwd_dropped;
  int        slice_snp_rate;
  int        slice_rsp_rate;
  int        slice_dat_rate;
  int        send_rate;
  int        reject_rate;
  int        reserve_rate;
  int        port_sink      [ NumPorts] [        3];
  int        slice_sink     [NumSlices] [        3];
  int        snp_depth      [ NumPorts];
  int        rsp_depth      [ NumPorts];
  int        dat_depth      [ NumPorts];

  // ===========================================================================
  // Model state
  // ===========================================================================

  int        cyc;
  int        errors;
  bit        traffic_on;
  bit        draining;
  int        last_progress;
  int        delivered;

  // Port senders, with credits granted by the crossbar
  req_flit_t send_req       [ NumPorts] [        $];
  rsp_flit_t send_rsp       [ NumPorts] [        $];
  dat_flit_t send_dat       [ NumPorts] [        $];
  int        req_credit     [ NumPorts];
  int        rsp_credit     [ NumPorts];
  int        dat_credit     [ NumPorts];
  int        fwd_credit     [ NumPorts];

  // Port receivers
  int        snp_occ        [ NumPorts];
  int        rsp_occ        [ NumPorts];
  int        dat_occ        [ NumPorts];
  int        snp_owed       [ NumPorts];
  int        rsp_owed       [ NumPorts];
  int        dat_owed       [ NumPorts];
  int        port_open      [ NumPorts];
  txn_id_t   port_open_txn  [ NumPorts];

  // Slice receivers, which keep REQs to decide rejections when they are consumed
  req_flit_t slice_req_buf  [NumSlices] [        $];
  int        slice_rsp_occ  [NumSlices];
  int        slice_dat_occ  [NumSlices];
  int        slice_req_owed [NumSlices];
  int        slice_rsp_owed [NumSlices];
  int        slice_dat_owed [NumSlices];
  int        slice_open     [NumSlices];
  int        init_cycle     [NumSlices];
  bit        slice_ready    [NumSlices];
  bit        all_init;

  // Slice senders
  snp_link_t send_snp       [NumSlices] [        $];
  rsp_flit_t send_srsp      [NumSlices] [        $];
  dat_flit_t send_sdat      [NumSlices] [        $];
  int        snp_credit     [NumSlices];
  // Entries each slice has sent or reserved toward a port and not had back
  int        srsp_owe       [NumSlices] [ NumPorts];
  int        sdat_owe       [NumSlices] [ NumPorts];
  bit        sdat_cont      [NumSlices];
  int        sdat_cont_at   [NumSlices];

  // Expected messages per source, destination and channel, in order
  req_flit_t exp_req        [ NumPorts] [NumSlices] [$];
  rsp_flit_t exp_rspu       [ NumPorts] [NumSlices] [$];
  dat_flit_t exp_datu       [ NumPorts] [NumSlices] [$];
  dat_flit_t exp_datf       [ NumPorts] [ NumPorts] [$];
  snp_flit_t exp_snp        [NumSlices] [ NumCores] [$];
  int        exp_snp_id     [NumSlices] [ NumCores] [$];
  rsp_flit_t exp_rspd       [NumSlices] [ NumPorts] [$];
  dat_flit_t exp_datd       [NumSlices] [ NumPorts] [$];
  int        snp_left       [int];
  int        snp_next_id;

  // Credit bookkeeping of the crossbar buffers
  int        xret_req       [ NumPorts];
  int        xret_rsp       [ NumPorts];
  int        xret_dat       [ NumPorts];
  int        xret_fwd       [ NumPorts];
  int        left_req       [ NumPorts];
  int        left_rsp       [ NumPorts];
  int        left_dat       [ NumPorts];
  int        left_fwd       [ NumPorts];
  int        xret_snp       [NumSlices];
  int        xret_srsp      [NumSlices] [ NumPorts];
  int        xret_sdat      [NumSlices] [ NumPorts];
  int        snp_done       [NumSlices];
  int        left_srsp      [NumSlices] [ NumPorts];
  int        left_sdat      [NumSlices] [ NumPorts];

  // Retry and Grant
  typedef struct packed {
    txn_id_t txn;
    logic    pool;
  } retry_t;

  retry_t    exp_retry         [NumSlices] [ NumCores] [       $];
  int        rej_total         [NumSlices] [ NumPools];
  int        res_total         [NumSlices] [ NumPools];
  int        grant_total       [NumSlices] [ NumPools];
  int        grant_seen        [NumSlices] [ NumPools];
  int        retry_wait        [NumSlices] [ NumCores] [NumPools];
  int        window_start      [NumSlices] [ NumCores] [NumPools];
  int        max_window;
  int        retries_seen;
  bit        pend_model_q      [NumSlices] [ NumPools];
  int        pend_stable       [NumSlices] [ NumPools];
  int        pend_miss         [NumSlices] [ NumPools];
  // Slice model of the rejections owed a reservation, which counts every given-back one again,
  // the cores it marks at their pool share, and the cycle each bit was set
  int        res_owed          [NumSlices] [ NumPools];
  core_vec_t share_held        [NumSlices] [ NumPools];
  int        held_since        [NumSlices] [ NumPools] [NumCores];
  int        excess_cycles     [NumSlices] [ NumPools];
  int        given_back        [NumSlices];
  int        held_grants;
  int        held_pending;

  // Directed tests
  int        phase;
  int        phase_cycle;
  int        mark_first;
  int        mark_last;
  int        mark_count;
  int        lat_sent;
  int        lat_result        [        6];
  int        lines_seen;

  // Snoop tests
  int        snp_sent_cyc      [int];
  int        snp_wait_max;
  int        snp_stream        [NumSlices];
  int        snp_starved       [NumSlices];
  int        snp_stream_next;
  bit        snp_stalled;

  // Ports whose core every slice treats as disabled, and per SNP, RSP and DAT the credits each
  // port returned and the messages or beats it received
  bit        port_gone         [ NumPorts];
  int        port_returned     [ NumPorts] [        3];
  int        port_taken        [ NumPorts] [        3];
  int        sink_dropped;

  // Hung core test
  int        hung_first_cycle;
  int        hung_last_cycle;
  int        hung_gone_cycle;
  int        hung_arrival;
  int        hung_dropped;
  bit        hung_slice_done   [NumSlices];
  int        hung_grants       [NumSlices] [ NumPools];
  bit        hung_seen_grant;
  bit        hung_seen_retry;
  bit        hung_seen_data;
  int        hung_blocked;

  // Cut message and stalled forward tests
  int        cut_seen;
  bit        cut_fill_pending;
  int        cut_disable_cycle;
  dat_flit_t cut_first;
  int        stall_home_last;

  // Slice link test
  int        link_next_port    [        2];
  int        link_rsp_seen;
  int        link_dat_seen;

  // Give-back test
  int        give_unreserved;
  int        give_start;

  // I/O port test
  int        io_open           [    NumIo] [NumSlices];
  int        io_req_sent       [    NumIo];
  int        io_req_seen       [    NumIo];
  int        io_rsp_seen       [    NumIo];
  int        io_dat_seen       [    NumIo];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The simulator stops at the first $error, so the verdict line goes first
  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s at cycle %0d: %s", test, cyc, message);
    $error("%s", message);
  endtask

  // Slice of a line: bit b of the line address folds into bit (b - 6) mod 3
  function automatic int slice_of(addr_t addr);
    /* verilator no_inline_task */
    logic [2:0] fold;
    fold = '0;
    /* verilator unroll_disable */
    for (int bit_pos = 6; bit_pos < 48; bit_pos++) begin
      fold[(bit_pos-6)%3] ^= addr[bit_pos];
    end
    return int'(fold);
  endfunction

  function automatic addr_t addr_for_slice(int slice);
    /* verilator no_inline_task */
    addr_t addr;
    addr      = {$urandom(), $urandom()};
    addr[5:0] = '0;
    addr[8:6] ^= 3'(slice_of(addr) ^ slice);
    return addr;
  endfunction

  function automatic beat_t random_beat();
    /* verilator no_inline_task */
    beat_t beat;
    /* verilator unroll_disable */
    for (int word = 0; word < 8; word++) begin
      beat[word*32+:32] = $urandom();
    end
    return beat;
  endfunction

  function automatic bit chance(int percent);
    /* verilator no_inline_task */
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic req_flit_t new_req(int port, int slice);
    /* verilator no_inline_task */
    req_flit_t req;
    if (port >= NumCores) begin
      req.op = req_op_e'($urandom_range(8, 6));
    end else begin
      req.op = req_op_e'($urandom_range(5, 0));
    end
    req.src     = node_id_t'(port);
    req.txn     = txn_id_t'($urandom());
    req.addr    = addr_for_slice(slice);
    req.granted = 1'($urandom());
    req.part    = part_id_t'($urandom());
    req.atom_op = atom_op_e'($urandom_range(9, 0));
    req.atom_dw = 1'($urandom());
    return req;
  endfunction

  function automatic rsp_flit_t new_rsp(int src_node, int tgt_node, bit from_slice);
    /* verilator no_inline_task */
    rsp_flit_t rsp;
    if (from_slice) begin
      rsp.op = chance(50) ? RspComp : RspDbid;
    end else begin
      rsp.op = chance(50) ? RspSnpResp : RspCompAck;
    end
    rsp.src   = node_id_t'(src_node);
    rsp.tgt   = node_id_t'(tgt_node);
    rsp.txn   = txn_id_t'($urandom());
    rsp.dbid  = dbid_t'($urandom());
    rsp.state = moesi_e'($urandom_range(4, 0));
    rsp.fwded = 1'($urandom());
    rsp.copy  = 1'($urandom());
    rsp.pool  = pool_e'($urandom_range(3, 0));
    rsp.err   = resp_err_e'($urandom_range(2, 0));
    return rsp;
  endfunction

  task automatic queue_dat(bit from_slice, int src, int tgt_node, int beats, dat_op_e op);
    dat_flit_t beat;
    beat.op    = op;
    beat.src   = node_id_t'(from_slice ? NodeSliceBase + src : src);
    beat.tgt   = node_id_t'(tgt_node);
    beat.txn   = txn_id_t'($urandom());
    beat.dbid  = dbid_t'($urandom());
    beat.state = moesi_e'($urandom_range(4, 0));
    beat.err   = resp_err_e'($urandom_range(2, 0));
    /* verilator unroll_disable */
    for (int index = 0; index < beats; index++) begin
      beat.beat   = 1'(index);
      beat.last   = (index == beats - 1);
      beat.poison = 1'($urandom());
      beat.cancel = 1'($urandom());
      beat.be     = {$urandom(), $urandom()};
      beat.data   = random_beat();
      if (from_slice) begin
        send_sdat[src].push_back(beat);
      end else begin
        send_dat[src].push_back(beat);
      end
    end
  endtask

  task automatic queue_snp(int slice, core_vec_t targets);
    snp_link_t snp;
    snp.targets      = targets;
    snp.flit.op      = snp_op_e'($urandom_range(5, 0));
    snp.flit.src     = node_id_t'(NodeSliceBase + slice);
    snp.flit.htid    = dbid_t'($urandom());
    snp.flit.addr    = addr_for_slice(slice);
    snp.flit.copy    = 1'($urandom());
    snp.flit.fwd     = 1'($urandom());
    snp.flit.fwd_tgt = node_id_t'($urandom_range(NumPorts - 1, 0));
    snp.flit.fwd_txn = txn_id_t'($urandom());
    send_snp[slice].push_back(snp);
  endtask

  // Port for slice RSP and DAT, half of them to the bridges in the I/O test
  // The hung core gets only its own directed traffic
  function automatic bit hung_off();
    return test == "hung_core";
  endfunction

  function automatic int random_dest();
    int dest;
    if (test == "io_ports" && chance(50)) begin
      return NumCores + $urandom_range(NumIo - 1, 0);
    end
    dest = $urandom_range(NumPorts - 1, 0);
    if (hung_off() && dest == HungCore) begin
      dest = HungCore + 1;
    end
    return dest;
  endfunction

  function automatic int random_port_except(int port);
    /* verilator no_inline_task */
    int pick;
    pick = $urandom_range(NumPorts - 2, 0);
    return (pick >= port) ? pick + 1 : pick;
  endfunction

  // ===========================================================================
  // Test configuration
  // ===========================================================================

  task automatic set_sinks(int low, int high);
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      /* verilator unroll_disable */
      for (int chan = 0; chan < 3; chan++) begin
        port_sink[port][chan] = $urandom_range(high, low);
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      /* verilator unroll_disable */
      for (int chan = 0; chan < 3; chan++) begin
        slice_sink[slice][chan] = $urandom_range(high, low);
      end
    end
  endtask

  task automatic configure();
    if (!$value$plusargs("test=%s", test)) begin
      test = "smoke";
    end
    traffic_cycles = 3000;
    port_req_rate  = 0;
    port_rsp_rate  = 0;
    port_dat_rate  = 0;
    port_fwd_rate  = 0;
    slice_snp_rate = 0;
    slice_rsp_rate = 0;
    slice_dat_rate = 0;
    send_rate      = 100;
    reject_rate    = 0;
    reserve_rate   = 0;
    set_sinks(100, 100);
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      snp_depth[port] = $urandom_range(4, 2);
      rsp_depth[port] = $urandom_range(4, 2);
      dat_depth[port] = $urandom_range(8, 4);
    end

    case (test)
      "smoke": begin
        traffic_cycles = 2000;
        port_req_rate  = 4;
        port_rsp_rate  = 2;
        port_dat_rate  = 2;
        port_fwd_rate  = 2;
        slice_snp_rate = 4;
        slice_rsp_rate = 6;
        slice_dat_rate = 6;
      end
      "random_all", "random_long": begin
        traffic_cycles = (test == "random_long") ? 20000 : 6000;
        port_req_rate  = 25;
        port_rsp_rate  = 10;
        port_dat_rate  = 8;
        port_fwd_rate  = 8;
        slice_snp_rate = 15;
        slice_rsp_rate = 30;
        slice_dat_rate = 30;
        send_rate      = 70;
        reject_rate    = 25;
        reserve_rate   = 30;
        set_sinks(15, 100);
      end
      "retry_grant": begin
        traffic_cycles = 8000;
        port_req_rate  = 40;
        port_rsp_rate  = 4;
        slice_rsp_rate = 10;
        reject_rate    = 60;
        reserve_rate   = 8;
        set_sinks(20, 100);
      end
      "snoop_multicast": begin
        traffic_cycles = 5000;
        slice_snp_rate = 60;
        slice_rsp_rate = 10;
        port_rsp_rate  = 5;
        set_sinks(10, 70);
      end
      "forward", "forward_disabled": begin
        traffic_cycles = 5000;
        port_fwd_rate  = 40;
        port_dat_rate  = 10;
        slice_dat_rate = 40;
        send_rate      = 80;
        set_sinks(20, 100);
      end
      "hol_req", "hol_dat", "latency": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          dat_depth[port] = 8;
        end
        // The blocked destinations: slice 1 takes no REQ, core 3 takes no DAT
        slice_sink[1][0] = (test == "hol_req") ? 0 : 100;
        if (test == "hol_dat") begin
          dat_depth[3]    = 4;
          port_sink[3][2] = 0;
        end
      end
      "dat_throughput": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          dat_depth[port] = 8;
        end
      end
      "snoop_stall", "snoop_release": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          snp_depth[port] = (test == "snoop_stall") ? 8 : 4;
        end
      end
      "snoop_order": begin
        traffic_cycles = 8000;
        slice_snp_rate = 70;
        slice_rsp_rate = 10;
        port_rsp_rate  = 5;
        set_sinks(10, 100);
      end
      "snoop_throughput": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          snp_depth[port] = 4;
        end
      end
      "hung_core": begin
        traffic_cycles = 6000;
        port_req_rate  = 20;
        port_rsp_rate  = 5;
        port_dat_rate  = 5;
        port_fwd_rate  = 8;
        slice_snp_rate = 5;
        slice_rsp_rate = 20;
        slice_dat_rate = 20;
        send_rate      = 80;
        reject_rate    = 30;
        reserve_rate   = 20;
        set_sinks(30, 100);
        snp_depth[HungCore] = 2;
        rsp_depth[HungCore] = 1;
        dat_depth[HungCore] = 2;
      end
      "link_stall", "link_stall_many": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          if (link_stalled(port)) begin
            rsp_depth[port] = 2;
            dat_depth[port] = 4;
          end
        end
      end
      "cut_to_slice", "cut_to_core", "fwd_stall": begin
        traffic_cycles = 0;
        /* verilator unroll_disable */
        for (int port = 0; port < NumPorts; port++) begin
          dat_depth[port] = 8;
        end
        dat_depth[StallRequester] = 4;
      end
      // Sinks at full rate, so that a Grant loaded before a share bit leaves within HeldLag
      "share_held": begin
        traffic_cycles = 8000;
        port_req_rate  = 40;
        port_rsp_rate  = 4;
        slice_rsp_rate = 10;
        reject_rate    = 60;
        reserve_rate   = 30;
      end
      "give_back": begin
        traffic_cycles = 0;
        reserve_rate   = 100;
      end
      "io_ports": begin
        traffic_cycles = 6000;
        port_req_rate  = 30;
        port_rsp_rate  = 5;
        port_dat_rate  = 8;
        port_fwd_rate  = 10;
        slice_rsp_rate = 30;
        slice_dat_rate = 30;
        send_rate      = 80;
        reject_rate    = 60;
        reserve_rate   = 20;
        set_sinks(20, 100);
      end
      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase
  endtask

  // ===========================================================================
  // Observation of the crossbar outputs
  // ===========================================================================

  task automatic progress();
    last_progress = cyc;
    delivered++;
  endtask

  task automatic check_port_dat(int port, dat_flit_t beat);
    int src;
    dat_flit_t expected;
    src = int'(beat.src);
    // Beats of one message arrive together at an output
    if (port_open[port] >= 0 && (port_open[port] != src || port_open_txn[port] != beat.txn)) begin
      fail($sformatf(
           "DAT interleaved at port %0d: open %0d, beat from %0d", port, port_open[port], src));
    end
    port_open[port]     = beat.last ? -1 : src;
    port_open_txn[port] = beat.txn;
    if (src >= NodeSliceBase) begin
      src = src - NodeSliceBase;
      if (exp_datd[src][port].size() == 0) begin
        fail($sformatf("unexpected DAT at port %0d from slice %0d", port, src));
        return;
      end
      expected = exp_datd[src][port].pop_front();
      left_sdat[src][port]++;
      if (src == LinkSlice && link_free(port) && link_counting()) begin
        link_dat_seen++;
      end
    end else begin
      if (src >= NumPorts || exp_datf[src][port].size() == 0) begin
        fail($sformatf("unexpected DAT at port %0d from node %0d", port, src));
        return;
      end
      expected = exp_datf[src][port].pop_front();
      // The closing beat of a cut forward spent no credit of its sender
      if (cut_fill_pending && src == CutCore && exp_datf[src][port].size() == 0) begin
        cut_fill_pending = 1'b0;
      end else begin
        left_fwd[src]++;
      end
    end
    if (beat !== expected) begin
      fail($sformatf("DAT mismatch at port %0d: got %h expected %h", port, beat, expected));
    end
  endtask

  // The Grant bound is kept for every core that consumes RSP. Once the hung core stops, the
  // other cores are granted while it waits.
  function automatic bit bound_kept(int core);
    return !(test == "hung_core" && core == HungCore && phase >= 1);
  endfunction

  task automatic check_retry(int port, rsp_flit_t rsp);
    int     slice;
    int     pool;
    bit     kept;
    retry_t expected;
    slice = int'(rsp.src) - NodeSliceBase;
    pool  = int'(rsp.pool);
    kept  = bound_kept(port);
    if (port >= NumCores || slice < 0 || pool >= NumPools || int'(rsp.tgt) != port) begin
      fail($sformatf("bad Retry or Grant at port %0d: %h", port, rsp));
      return;
    end
    if (rsp.op == RspRetry) begin
      if (exp_retry[slice][port].size() == 0) begin
        fail($sformatf("unexpected Retry at core %0d from slice %0d", port, slice));
        return;
      end
      expected = exp_retry[slice][port].pop_front();
      if (expected.txn != rsp.txn || int'(expected.pool) != pool) begin
        fail($sformatf(
             "Retry mismatch at core %0d: txn %0d pool %0d, expected txn %0d pool %0d",
             port,
             rsp.txn,
             pool,
             expected.txn,
             expected.pool
             ));
      end
      retries_seen++;
      if (retry_wait[slice][port][pool] == 0) begin
        window_start[slice][port][pool] = grant_seen[slice][pool];
      end
      retry_wait[slice][port][pool]++;
    end else begin
      grant_seen[slice][pool]++;
      grant_total[slice][pool]++;
      if (port == HungCore) begin
        hung_grants[slice][pool]++;
      end
      if (grant_total[slice][pool] > res_total[slice][pool]) begin
        fail($sformatf("more Grants than reservations at slice %0d pool %0d", slice, pool));
      end
      if (share_held[slice][pool][port] && cyc - held_since[slice][pool][port] > HeldLag) begin
        fail($sformatf(
             "Grant of slice %0d pool %0d reached core %0d held at its share since cycle %0d",
             slice,
             pool,
             port,
             held_since[slice][pool][port]
             ));
      end
      if (share_held[slice][pool][port]) begin
        held_grants++;
      end
      if (retry_wait[slice][port][pool] == 0) begin
        fail($sformatf(
             "Grant to core %0d from slice %0d pool %0d without a Retry", port, slice, pool));
        return;
      end
      if (kept && grant_seen[slice][pool] - window_start[slice][port][pool] > GrantBound) begin
        fail($sformatf(
             "core %0d granted after %0d grants of slice %0d pool %0d",
             port,
             grant_seen[slice][pool] - window_start[slice][port][pool],
             slice,
             pool
             ));
      end
      if (kept && grant_seen[slice][pool] - window_start[slice][port][pool] > max_window) begin
        max_window = grant_seen[slice][pool] - window_start[slice][port][pool];
      end
      retry_wait[slice][port][pool]--;
      window_start[slice][port][pool] = grant_seen[slice][pool];
    end
  endtask

  // Grants that reach their cores in one cycle have no order at the ports, so those of one
  // slice and pool are counted in the order of its round, from the core granted last
  typedef struct {
    int        port;
    rsp_flit_t rsp;
  } arrived_grant_t;

  arrived_grant_t arrived     [        $];
  int             last_granted[NumSlices] [NumPools];

  function automatic int round_place(arrived_grant_t grant);
    int slice;
    int pool;
    slice = int'(grant.rsp.src) - NodeSliceBase;
    pool  = int'(grant.rsp.pool);
    if (slice < 0 || slice >= NumSlices || pool >= NumPools || grant.port >= NumCores) begin
      return 0;
    end
    return ((slice * NumPools + pool) * NumCores) +
           ((grant.port - last_granted[slice][pool] - 1 + 2 * NumCores) % NumCores);
  endfunction

  task automatic count_grants();
    while (arrived.size() != 0) begin
      int first;
      first = 0;
      /* verilator unroll_disable */
      foreach (arrived[index]) begin
        if (round_place(arrived[index]) < round_place(arrived[first])) begin
          first = index;
        end
      end
      check_retry(arrived[first].port, arrived[first].rsp);
      if (int'(arrived[first].rsp.src) >= NodeSliceBase &&
          int'(arrived[first].rsp.src) < NodeSliceBase + NumSlices &&
          int'(arrived[first].rsp.pool) < NumPools && arrived[first].port < NumCores) begin
        last_granted[int'(arrived[first].rsp.src)-NodeSliceBase][int'(arrived[first].rsp.pool)] =
            arrived[first].port;
      end
      arrived.delete(first);
    end
  endtask

  task automatic observe_ports();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      port_out_t out;
      out = port_out[port];

      port_taken[port][0] += int'(out.snp_valid);
      port_taken[port][1] += int'(out.rsp_valid);
      port_taken[port][2] += int'(out.dat_valid);
      if (out.snp_valid || out.rsp_valid || out.dat_valid) begin
        if (port_gone[port]) begin
          fail($sformatf("message at port %0d, whose core every slice treats as disabled", port));
        end
        if (port == HungCore) begin
          hung_arrival = cyc;
        end
      end

      // SNP
      if (out.snp_valid) begin
        int slice;
        int id;
        progress();
        slice = int'(out.snp.src) - NodeSliceBase;
        if (port >= NumCores || slice < 0 || exp_snp[slice][port].size() == 0) begin
          fail($sformatf("unexpected SNP at port %0d: %h", port, out.snp));
        end else begin
          if (out.snp !== exp_snp[slice][port].pop_front()) begin
            fail($sformatf("SNP mismatch at core %0d from slice %0d", port, slice));
          end
          id = exp_snp_id[slice][port].pop_front();
          if (port != StallCore || !snp_stalled) begin
            if (cyc - snp_sent_cyc[id] > snp_wait_max) begin
              snp_wait_max = cyc - snp_sent_cyc[id];
            end
          end
          if (cyc >= phase_cycle + StreamWarmup && cyc < phase_cycle + StreamWarmup + StreamCycles) begin
            snp_stream[slice]++;
          end
          snp_left[id]--;
          if (snp_left[id] == 0) begin
            snp_done[slice]++;
            snp_left.delete(id);
            snp_sent_cyc.delete(id);
          end
        end
        snp_occ[port]++;
        if (snp_occ[port] > snp_depth[port]) begin
          fail($sformatf("SNP credits exceeded at port %0d", port));
        end
      end

      // RSP
      if (out.rsp_valid) begin
        int slice;
        progress();
        if (out.rsp.op == RspGrant) begin
          arrived.push_back('{port: port, rsp: out.rsp});
        end else if (out.rsp.op == RspRetry) begin
          check_retry(port, out.rsp);
        end else begin
          slice = int'(out.rsp.src) - NodeSliceBase;
          if (slice < 0 || exp_rspd[slice][port].size() == 0) begin
            fail($sformatf("unexpected RSP at port %0d: %h", port, out.rsp));
          end else begin
            if (out.rsp !== exp_rspd[slice][port].pop_front()) begin
              fail($sformatf("RSP mismatch at port %0d from slice %0d", port, slice));
            end
            left_srsp[slice][port]++;
            if (slice == LinkSlice && link_free(port) && link_counting()) begin
              link_rsp_seen++;
            end
            if (port >= NumCores) begin
              io_rsp_seen[port-NumCores]++;
            end
          end
        end
        rsp_occ[port]++;
        if (rsp_occ[port] > rsp_depth[port]) begin
          fail($sformatf("RSP credits exceeded at port %0d", port));
        end
      end

      // DAT
      if (out.dat_valid) begin
        progress();
        check_port_dat(port, out.dat);
        if (port >= NumCores) begin
          io_dat_seen[port-NumCores]++;
        end
        dat_occ[port]++;
        if (dat_occ[port] > dat_depth[port]) begin
          fail($sformatf("DAT credits exceeded at port %0d", port));
        end
        if (test == "dat_throughput" && out.dat.last && cyc >= phase_cycle + 500 &&
            cyc < phase_cycle + 3500) begin
          lines_seen++;
        end
        if (test == "hol_dat" && port == 5) begin
          if (mark_count == 0) begin
            mark_first = cyc;
          end
          mark_last = cyc;
          mark_count++;
        end
        if (test == "latency" && phase == 5) begin
          lat_result[5] = cyc - 1 - lat_sent;
        end
      end

      // Credits from the crossbar
      if (out.req_credit || out.rsp_credit || out.dat_credit || out.fwd_credit) begin
        if (!all_init) begin
          fail($sformatf("port %0d got a credit before every slice finished its walk", port));
        end
      end
      if (out.req_credit) begin
        req_credit[port]++;
        xret_req[port]++;
      end
      if (out.rsp_credit) begin
        rsp_credit[port]++;
        xret_rsp[port]++;
      end
      if (out.dat_credit) begin
        dat_credit[port]++;
        xret_dat[port]++;
      end
      if (out.fwd_credit) begin
        fwd_credit[port]++;
        xret_fwd[port]++;
      end
      if (test == "latency" && out.snp_valid && phase == 3) begin
        lat_result[3] = cyc - 1 - lat_sent;
      end
      if (test == "latency" && out.rsp_valid && phase == 4) begin
        lat_result[4] = cyc - 1 - lat_sent;
      end
    end
    count_grants();
  endtask

  task automatic observe_slices();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_in_t in;
      in = slice_in[slice];

      // REQ
      if (in.req_valid) begin
        int src;
        progress();
        src = int'(in.req.src);
        if (src >= NumPorts || exp_req[src][slice].size() == 0) begin
          fail($sformatf("unexpected REQ at slice %0d: %h", slice, in.req));
        end else begin
          if (in.req !== exp_req[src][slice].pop_front()) begin
            fail($sformatf("REQ mismatch at slice %0d from port %0d", slice, src));
          end
          left_req[src]++;
          if (src >= NumCores) begin
            io_req_seen[src-NumCores]++;
          end
        end
        slice_req_buf[slice].push_back(in.req);
        if (slice_req_buf[slice].size() > ReqDepth) begin
          fail($sformatf("REQ credits exceeded at slice %0d", slice));
        end
        if (test == "hol_req" && slice == 2) begin
          if (mark_count == 0) begin
            mark_first = cyc;
          end
          mark_last = cyc;
          mark_count++;
        end
        if (test == "latency" && phase == 0) begin
          lat_result[0] = cyc - 1 - lat_sent;
        end
      end

      // RSP
      if (in.rsp_valid) begin
        int src;
        progress();
        src = int'(in.rsp.src);
        if (src >= NumPorts || exp_rspu[src][slice].size() == 0) begin
          fail($sformatf("unexpected RSP at slice %0d: %h", slice, in.rsp));
        end else begin
          if (in.rsp !== exp_rspu[src][slice].pop_front()) begin
            fail($sformatf("RSP mismatch at slice %0d from port %0d", slice, src));
          end
          left_rsp[src]++;
        end
        slice_rsp_occ[slice]++;
        if (slice_rsp_occ[slice] > RspDepth) begin
          fail($sformatf("RSP credits exceeded at slice %0d", slice));
        end
        if (test == "latency" && phase == 1) begin
          lat_result[1] = cyc - 1 - lat_sent;
        end
      end

      // DAT
      if (in.dat_valid) begin
        int src;
        progress();
        src = int'(in.dat.src);
        // A message of a disabled core may end after its first beat
        if (slice_open[slice] >= 0 && slice_open[slice] != src) begin
          if (slice_open[slice] < NumCores && port_gone[slice_open[slice]]) begin
            cut_seen++;
          end else begin
            fail($sformatf("DAT interleaved at slice %0d", slice));
          end
        end
        slice_open[slice] = in.dat.last ? -1 : src;
        if (src >= NumPorts || exp_datu[src][slice].size() == 0) begin
          fail($sformatf("unexpected DAT at slice %0d: %h", slice, in.dat));
        end else begin
          if (in.dat !== exp_datu[src][slice].pop_front()) begin
            fail($sformatf("DAT mismatch at slice %0d from port %0d", slice, src));
          end
          left_dat[src]++;
        end
        slice_dat_occ[slice]++;
        if (slice_dat_occ[slice] > DatDepth) begin
          fail($sformatf("DAT credits exceeded at slice %0d", slice));
        end
        if (test == "latency" && phase == 2) begin
          lat_result[2] = cyc - 1 - lat_sent;
        end
      end

      // Credits from the crossbar, RSP and DAT per port
      if (in.snp_credit) begin
        snp_credit[slice]++;
        xret_snp[slice]++;
      end
      /* verilator unroll_disable */
      for (int port = 0; port < MaxPorts; port++) begin
        if (port >= NumPorts) begin
          if (in.rsp_credit[port] || in.dat_credit[port]) begin
            fail($sformatf("slice %0d got a credit for port %0d, which does not exist", slice, port
                 ));
          end
          continue;
        end
        if (in.rsp_credit[port]) begin
          srsp_owe[slice][port]--;
          xret_srsp[slice][port]++;
        end
        if (in.dat_credit[port]) begin
          sdat_owe[slice][port]--;
          xret_sdat[slice][port]++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Receivers: consumption and credit return
  // ===========================================================================

  port_in_t next_port[NumPorts];
  slice_out_t next_slice[NumSlices];

  // Credits staged in the last two steps, counted once they reach the ports
  bit staged_credit[NumPorts][3];
  bit staged_older[NumPorts][3];

  task automatic sink_ports();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      // the crossbar ignores what a dropped port returns
      /* verilator unroll_disable */
      for (int chan = 0; chan < 3; chan++) begin
        if (staged_older[port][chan] && !((port < NumCores) && dut_port_disabling[port%NumCores]))
          port_returned[port][chan]++;
        staged_older[port][chan]  = staged_credit[port][chan];
        staged_credit[port][chan] = 1'b0;
      end
      if (snp_occ[port] > 0 && chance(port_sink[port][0])) begin
        snp_occ[port]--;
        snp_owed[port]++;
      end
      if (rsp_occ[port] > 0 && chance(port_sink[port][1])) begin
        rsp_occ[port]--;
        rsp_owed[port]++;
      end
      if (dat_occ[port] > 0 && chance(port_sink[port][2])) begin
        dat_occ[port]--;
        dat_owed[port]++;
      end
      if (snp_owed[port] > 0 && port < NumCores) begin
        next_port[port].snp_credit = 1'b1;
        snp_owed[port]--;
        staged_credit[port][0] = 1'b1;
      end
      if (rsp_owed[port] > 0) begin
        next_port[port].rsp_credit = 1'b1;
        rsp_owed[port]--;
        staged_credit[port][1] = 1'b1;
      end
      if (dat_owed[port] > 0) begin
        next_port[port].dat_credit = 1'b1;
        dat_owed[port]--;
        staged_credit[port][2] = 1'b1;
      end
    end
  endtask

  task automatic sink_slices();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (!slice_ready[slice]) begin
        if (cyc >= init_cycle[slice]) begin
          slice_ready[slice] = 1'b1;
        end
      end
      next_slice[slice].init_done = slice_ready[slice];

      // REQs are consumed in order, and a core request may be rejected as it is taken
      if (slice_req_buf[slice].size() > 0 && chance(slice_sink[slice][0])) begin
        req_flit_t req;
        req = slice_req_buf[slice].pop_front();
        slice_req_owed[slice]++;
        if (int'(req.src) >= NumCores && int'(req.src) < NumPorts) begin
          io_open[int'(req.src)-NumCores][slice]--;
        end
        if (int'(req.src) < NumCores &&
            ((test == "hung_core" && int'(req.src) == HungCore) ||
             (test == "give_back" && int'(req.src) == GiveCore) || chance(
                reject_rate
            ))) begin
          retry_t entry;
          entry.txn  = req.txn;
          entry.pool = 1'($urandom());
          exp_retry[slice][req.src].push_back(entry);
          rej_total[slice][entry.pool]++;
          res_owed[slice][entry.pool]++;
          next_slice[slice].rej_valid = 1'b1;
          next_slice[slice].rej.src   = req.src;
          next_slice[slice].rej.txn   = req.txn;
          next_slice[slice].rej.pool  = pool_e'(entry.pool);
        end
      end
      if (slice_rsp_occ[slice] > 0 && chance(slice_sink[slice][1])) begin
        slice_rsp_occ[slice]--;
        slice_rsp_owed[slice]++;
      end
      if (slice_dat_occ[slice] > 0 && chance(slice_sink[slice][2])) begin
        slice_dat_occ[slice]--;
        slice_dat_owed[slice]++;
      end

      // Like the slice, credits leave only after the walk
      if (slice_ready[slice]) begin
        if (slice_req_owed[slice] > 0) begin
          next_slice[slice].req_credit = 1'b1;
          slice_req_owed[slice]--;
        end
        if (slice_rsp_owed[slice] > 0) begin
          next_slice[slice].rsp_credit = 1'b1;
          slice_rsp_owed[slice]--;
        end
        if (slice_dat_owed[slice] > 0) begin
          next_slice[slice].dat_credit = 1'b1;
          slice_dat_owed[slice]--;
        end
      end

      // Tracker model: an entry frees and is reserved while grants are pending and a
      // rejection is owed one. A reservation handed back returns to the pool and its rejection
      // is owed one again.
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        res_total[slice][pool] -= int'(slice_in[slice].unreserve[pool]);
        res_owed[slice][pool] += int'(slice_in[slice].unreserve[pool]);
        given_back[slice] += int'(slice_in[slice].unreserve[pool]);
        if (slice_in[slice].grant_pend[pool] && res_owed[slice][pool] > 0 && chance(
                reserve_rate
            )) begin
          next_slice[slice].reserve[pool] = 1'b1;
          res_total[slice][pool]++;
          res_owed[slice][pool]--;
        end
        next_slice[slice].share_held[pool] = share_held[slice][pool];
      end
    end
  endtask

  // ===========================================================================
  // Senders
  // ===========================================================================

  task automatic send_ports();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      if (send_req[port].size() > 0 && req_credit[port] > 0 && chance(send_rate)) begin
        req_flit_t req;
        req = send_req[port].pop_front();
        req_credit[port]--;
        next_port[port].req_valid = 1'b1;
        next_port[port].req       = req;
        exp_req[port][slice_of(req.addr)].push_back(req);
      end
      if (send_rsp[port].size() > 0 && rsp_credit[port] > 0 && chance(send_rate)) begin
        rsp_flit_t rsp;
        rsp = send_rsp[port].pop_front();
        rsp_credit[port]--;
        next_port[port].rsp_valid = 1'b1;
        next_port[port].rsp       = rsp;
        exp_rspu[port][int'(rsp.tgt)-NodeSliceBase].push_back(rsp);
      end
      // The oldest beat whose counter has a credit, forwards and DAT for the home apart
      if (send_dat[port].size() > 0 && chance(send_rate)) begin
        int pick;
        bit seen [2];
        pick = -1;
        seen = '{1'b0, 1'b0};
        /* verilator unroll_disable */
        foreach (send_dat[port][index]) begin
          bit fwd;
          fwd = int'(send_dat[port][index].tgt) < NumPorts;
          if (!seen[fwd]) begin
            seen[fwd] = 1'b1;
            if (pick < 0 && (fwd ? fwd_credit[port] > 0 : dat_credit[port] > 0)) begin
              pick = index;
            end
          end
        end
        if (pick >= 0) begin
          dat_flit_t beat;
          beat = send_dat[port][pick];
          send_dat[port].delete(pick);
          next_port[port].dat_valid = 1'b1;
          next_port[port].dat       = beat;
          if (int'(beat.tgt) >= NodeSliceBase) begin
            dat_credit[port]--;
            exp_datu[port][int'(beat.tgt)-NodeSliceBase].push_back(beat);
          end else begin
            fwd_credit[port]--;
            if (port < NumCores && port_gone[port]) begin
              // A dropped beat frees its credit without leaving the crossbar
              fwd_dropped++;
              left_fwd[port]++;
            end else if (port_gone[int'(beat.tgt)]) begin
              sink_dropped++;
              left_fwd[port]++;
            end else begin
              exp_datf[port][int'(beat.tgt)].push_back(beat);
            end
          end
        end
      end
    end
  endtask

  task automatic send_slices();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (!slice_ready[slice]) begin
        continue;
      end
      if (send_snp[slice].size() > 0 && snp_credit[slice] == 0) begin
        snp_starved[slice]++;
      end
      if (send_snp[slice].size() > 0 && snp_credit[slice] > 0 && chance(send_rate)) begin
        snp_link_t snp;
        snp = send_snp[slice].pop_front();
        snp_credit[slice]--;
        next_slice[slice].snp_valid = 1'b1;
        next_slice[slice].snp       = snp;
        snp_left[snp_next_id]       = $countones(snp.targets);
        snp_sent_cyc[snp_next_id]   = cyc;
        /* verilator unroll_disable */
        for (int core = 0; core < NumCores; core++) begin
          if (snp.targets[core]) begin
            exp_snp[slice][core].push_back(snp.flit);
            exp_snp_id[slice][core].push_back(snp_next_id);
          end
        end
        snp_next_id++;
      end
      if (send_srsp[slice].size() > 0 && chance(send_rate)) begin
        int pick;
        pick = first_fitting(slice, 1'b0);
        if (pick >= 0) begin
          rsp_flit_t rsp;
          rsp = send_srsp[slice][pick];
          send_srsp[slice].delete(pick);
          srsp_owe[slice][int'(rsp.tgt)]++;
          next_slice[slice].rsp_valid = 1'b1;
          next_slice[slice].rsp       = rsp;
          if (port_gone[int'(rsp.tgt)]) begin
            sink_dropped++;
            left_srsp[slice][int'(rsp.tgt)]++;
          end else begin
            exp_rspd[slice][int'(rsp.tgt)].push_back(rsp);
          end
        end
      end
      // A line reserves room for both its beats with its first, and its second beat follows
      if (send_sdat[slice].size() > 0 && chance(send_rate)) begin
        int pick;
        pick = sdat_cont[slice] ? sdat_cont_at[slice] : first_fitting(slice, 1'b1);
        if (pick >= 0) begin
          dat_flit_t beat;
          beat = send_sdat[slice][pick];
          send_sdat[slice].delete(pick);
          if (!sdat_cont[slice]) begin
            sdat_owe[slice][int'(beat.tgt)] += beat.last ? 1 : 2;
          end
          sdat_cont[slice]            = !beat.last;
          sdat_cont_at[slice]         = pick;
          next_slice[slice].dat_valid = 1'b1;
          next_slice[slice].dat       = beat;
          if (port_gone[int'(beat.tgt)]) begin
            sink_dropped++;
            left_sdat[slice][int'(beat.tgt)]++;
          end else begin
            exp_datd[slice][int'(beat.tgt)].push_back(beat);
          end
        end
      end
    end
  endtask

  // Room in the link for more entries to one port: its own entries, then the shared part up to
  // the cap of one port
  function automatic bit link_fits(int owe[NumPorts], int port, int count, int own, int cap,
                                   int shared);
    int used;
    if (owe[port] + count <= own) begin
      return 1'b1;
    end
    if (owe[port] + count > cap) begin
      return 1'b0;
    end
    used = 0;
    /* verilator unroll_disable */
    for (int other = 0; other < NumPorts; other++) begin
      used += (owe[other] > own) ? owe[other] - own : 0;
    end
    used += owe[port] + count - ((owe[port] > own) ? owe[port] : own);
    return used <= shared;
  endfunction

  // Oldest queued message of a slice whose port has room, keeping each port's messages in order
  function automatic int first_fitting(int slice, bit dat);
    bit blocked[NumPorts];
    int owe[NumPorts];
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      blocked[port] = 1'b0;
      owe[port]     = dat ? sdat_owe[slice][port] : srsp_owe[slice][port];
    end
    if (dat) begin
      /* verilator unroll_disable */
      foreach (send_sdat[slice][index]) begin
        int port;
        int beats;
        port = int'(send_sdat[slice][index].tgt);
        if (send_sdat[slice][index].beat || blocked[port]) begin
          continue;
        end
        beats = send_sdat[slice][index].last ? 1 : 2;
        if (link_fits(owe, port, beats, LinkDatOwn, LinkDatCap, DatDepth)) begin
          return index;
        end
        blocked[port] = 1'b1;
      end
    end else begin
      /* verilator unroll_disable */
      foreach (send_srsp[slice][index]) begin
        int port;
        port = int'(send_srsp[slice][index].tgt);
        if (!blocked[port] && link_fits(owe, port, 1, LinkRspOwn, LinkRspCap, RspDepth)) begin
          return index;
        end
        blocked[port] = 1'b1;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  task automatic random_traffic();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      if (test == "hung_core" && port == HungCore) begin
        continue;
      end
      if (test == "io_ports" && port >= NumCores) begin
        int slice;
        slice = $urandom_range(NumSlices - 1, 0);
        if (io_open[port-NumCores][slice] < IoPerSlice) begin
          send_req[port].push_back(new_req(port, slice));
          io_open[port-NumCores][slice]++;
          io_req_sent[port-NumCores]++;
        end
      end else if (send_req[port].size() < SendLimit && chance(port_req_rate)) begin
        send_req[port].push_back(new_req(port, $urandom_range(NumSlices - 1, 0)));
      end
      if (send_rsp[port].size() < SendLimit && chance(port_rsp_rate)) begin
        send_rsp[port].push_back(new_rsp(
                                 port, NodeSliceBase + $urandom_range(NumSlices - 1, 0), 1'b0));
      end
      if (send_dat[port].size() < SendLimit) begin
        if (chance(port_dat_rate)) begin
          queue_dat(1'b0, port, NodeSliceBase + $urandom_range(NumSlices - 1, 0), 2, DatWriteData);
        end else if (port < NumCores && chance(port_fwd_rate)) begin
          int dest;
          dest = random_port_except(port);
          if (!(hung_off() && dest == HungCore)) begin
            queue_dat(1'b0, port, dest, $urandom_range(2, 1), DatCompData);
          end
        end
      end
    end
    // Cores stop and start taking snoops, one window at a time
    if (test == "snoop_order" && cyc % 64 == 0) begin
      /* verilator unroll_disable */
      for (int core = 0; core < NumCores; core++) begin
        port_sink[core][0] = chance(30) ? 0 : $urandom_range(100, 20);
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (send_snp[slice].size() < SendLimit && chance(slice_snp_rate)) begin
        core_vec_t targets;
        targets = chance(10) ? '1 : core_vec_t'($urandom());
        if (hung_off()) begin
          targets[HungCore] = 1'b0;
        end
        if (targets == '0) begin
          targets[$urandom_range(NumCores-1, 0)] = 1'b1;
        end
        queue_snp(slice, targets);
      end
      if (send_srsp[slice].size() < SendLimit && chance(slice_rsp_rate)) begin
        send_srsp[slice].push_back(new_rsp(NodeSliceBase + slice, random_dest(), 1'b1));
      end
      if (send_sdat[slice].size() < SendLimit && chance(slice_dat_rate)) begin
        queue_dat(1'b1, slice, random_dest(), $urandom_range(2, 1), DatCompData);
      end
    end
  endtask

  // One destination is starved of credits while the same source keeps full rate to another
  task automatic hol_req_traffic();
    case (phase)
      0: begin
        if (all_init && cyc > phase_cycle + 20) begin
          /* verilator unroll_disable */
          for (int count = 0; count <= ReqDepth; count++) begin
            send_req[0].push_back(new_req(0, 1));
          end
          phase       = 1;
          phase_cycle = cyc;
        end
      end
      1: begin
        if (cyc > phase_cycle + 60) begin
          if (slice_req_buf[1].size() != ReqDepth || exp_req[0][1].size() != 1) begin
            fail("blocked slice did not fill as expected");
          end
          /* verilator unroll_disable */
          for (int count = 0; count < 40; count++) begin
            send_req[0].push_back(new_req(0, 2));
          end
          phase       = 2;
          phase_cycle = cyc;
        end
      end
      2: begin
        if (mark_count == 40) begin
          $display("hol_req: 40 REQs to the free slice in %0d cycles, blocked REQ still held",
                   mark_last - mark_first + 1);
          if (mark_last - mark_first != 39) begin
            fail("REQs to a free slice slowed by a blocked one");
          end
          if (exp_req[0][1].size() != 1) begin
            fail("blocked REQ delivered without credit");
          end
          slice_sink[1][0] = 100;
          phase = 3;
        end
      end
      default: begin
      end
    endcase
  endtask

  task automatic hol_dat_traffic();
    case (phase)
      0: begin
        if (all_init && cyc > phase_cycle + 20) begin
          /* verilator unroll_disable */
          for (int count = 0; count < 3; count++) begin
            queue_dat(1'b1, 0, 3, 2, DatCompData);
          end
          phase       = 1;
          phase_cycle = cyc;
        end
      end
      1: begin
        if (cyc > phase_cycle + 60) begin
          if (dat_occ[3] != 4 || exp_datd[0][3].size() != 2) begin
            fail("blocked core did not fill as expected");
          end
          /* verilator unroll_disable */
          for (int count = 0; count < 30; count++) begin
            queue_dat(1'b1, 0, 5, 2, DatCompData);
          end
          phase       = 2;
          phase_cycle = cyc;
        end
      end
      2: begin
        if (mark_count == 60) begin
          $display("hol_dat: 60 beats to the free core in %0d cycles, blocked line still held",
                   mark_last - mark_first + 1);
          if (mark_last - mark_first != 59) begin
            fail("DAT to a free core slowed by a blocked one");
          end
          if (exp_datd[0][3].size() != 2) begin
            fail("blocked DAT delivered without credit");
          end
          port_sink[3][2] = 100;
          phase = 3;
        end
      end
      default: begin
      end
    endcase
  endtask

  // One message at a time on an idle crossbar
  task automatic latency_traffic();
    if (!all_init || !credits_home() || cyc < phase_cycle + 30 || phase >= 6) begin
      return;
    end
    if (lat_result[phase] >= 0) begin
      phase++;
      phase_cycle = cyc;
      return;
    end
    if (lat_sent >= 0) begin
      return;
    end
    lat_sent = cyc;
    case (phase)
      0: next_port[3].req_valid = 1'b1;
      1: next_port[3].rsp_valid = 1'b1;
      2: next_port[3].dat_valid = 1'b1;
      3: next_slice[5].snp_valid = 1'b1;
      4: next_slice[5].rsp_valid = 1'b1;
      default: next_slice[5].dat_valid = 1'b1;
    endcase
    case (phase)
      0: begin
        next_port[3].req = new_req(3, 6);
        exp_req[3][6].push_back(next_port[3].req);
        req_credit[3]--;
      end
      1: begin
        next_port[3].rsp = new_rsp(3, NodeSliceBase + 6, 1'b0);
        exp_rspu[3][6].push_back(next_port[3].rsp);
        rsp_credit[3]--;
      end
      2: begin
        queue_dat(1'b0, 3, NodeSliceBase + 6, 1, DatWriteData);
        next_port[3].dat = send_dat[3].pop_front();
        exp_datu[3][6].push_back(next_port[3].dat);
        dat_credit[3]--;
      end
      3: begin
        queue_snp(5, core_vec_t'(1) << 7);
        next_slice[5].snp = send_snp[5].pop_front();
        exp_snp[5][7].push_back(next_slice[5].snp.flit);
        exp_snp_id[5][7].push_back(snp_next_id);
        snp_left[snp_next_id] = 1;
        snp_next_id++;
        snp_credit[5]--;
      end
      4: begin
        next_slice[5].rsp = new_rsp(NodeSliceBase + 5, 7, 1'b1);
        exp_rspd[5][7].push_back(next_slice[5].rsp);
        srsp_owe[5][7]++;
      end
      default: begin
        queue_dat(1'b1, 5, 7, 1, DatCompData);
        next_slice[5].dat = send_sdat[5].pop_front();
        exp_datd[5][7].push_back(next_slice[5].dat);
        sdat_owe[5][7]++;
      end
    endcase
  endtask

  task automatic latency_advance();
    if (phase < 6 && lat_sent >= 0 && lat_result[phase] >= 0) begin
      lat_sent = -1;
    end
  endtask

  // Every slice streams two-beat lines to random cores that sink at full rate
  task automatic throughput_traffic();
    if (!all_init) begin
      return;
    end
    if (phase == 0) begin
      phase       = 1;
      phase_cycle = cyc;
    end
    if (cyc < phase_cycle + 3500) begin
      /* verilator unroll_disable */
      for (int slice = 0; slice < NumSlices; slice++) begin
        while (send_sdat[slice].size() < 8) begin
          queue_dat(1'b1, slice, $urandom_range(NumCores - 1, 0), 2, DatCompData);
        end
      end
    end else if (phase == 1) begin
      phase = 2;
      $display("dat_throughput: %0.3f lines per cycle from 8 slices to 16 cores (target %0.1f)",
               real'(lines_seen) / 3000.0, LineRate);
      if (real'(lines_seen) / 3000.0 < LineRate) begin
        fail("crossbar DAT throughput below the block target");
      end
    end
  endtask

  // Unicast snoops from every slice at the link rate, alternating between two cores
  task automatic snoop_stream(int window_start);
    if (cyc >= window_start + StreamWarmup + StreamCycles) begin
      return;
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      while (send_snp[slice].size() < 4) begin
        int core;
        core = ((snp_stream_next % 2) == 0) ? slice : slice + NumSlices;
        if (snp_stalled && core == StallCore) begin
          core = slice;
        end
        snp_stream_next++;
        queue_snp(slice, core_vec_t'(1) << core);
      end
    end
  endtask

  task automatic snoop_stream_check(string what);
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      $display("MEASURE %s slice=%0d snoops_per_cycle=%0.3f target=%0.1f", what, slice,
               real'(snp_stream[slice]) / real'(StreamCycles), SnpLinkRate);
      if (real'(snp_stream[slice]) < SnpLinkRate * real'(StreamCycles)) begin
        fail($sformatf(
             "slice %0d snooped %0d times in %0d cycles, below the link rate",
             slice,
             snp_stream[slice],
             StreamCycles
             ));
      end
    end
  endtask

  function automatic bit other_snoops_left();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      /* verilator unroll_disable */
      for (int core = 0; core < NumCores; core++) begin
        if (core != StallCore && exp_snp[slice][core].size() != 0) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // One core takes no snoop while every slice keeps snoops for it in every tracker and snoops
  // the other cores
  task automatic snoop_stall_traffic();
    case (phase)
      0: begin
        if (all_init && credits_home() && cyc > phase_cycle + 20) begin
          port_sink[StallCore][0] = 0;
          snp_stalled             = 1'b1;
          phase                   = 1;
          phase_cycle             = cyc;
        end
      end
      1: begin
        bit filled;
        filled = 1'b1;
        /* verilator unroll_disable */
        for (int slice = 0; slice < NumSlices; slice++) begin
          if (send_snp[slice].size() < 4) begin
            core_vec_t targets;
            int        held;
            held = exp_snp[slice][StallCore].size();
            /* verilator unroll_disable */
            foreach (send_snp[slice][index]) begin
              held += int'(send_snp[slice][index].targets[StallCore]);
            end
            targets = core_vec_t'($urandom());
            targets[StallCore] = 1'b0;
            if (targets == '0) begin
              targets[$urandom_range(StallCore-1, 0)] = 1'b1;
            end
            if (held < SnpTrackers && chance(50)) begin
              targets[StallCore] = 1'b1;
            end
            queue_snp(slice, targets);
          end
          if (exp_snp[slice][StallCore].size() != SnpTrackers) begin
            filled = 1'b0;
          end
        end
        if (filled) begin
          phase       = 2;
          phase_cycle = cyc;
        end else if (cyc > phase_cycle + StallDeadline) begin
          /* verilator unroll_disable */
          for (int slice = 0; slice < NumSlices; slice++) begin
            $display("slice %0d: %0d snoops held for core %0d, %0d queued, %0d credits", slice,
                     exp_snp[slice][StallCore].size(), StallCore, send_snp[slice].size(),
                     snp_credit[slice]);
          end
          fail("slices could not fill their trackers with snoops for the stalled core");
          phase = 4;
        end
      end
      2: begin
        // Snoops already queued drain, then the streams start
        bit queued;
        queued = 1'b0;
        /* verilator unroll_disable */
        for (int slice = 0; slice < NumSlices; slice++) begin
          queued |= send_snp[slice].size() != 0;
        end
        if (!other_snoops_left() && !queued) begin
          $display("snoop_stall: %0d snoops per slice held for core %0d, worst wait %0d cycles",
                   SnpTrackers, StallCore, snp_wait_max);
          /* verilator unroll_disable */
          for (int slice = 0; slice < NumSlices; slice++) begin
            snp_stream[slice]  = 0;
            snp_starved[slice] = 0;
          end
          phase       = 3;
          phase_cycle = cyc;
        end else if (cyc > phase_cycle + StallDeadline) begin
          fail("snoops to other cores held back by the stalled core");
          phase = 4;
        end
      end
      3: begin
        snoop_stream(phase_cycle);
        if (cyc >= phase_cycle + StreamWarmup + StreamCycles && !other_snoops_left()) begin
          snoop_stream_check("snoop_stall");
          /* verilator unroll_disable */
          for (int slice = 0; slice < NumSlices; slice++) begin
            if (exp_snp[slice][StallCore].size() != SnpTrackers) begin
              fail($sformatf(
                   "slice %0d has %0d snoops for the stalled core, expected %0d",
                   slice,
                   exp_snp[slice][StallCore].size(),
                   SnpTrackers
                   ));
            end
          end
          port_sink[StallCore][0] = 100;
          snp_stalled             = 1'b0;
          phase                   = 4;
        end
      end
      default: begin
      end
    endcase
  endtask

  // A multicast snoop returns its slice credit only when its last target has taken it
  task automatic snoop_release_traffic();
    localparam int Source = 2;
    localparam int Other = 3;
    localparam int Count = 10;
    case (phase)
      0: begin
        if (all_init && credits_home() && cyc > phase_cycle + 20) begin
          port_sink[StallCore][0] = 0;
          /* verilator unroll_disable */
          for (int count = 0; count < Count; count++) begin
            queue_snp(Source, (core_vec_t'(1) << Other) | (core_vec_t'(1) << StallCore));
          end
          phase       = 1;
          phase_cycle = cyc;
        end
      end
      1: begin
        if (cyc > phase_cycle + 100) begin
          int held;
          held = Count - snp_depth[StallCore];
          if (exp_snp[Source][Other].size() != 0) begin
            fail("snoops to the free core held back by the stalled one");
          end
          if (exp_snp[Source][StallCore].size() != held) begin
            fail($sformatf(
                 "stalled core got %0d snoops with %0d credits",
                 Count - exp_snp[Source][StallCore].size(),
                 snp_depth[StallCore]
                 ));
          end
          if (snp_done[Source] != Count - held || xret_snp[Source] != SnpDepth + Count - held ||
              snp_credit[Source] != SnpDepth - held) begin
            fail($sformatf(
                 "slice credits %0d back for %0d snoops fully taken",
                 xret_snp[Source] - SnpDepth,
                 snp_done[Source]
                 ));
          end
          port_sink[StallCore][0] = 100;
          phase                   = 2;
          phase_cycle             = cyc;
        end
      end
      2: begin
        if (cyc > phase_cycle + 100) begin
          if (snp_done[Source] != Count || xret_snp[Source] != SnpDepth + Count) begin
            fail("slice credits not back after the last target took its snoops");
          end
          phase = 3;
        end
      end
      default: begin
      end
    endcase
  endtask

  task automatic snoop_throughput_traffic();
    if (!all_init) begin
      return;
    end
    if (phase == 0) begin
      phase       = 1;
      phase_cycle = cyc;
    end
    if (phase == 1) begin
      snoop_stream(phase_cycle);
      if (cyc >= phase_cycle + StreamWarmup + StreamCycles && !other_snoops_left()) begin
        snoop_stream_check("snoop_throughput");
        phase = 2;
      end
    end
  endtask

  // ===========================================================================
  // Hung core
  // ===========================================================================

  function automatic bit hung_data_held();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (exp_datd[slice][HungCore].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic hung_req();
    req_flit_t req;
    req         = new_req(HungCore, HungSlice);
    req.op      = ReqReadShared;
    req.granted = 1'b0;
    send_req[HungCore].push_back(req);
  endtask

  // The hung core stops taking messages and returns no credit, and CompData, Comp, snoops,
  // forwards, a Grant and two Retries queue for it while the other cores keep their traffic.
  // Its slices then disable it a cycle apart, and it returns the credits of what it held and,
  // as a reset core would, its whole depth again. The crossbar must send it nothing more.
  task automatic hung_core_traffic();
    case (phase)
      0: begin
        if (all_init && cyc > phase_cycle + 200) begin
          /* verilator unroll_disable */
          for (int chan = 0; chan < 3; chan++) begin
            port_sink[HungCore][chan] = 0;
          end
          hung_req();
          phase       = 1;
          phase_cycle = cyc;
        end
      end
      1: begin
        // The first Retry took the core's only RSP credit, so its Grant waits
        if (retry_wait[HungSlice][HungCore][0] + retry_wait[HungSlice][HungCore][1] != 0 &&
            dut_hung_grant_held) begin
          hung_req();
          hung_req();
          /* verilator unroll_disable */
          for (int slice = 0; slice < NumSlices; slice++) begin
            /* verilator unroll_disable */
            for (int count = 0; count < 3; count++) begin
              queue_dat(1'b1, slice, HungCore, 2, DatCompData);
            end
            send_srsp[slice].push_back(new_rsp(NodeSliceBase + slice, HungCore, 1'b1));
            send_srsp[slice].push_back(new_rsp(NodeSliceBase + slice, HungCore, 1'b1));
            queue_snp(slice, (core_vec_t'(1) << HungCore) | (core_vec_t'(1) << slice));
          end
          /* verilator unroll_disable */
          for (int count = 0; count < 4; count++) begin
            queue_dat(1'b0, HungForwarder, HungCore, 2, DatCompData);
          end
          phase       = 2;
          phase_cycle = cyc;
        end else if (cyc > phase_cycle + HungDeadline) begin
          fail("no Grant for the hung core was held in the crossbar");
          phase = 7;
        end
      end
      2: begin
        if (!hung_seen_retry && exp_retry[HungSlice][HungCore].size() == 2 &&
            dut_hung_grant_held && hung_data_held()) begin
          hung_seen_retry = 1'b1;
          hung_seen_grant = 1'b1;
          hung_seen_data  = 1'b1;
          phase_cycle     = cyc;
        end
        if (hung_seen_retry && cyc >= phase_cycle + HungHold) begin
          hung_blocked = 0;
          /* verilator unroll_disable */
          for (int core = 0; core < NumCores; core++) begin
            if (core != HungCore) begin
              hung_blocked += exp_retry[HungSlice][core].size();
            end
          end
          $display("hung_core: %0d Retries of other cores held behind the hung core's Grant",
                   hung_blocked);
          phase       = 3;
          phase_cycle = cyc + 1;
        end else if (!hung_seen_retry && cyc > phase_cycle + HungDeadline) begin
          fail("the Retries and CompData for the hung core were not all held in the crossbar");
          phase = 7;
        end
      end
      3: begin
        // Its own slice first, the last one three cycles later
        int offset;
        offset = cyc - phase_cycle;
        /* verilator unroll_disable */
        for (int slice = 0; slice < NumSlices; slice++) begin
          if ((slice + NumSlices - HungSlice) % 4 == offset) begin
            disabled[slice][HungCore] = 1'b1;
          end
        end
        if (offset == 0) begin
          hung_first_cycle = cyc;
          /* verilator unroll_disable */
          for (int chan = 0; chan < 3; chan++) begin
            port_sink[HungCore][chan] = 100;
          end
        end
        if (offset == 3) begin
          hung_last_cycle = cyc;
          phase           = 4;
          phase_cycle     = cyc;
        end
      end
      4: begin
        if (port_gone[HungCore]) begin
          phase = 5;
        end else if (cyc > phase_cycle + 20) begin
          fail("the crossbar never acted on the hung core's disable");
          phase = 7;
        end
      end
      5: begin
        if (cyc >= hung_gone_cycle + 20) begin
          snp_owed[HungCore] += snp_depth[HungCore];
          rsp_owed[HungCore] += rsp_depth[HungCore];
          dat_owed[HungCore] += dat_depth[HungCore];
          phase = 6;
        end
      end
      6: begin
        if (cyc >= hung_gone_cycle + 200) begin
          phase = 7;
        end
      end
      default: begin
      end
    endcase
  endtask

  // What the crossbar held for the hung core leaves the model once the crossbar drops it: the
  // snoops, Retries and Grants of a slice when its link sees the bit, the rest when the port does
  task automatic hung_drop();
    if (test != "hung_core") begin
      return;
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (hung_slice_done[slice] || !dut_link_disabled[slice][HungCore]) begin
        continue;
      end
      hung_slice_done[slice] = 1'b1;
      /* verilator unroll_disable */
      foreach (exp_snp_id[slice][HungCore][index]) begin
        int id;
        id = exp_snp_id[slice][HungCore][index];
        hung_dropped++;
        snp_left[id]--;
        if (snp_left[id] == 0) begin
          snp_done[slice]++;
          snp_left.delete(id);
          snp_sent_cyc.delete(id);
        end
      end
      exp_snp[slice][HungCore].delete();
      exp_snp_id[slice][HungCore].delete();
      // Its Retries are never granted, and a Grant it took returns to the pool
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        int queued;
        queued = 0;
        /* verilator unroll_disable */
        foreach (exp_retry[slice][HungCore][index]) begin
          queued += int'(int'(exp_retry[slice][HungCore][index].pool) == pool);
        end
        hung_dropped += queued;
        rej_total[slice][pool] -= queued + retry_wait[slice][HungCore][pool];
        res_total[slice][pool] += hung_grants[slice][pool];
        retry_wait[slice][HungCore][pool] = 0;
      end
      exp_retry[slice][HungCore].delete();
    end
    if (!port_gone[HungCore] && dut_port_disabled[HungCore]) begin
      port_gone[HungCore] = 1'b1;
      hung_gone_cycle     = cyc;
      port_open[HungCore] = -1;
      /* verilator unroll_disable */
      for (int chan = 0; chan < 3; chan++) begin
        port_taken[HungCore][chan] += int'(dut_hung_out_held[chan]);
      end
      /* verilator unroll_disable */
      for (int slice = 0; slice < NumSlices; slice++) begin
        hung_dropped += exp_rspd[slice][HungCore].size() + exp_datd[slice][HungCore].size();
        left_srsp[slice][HungCore] += exp_rspd[slice][HungCore].size();
        left_sdat[slice][HungCore] += exp_datd[slice][HungCore].size();
        exp_rspd[slice][HungCore].delete();
        exp_datd[slice][HungCore].delete();
      end
      /* verilator unroll_disable */
      for (int src = 0; src < NumPorts; src++) begin
        hung_dropped += exp_datf[src][HungCore].size();
        left_fwd[src] += exp_datf[src][HungCore].size();
        exp_datf[src][HungCore].delete();
      end
    end
  endtask

  // ===========================================================================
  // Core disabled between two beats
  // ===========================================================================

  // The cut core sends the first beat of a two-beat message to a slice or to a requester core
  // and stops. Every slice disables it 0 to 20 cycles after that beat has left the crossbar.
  // The other ports then send lines to the same slice or core, which must all arrive within 300
  // cycles, and then the cut core sends its second beat after all. A slice must get the first
  // beat alone and the late beat alone, and the requester the first beat and a poisoned
  // closing beat, with nothing late.
  task automatic cut_traffic();
    bit to_core;
    int dest;
    to_core = (test == "cut_to_core");
    dest    = to_core ? CutRequester : NodeSliceBase + CutSlice;
    case (phase)
      0: begin
        if (all_init && credits_home() && cyc > phase_cycle + 20) begin
          queue_dat(1'b0, CutCore, dest, 2, to_core ? DatCompData : DatSnpRespData);
          cut_first = send_dat[CutCore][0];
          void'(send_dat[CutCore].pop_back());
          phase       = 1;
          phase_cycle = cyc;
        end
      end
      1: begin
        if ((to_core && port_open[CutRequester] == CutCore) ||
            (!to_core && slice_open[CutSlice] == CutCore)) begin
          phase       = 2;
          phase_cycle = cyc + $urandom_range(20, 0);
        end else if (cyc > phase_cycle + 100) begin
          fail("the first beat of the cut message never arrived");
          phase = 4;
        end
      end
      2: begin
        if (cyc >= phase_cycle && !disabled[0][CutCore]) begin
          /* verilator unroll_disable */
          for (int slice = 0; slice < NumSlices; slice++) begin
            disabled[slice][CutCore] = 1'b1;
          end
          cut_disable_cycle = cyc;
        end
        if (dut_port_disabled[CutCore]) begin
          port_gone[CutCore] = 1'b1;
          if (to_core) begin
            dat_flit_t fill;
            fill        = cut_first;
            fill.beat   = 1'b1;
            fill.last   = 1'b1;
            fill.poison = 1'b1;
            fill.data   = '0;
            exp_datf[CutCore][CutRequester].push_back(fill);
            cut_fill_pending = 1'b1;
          end
          /* verilator unroll_disable */
          for (int port = 0; port < NumPorts; port++) begin
            if (port == CutCore || port == dest || (to_core && port >= NumCores)) begin
              continue;
            end
            /* verilator unroll_disable */
            for (int line = 0; line < CutLines; line++) begin
              queue_dat(1'b0, port, dest, 2, to_core ? DatCompData : DatWriteData);
            end
          end
          if (to_core) begin
            /* verilator unroll_disable */
            for (int slice = 0; slice < NumSlices; slice++) begin
              queue_dat(1'b1, slice, CutRequester, 2, DatCompData);
            end
          end
          phase       = 3;
          phase_cycle = cyc;
        end
      end
      3: begin
        if (cyc == phase_cycle + CutLate) begin
          int waiting;
          waiting = 0;
          /* verilator unroll_disable */
          for (int port = 0; port < NumPorts; port++) begin
            if (port == CutCore) begin
              continue;
            end
            waiting += to_core ? exp_datf[port][CutRequester].size() :
                                 exp_datu[port][CutSlice].size();
            /* verilator unroll_disable */
            foreach (send_dat[port][index]) begin
              waiting += int'(int'(send_dat[port][index].tgt) == dest);
            end
          end
          if (to_core) begin
            /* verilator unroll_disable */
            for (int slice = 0; slice < NumSlices; slice++) begin
              waiting += exp_datd[slice][CutRequester].size() + send_sdat[slice].size();
            end
          end
          $display("%s: %0d beats of other sources still waiting %0d cycles after the disable",
                   test, waiting, CutLate);
          if (waiting != 0) begin
            fail("DAT of other sources held behind the message of the disabled core");
          end
          if (cut_fill_pending) begin
            fail("no closing beat for the cut forward");
          end
          cut_first.beat = 1'b1;
          cut_first.last = 1'b1;
          cut_first.data = random_beat();
          send_dat[CutCore].push_back(cut_first);
          phase = 4;
        end
      end
      default: begin
      end
    endcase
  endtask

  // ===========================================================================
  // Forward destination that holds its DAT input
  // ===========================================================================

  // The requester has taken its 4 beats and stops consuming DAT. The owner sends it six
  // forwarded lines, then 20 lines for the home. The home lines must reach the slices within
  // 200 cycles while the forwards wait, and the forwards arrive once the requester consumes.
  task automatic fwd_stall_traffic();
    case (phase)
      0: begin
        if (all_init && credits_home() && cyc > phase_cycle + 20) begin
          port_sink[StallRequester][2] = 0;
          /* verilator unroll_disable */
          for (int line = 0; line < StallForwards; line++) begin
            queue_dat(1'b0, StallOwner, StallRequester, 2, DatCompData);
          end
          /* verilator unroll_disable */
          for (int line = 0; line < StallHomeLines; line++) begin
            queue_dat(1'b0, StallOwner, NodeSliceBase + (line % NumSlices), 2,
                      (line % 2 == 0) ? DatSnpRespData : DatWriteData);
          end
          stall_home_last = -1;
          phase           = 1;
          phase_cycle     = cyc;
        end
      end
      1: begin
        int waiting;
        waiting = 0;
        /* verilator unroll_disable */
        for (int slice = 0; slice < NumSlices; slice++) begin
          waiting += exp_datu[StallOwner][slice].size();
        end
        /* verilator unroll_disable */
        foreach (send_dat[StallOwner][index]) begin
          waiting += int'(int'(send_dat[StallOwner][index].tgt) >= NodeSliceBase);
        end
        if (waiting == 0 && stall_home_last < 0) begin
          stall_home_last = cyc - phase_cycle;
        end
        if (cyc >= phase_cycle + StallHold) begin
          $display(
              "fwd_stall: %0d home lines of the owner delivered in %0d cycles, %0d forwarded beats still held for the requester",
              StallHomeLines, stall_home_last,
              exp_datf[StallOwner][StallRequester].size() + send_dat[StallOwner].size());
          if (stall_home_last < 0 || stall_home_last > StallHomeBound) begin
            fail($sformatf(
                 "home DAT of the owner held behind forwards to a stalled requester, %0d beats waiting",
                 waiting
                 ));
          end
          if (dat_occ[StallRequester] != dat_depth[StallRequester]) begin
            fail("the requester did not fill its DAT input");
          end
          port_sink[StallRequester][2] = 100;
          phase                        = 2;
          phase_cycle                  = cyc;
        end
      end
      2: begin
        if (exp_datf[StallOwner][StallRequester].size() == 0 && send_dat[StallOwner].size() == 0) begin
          phase = 3;
        end else if (cyc > phase_cycle + 500) begin
          fail("forwards to the requester not delivered after it resumed");
          phase = 3;
        end
      end
      default: begin
      end
    endcase
  endtask

  // ===========================================================================
  // Slice link with ports that take nothing
  // ===========================================================================

  function automatic bit link_stalled(int port);
    return (test == "link_stall" && port == LinkStalled) ||
           (test == "link_stall_many" && port < LinkManyStalled);
  endfunction

  function automatic bit link_free(int port);
    return (test == "link_stall" || test == "link_stall_many") && !link_stalled(port);
  endfunction

  function automatic bit link_counting();
    return phase == 1 && cyc >= phase_cycle + LinkWarmup &&
           cyc < phase_cycle + LinkWarmup + LinkWindow;
  endfunction

  // RSP and DAT rotate apart, so each spreads over every free port
  function automatic int link_other_port(bit dat);
    int port;
    while (link_stalled(
        link_next_port[dat]
    )) begin
      link_next_port[dat] = (link_next_port[dat] + 1) % NumPorts;
    end
    port                = link_next_port[dat];
    link_next_port[dat] = (link_next_port[dat] + 1) % NumPorts;
    return port;
  endfunction

  // Queued messages and beats of the stream slice for the ports that still consume
  function automatic int link_free_queued(bit dat);
    int count;
    count = 0;
    if (dat) begin
      /* verilator unroll_disable */
      foreach (send_sdat[LinkSlice][index]) begin
        count += int'(link_free(int'(send_sdat[LinkSlice][index].tgt)));
      end
    end else begin
      /* verilator unroll_disable */
      foreach (send_srsp[LinkSlice][index]) begin
        count += int'(link_free(int'(send_srsp[LinkSlice][index].tgt)));
      end
    end
    return count;
  endfunction

  // Entries of the shared part that the stalled ports hold, and the most they can hold
  function automatic int link_shared_used(bit dat);
    int used;
    used = 0;
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      if (link_stalled(port)) begin
        if (dat) begin
          used += (sdat_owe[LinkSlice][port] > LinkDatOwn) ? sdat_owe[LinkSlice][port] - LinkDatOwn : 0;
        end else begin
          used += (srsp_owe[LinkSlice][port] > LinkRspOwn) ? srsp_owe[LinkSlice][port] - LinkRspOwn : 0;
        end
      end
    end
    return used;
  endfunction

  function automatic int link_shared_full(bit dat);
    int stalled;
    int most;
    stalled = 0;
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      stalled += int'(link_stalled(port));
    end
    most = dat ? stalled * (LinkDatCap - LinkDatOwn) : stalled * (LinkRspCap - LinkRspOwn);
    if (dat) begin
      return (most < DatDepth) ? most : DatDepth;
    end
    return (most < RspDepth) ? most : RspDepth;
  endfunction

  // The stalled ports take two RSPs and two lines each and then nothing. The slice queues more
  // for them than the link may hold and streams RSP and DAT to the other ports at the link rate.
  // The stalled ports must hold their own entries and as much of the shared part as their caps
  // allow, while the stream leaves at full rate.
  task automatic link_stall_traffic();
    case (phase)
      0: begin
        if (all_init && credits_home() && cyc > phase_cycle + 20) begin
          /* verilator unroll_disable */
          for (int port = 0; port < NumPorts; port++) begin
            if (!link_stalled(port)) begin
              continue;
            end
            port_sink[port][1] = 0;
            port_sink[port][2] = 0;
            /* verilator unroll_disable */
            for (int count = 0; count < LinkHeld; count++) begin
              send_srsp[LinkSlice].push_back(new_rsp(NodeSliceBase + LinkSlice, port, 1'b1));
              queue_dat(1'b1, LinkSlice, port, 2, DatCompData);
            end
          end
          link_next_port = '{0, 0};
          phase          = 1;
          phase_cycle    = cyc;
        end
      end
      1: begin
        if (cyc < phase_cycle + LinkWarmup + LinkWindow) begin
          while (link_free_queued(
              1'b0
          ) < 8) begin
            send_srsp[LinkSlice].push_back(new_rsp(
                                           NodeSliceBase + LinkSlice, link_other_port(1'b0), 1'b1));
          end
          while (link_free_queued(
              1'b1
          ) < 16) begin
            queue_dat(1'b1, LinkSlice, link_other_port(1'b1), 2, DatCompData);
          end
        end else begin
          $display("MEASURE %s rsp_per_cycle=%0.3f dat_beats_per_cycle=%0.3f target=%0.1f", test,
                   real'(link_rsp_seen) / real'(LinkWindow),
                   real'(link_dat_seen) / real'(LinkWindow), LinkRate);
          $display(
              "%s: stalled ports hold %0d of %0d shared RSP entries and %0d of %0d shared beats",
              test, link_shared_used(1'b0), RspDepth, link_shared_used(1'b1), DatDepth);
          if (real'(link_rsp_seen) < LinkRate * real'(LinkWindow) ||
              real'(link_dat_seen) < LinkRate * real'(LinkWindow)) begin
            fail("messages to free ports held back by the stalled ports");
          end
          if (link_shared_used(
                  1'b0
              ) != link_shared_full(
                  1'b0
              ) || link_shared_used(
                  1'b1
              ) != link_shared_full(
                  1'b1
              )) begin
            fail($sformatf(
                 "stalled ports hold %0d/%0d shared RSP/DAT entries, expected %0d/%0d",
                 link_shared_used(
                     1'b0
                 ),
                 link_shared_used(
                     1'b1
                 ),
                 link_shared_full(
                     1'b0
                 ),
                 link_shared_full(
                     1'b1
                 )
                 ));
          end
          /* verilator unroll_disable */
          for (int port = 0; port < NumPorts; port++) begin
            if (!link_stalled(port)) begin
              continue;
            end
            if (srsp_owe[LinkSlice][port] < LinkRspOwn || srsp_owe[LinkSlice][port] > LinkRspCap ||
                sdat_owe[LinkSlice][port] < LinkDatOwn || sdat_owe[LinkSlice][port] > LinkDatCap) begin
              fail($sformatf(
                   "stalled port %0d holds %0d RSPs and %0d beats in the link",
                   port,
                   srsp_owe[LinkSlice][port],
                   sdat_owe[LinkSlice][port]
                   ));
            end
            if (xret_srsp[LinkSlice][port] != rsp_depth[port] ||
                xret_sdat[LinkSlice][port] != dat_depth[port]) begin
              fail($sformatf("stalled port %0d credits differ from the entries it took", port));
            end
            port_sink[port][1] = 100;
            port_sink[port][2] = 100;
          end
          phase = 2;
        end
      end
      default: begin
      end
    endcase
  endtask

  // Cores at random are marked at their share of a pool at a slice for a while, beside retry
  // traffic, and every bit is cleared for the drain
  task automatic share_held_traffic();
    if (traffic_on) begin
      random_traffic();
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        /* verilator unroll_disable */
        for (int core = 0; core < NumCores; core++) begin
          if (draining) begin
            share_held[slice][pool][core] = 1'b0;
          end else if (cyc % 50 == 0) begin
            if (share_held[slice][pool][core]) begin
              share_held[slice][pool][core] = !chance(40);
            end else if (chance(8)) begin
              share_held[slice][pool][core] = 1'b1;
              held_since[slice][pool][core] = cyc;
            end
          end
        end
      end
    end
  endtask

  task automatic give_requests();
    /* verilator unroll_disable */
    for (int count = 0; count < GiveReqs; count++) begin
      req_flit_t req;
      req         = new_req(GiveCore, GiveSlice);
      req.op      = ReqReadShared;
      req.granted = 1'b0;
      send_req[GiveCore].push_back(req);
    end
  endtask

  function automatic int give_pending();
    return pending_of(GiveSlice, GiveCore, 0) + pending_of(GiveSlice, GiveCore, 1);
  endfunction

  function automatic int give_waiting();
    return retry_wait[GiveSlice][GiveCore][0] + retry_wait[GiveSlice][GiveCore][1];
  endfunction

  // One core's rejections at one slice are reserved for while its RSP output takes nothing,
  // so its Retries and Grants wait. Once it counts as stalled the reservations are given back,
  // and once it consumes again its rejections are reserved for anew and granted. Then the core
  // is marked at its share of both pools, and its new rejections get Retries but no
  // reservation and no Grant until the bits clear.
  task automatic give_back_traffic();
    case (phase)
      0: begin
        if (all_init && cyc > phase_cycle + 100) begin
          port_sink[GiveCore][1] = 0;
          give_requests();
          give_unreserved = given_back[GiveSlice];
          give_start      = cyc;
          phase           = 1;
          phase_cycle     = cyc;
        end
      end
      1: begin
        if (give_pending() == GiveReqs && dut_stalled[GiveSlice][GiveCore] &&
            given_back[GiveSlice] > give_unreserved &&
            res_total[GiveSlice][0] == grant_total[GiveSlice][0] &&
            res_total[GiveSlice][1] == grant_total[GiveSlice][1]) begin
          $display("give_back: %0d reservations given back %0d cycles after the first request",
                   given_back[GiveSlice] - give_unreserved, cyc - give_start);
          port_sink[GiveCore][1] = 100;
          phase                  = 2;
          phase_cycle            = cyc;
        end else if (cyc > phase_cycle + GiveDeadline) begin
          fail($sformatf(
               "stalled core %0d: %0d retries, %0d reservations given back, %0d and %0d held",
               GiveCore,
               give_pending(),
               given_back[GiveSlice] - give_unreserved,
               res_total[GiveSlice][0] - grant_total[GiveSlice][0],
               res_total[GiveSlice][1] - grant_total[GiveSlice][1]
               ));
          phase = 5;
        end
      end
      2: begin
        if (give_pending() == 0) begin
          $display("give_back: the stalled core's retries granted %0d cycles after it resumed",
                   cyc - phase_cycle);
          /* verilator unroll_disable */
          for (int pool = 0; pool < NumPools; pool++) begin
            share_held[GiveSlice][pool][GiveCore] = 1'b1;
            held_since[GiveSlice][pool][GiveCore] = cyc;
          end
          give_requests();
          phase       = 3;
          phase_cycle = cyc;
        end else if (cyc > phase_cycle + GiveDeadline) begin
          fail($sformatf(
               "core %0d still has %0d retries %0d cycles after it resumed",
               GiveCore,
               give_pending(),
               GiveDeadline
               ));
          phase = 5;
        end
      end
      3: begin
        // The bits reach the manager two cycles after they are set here
        if (cyc > phase_cycle + 8 && slice_in[GiveSlice].grant_pend != '0) begin
          fail("grant_pend raised for the retries of a core held at its share");
          phase = 5;
        end else if (give_waiting() == GiveReqs && cyc > phase_cycle + 200) begin
          /* verilator unroll_disable */
          for (int pool = 0; pool < NumPools; pool++) begin
            share_held[GiveSlice][pool][GiveCore] = 1'b0;
          end
          phase       = 4;
          phase_cycle = cyc;
        end else if (cyc > phase_cycle + GiveDeadline) begin
          fail($sformatf("core %0d got %0d of its %0d Retries", GiveCore, give_waiting(), GiveReqs
               ));
          phase = 5;
        end
      end
      4: begin
        if (give_pending() == 0) begin
          $display("give_back: the held core's retries granted %0d cycles after the clear",
                   cyc - phase_cycle);
          phase = 5;
        end else if (cyc > phase_cycle + GiveDeadline) begin
          fail($sformatf(
               "core %0d still has %0d retries %0d cycles after the clear",
               GiveCore,
               give_pending(),
               GiveDeadline
               ));
          phase = 5;
        end
      end
      default: begin
      end
    endcase
  endtask

  task automatic generate_traffic();
    case (test)
      "hol_req": hol_req_traffic();
      "hol_dat": hol_dat_traffic();
      "latency": latency_traffic();
      "dat_throughput": throughput_traffic();
      "snoop_stall": snoop_stall_traffic();
      "snoop_release": snoop_release_traffic();
      "snoop_throughput": snoop_throughput_traffic();
      "hung_core": begin
        if (traffic_on) begin
          random_traffic();
        end
        hung_core_traffic();
      end
      "cut_to_slice", "cut_to_core": cut_traffic();
      "fwd_stall": fwd_stall_traffic();
      "link_stall", "link_stall_many": link_stall_traffic();
      "share_held": share_held_traffic();
      "give_back": give_back_traffic();
      default: begin
        if (traffic_on) begin
          random_traffic();
        end
      end
    endcase
  endtask

  function automatic bit directed_done();
    case (test)
      "hol_req", "hol_dat": return phase == 3;
      "latency": return phase >= 6;
      "dat_throughput": return phase == 2;
      "snoop_stall": return phase == 4;
      "snoop_release": return phase == 3;
      "snoop_throughput": return phase == 2;
      "hung_core": return phase == 7;
      "cut_to_slice", "cut_to_core": return phase == 4;
      "fwd_stall": return phase == 3;
      "link_stall", "link_stall_many": return phase == 2;
      "give_back": return phase == 5;
      default: return 1'b1;
    endcase
  endfunction

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Retries of a core and pool not yet granted, whether the Retry has reached the core or not
  function automatic int pending_of(int slice, int core, int pool);
    int count;
    count = retry_wait[slice][core][pool];
    /* verilator unroll_disable */
    foreach (exp_retry[slice][core][index]) begin
      count += int'(int'(exp_retry[slice][core][index].pool) == pool);
    end
    return count;
  endfunction

  task automatic check_invariants();
    int srsp_total;
    int sdat_total;
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      if (xret_req[port] > ReqDepth + left_req[port] || xret_rsp[port] > RspDepth + left_rsp[port] ||
          xret_dat[port] > DatDepth + left_dat[port] ||
          xret_fwd[port] > fwd_depth_of(
              port
          ) + left_fwd[port]) begin
        fail($sformatf("port %0d got back more credits than its messages freed", port));
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (xret_snp[slice] > SnpDepth + snp_done[slice]) begin
        fail($sformatf("slice %0d SNP credit returned before every target took the snoop", slice));
      end
      // A port credit comes back in the cycle its entry reaches the port, or later for a port
      // that sinks
      srsp_total = 0;
      sdat_total = 0;
      /* verilator unroll_disable */
      for (int port = 0; port < NumPorts; port++) begin
        srsp_total += srsp_owe[slice][port];
        sdat_total += sdat_owe[slice][port];
        if (xret_srsp[slice][port] > left_srsp[slice][port] ||
            xret_sdat[slice][port] > left_sdat[slice][port]) begin
          fail($sformatf(
               "slice %0d got back more credits for port %0d than its entries freed", slice, port));
        end else if (!port_gone[port] && (xret_srsp[slice][port] != left_srsp[slice][port] ||
                                          xret_sdat[slice][port] != left_sdat[slice][port])) begin
          fail($sformatf(
               "slice %0d credits for port %0d behind the entries that left: RSP %0d of %0d, DAT %0d of %0d",
               slice,
               port,
               xret_srsp[slice][port],
               left_srsp[slice][port],
               xret_sdat[slice][port],
               left_sdat[slice][port]
               ));
        end
        if (srsp_owe[slice][port] < 0 || sdat_owe[slice][port] < 0) begin
          fail($sformatf("slice %0d got a credit for port %0d with nothing sent there", slice, port
               ));
        end
      end
      if (srsp_total > LinkRspDepth || sdat_total > LinkDatDepth) begin
        fail($sformatf(
             "slice %0d holds %0d RSPs and %0d beats in its link", slice, srsp_total, sdat_total));
      end

      // grant_pend follows the retries of the cores that can be granted now and are not yet
      // covered by a reservation, after settling. Reservations beyond those retries must be
      // given back.
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        bit model;
        int grantable;
        int reserved;
        grantable = rej_total[slice][pool] - grant_total[slice][pool];
        /* verilator unroll_disable */
        for (int core = 0; core < NumCores; core++) begin
          if (share_held[slice][pool][core] || dut_stalled[slice][core] ||
              dut_link_disabled[slice][core]) begin
            grantable -= pending_of(slice, core, pool) - int'(dut_grant_held[slice][pool][core]);
            if (share_held[slice][pool][core] && pending_of(slice, core, pool) > 0) begin
              held_pending++;
            end
          end
        end
        reserved = res_total[slice][pool] - grant_total[slice][pool];
        model = grantable > reserved;
        excess_cycles[slice][pool] = (reserved > grantable) ? excess_cycles[slice][pool] + 1 : 0;
        if (excess_cycles[slice][pool] > GiveBackLimit) begin
          fail($sformatf(
               "slice %0d pool %0d kept %0d reservations for %0d retries that can be granted",
               slice,
               pool,
               reserved,
               grantable
               ));
          excess_cycles[slice][pool] = 0;
        end
        if (model != pend_model_q[slice][pool]) begin
          pend_stable[slice][pool] = 0;
        end else begin
          pend_stable[slice][pool]++;
        end
        pend_model_q[slice][pool] = model;
        pend_miss[slice][pool] = (slice_in[slice].grant_pend[pool] != model) ?
            pend_miss[slice][pool] + 1 : 0;
        if (pend_stable[slice][pool] >= 8 && pend_miss[slice][pool] >= PendLag) begin
          /* verilator unroll_disable */
          for (int core = 0; core < NumCores; core++) begin
            if (dut_pending[slice][pool][core] != pending_of(slice, core, pool)) begin
              $display(
                  "core %0d: %0d retries in the manager, %0d in the model, held %0d stalled %0d",
                  core, dut_pending[slice][pool][core], pending_of(slice, core, pool),
                  share_held[slice][pool][core], dut_stalled[slice][core]);
            end
          end
          fail($sformatf(
               "grant_pend of slice %0d pool %0d is %0d, expected %0d: %0d of %0d retries can be granted and %0d reserved, manager %0d and %0d",
               slice,
               pool,
               slice_in[slice].grant_pend[pool],
               model,
               grantable,
               rej_total[slice][pool] - grant_total[slice][pool],
               reserved,
               dut_grantable[slice][pool],
               dut_owed[slice][pool]
               ));
        end
        /* verilator unroll_disable */
        for (int core = 0; core < NumCores; core++) begin
          if (!bound_kept(core)) continue;
          // A core at its share is passed over, so its bound counts from the clear
          if (share_held[slice][pool][core]) begin
            window_start[slice][core][pool] = grant_seen[slice][pool];
            continue;
          end
          if (retry_wait[slice][core][pool] > 0 &&
              grant_seen[slice][pool] - window_start[slice][core][pool] >= GrantBound) begin
            fail($sformatf(
                 "core %0d passed over by %0d grants of slice %0d pool %0d",
                 core,
                 GrantBound,
                 slice,
                 pool
                 ));
          end
        end
      end
    end
  endtask

  function automatic int outstanding();
    int total;
    total = snp_left.num();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      total += send_req[port].size() + send_rsp[port].size() + send_dat[port].size();
      total += snp_occ[port] + rsp_occ[port] + dat_occ[port];
      /* verilator unroll_disable */
      for (int slice = 0; slice < NumSlices; slice++) begin
        total += exp_req[port][slice].size() + exp_rspu[port][slice].size();
        total += exp_datu[port][slice].size() + exp_rspd[slice][port].size();
        total += exp_datd[slice][port].size();
      end
      /* verilator unroll_disable */
      for (int dest = 0; dest < NumPorts; dest++) begin
        total += exp_datf[port][dest].size();
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      total += send_snp[slice].size() + send_srsp[slice].size() + send_sdat[slice].size();
      total += slice_req_buf[slice].size() + slice_rsp_occ[slice] + slice_dat_occ[slice];
      /* verilator unroll_disable */
      for (int core = 0; core < NumCores; core++) begin
        total += exp_snp[slice][core].size() + exp_retry[slice][core].size();
        /* verilator unroll_disable */
        for (int pool = 0; pool < NumPools; pool++) begin
          total += retry_wait[slice][core][pool];
        end
      end
    end
    return total;
  endfunction

  // Bridges never forward and get no FWD credit
  function automatic int fwd_depth_of(int port);
    return (port < NumCores) ? FwdDepth : 0;
  endfunction

  function automatic bit credits_home();
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      if (req_credit[port] != ReqDepth || rsp_credit[port] != RspDepth ||
          dat_credit[port] != DatDepth || fwd_credit[port] != fwd_depth_of(
              port
          )) begin
        return 1'b0;
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (snp_credit[slice] != SnpDepth) begin
        return 1'b0;
      end
      /* verilator unroll_disable */
      for (int port = 0; port < NumPorts; port++) begin
        if (srsp_owe[slice][port] != 0 || sdat_owe[slice][port] != 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  task automatic step();
    cyc++;
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      next_port[port] = '0;
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      next_slice[slice] = '0;
    end

    observe_ports();
    observe_slices();
    hung_drop();
    if (test == "latency") begin
      latency_advance();
    end
    check_invariants();

    sink_ports();
    sink_slices();
    all_init = 1'b1;
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      all_init &= slice_ready[slice];
    end

    generate_traffic();
    send_ports();
    send_slices();

    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      port_in[port] <= next_port[port];
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_out[slice] <= next_slice[slice];
    end

    if (outstanding() == 0) begin
      last_progress = cyc;
    end
    if (cyc - last_progress > StallLimit) begin
      fail($sformatf(
           "no message moved for %0d cycles with %0d outstanding", StallLimit, outstanding()));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cyc             = 0;
    errors          = 0;
    traffic_on      = 1'b0;
    draining        = 1'b0;
    last_progress   = 0;
    delivered       = 0;
    snp_next_id     = 0;
    max_window      = 0;
    retries_seen    = 0;
    phase           = 0;
    phase_cycle     = 0;
    mark_first      = 0;
    mark_last       = 0;
    mark_count      = 0;
    lat_sent        = -1;
    lines_seen      = 0;
    all_init        = 1'b0;
    snp_wait_max    = 0;
    snp_stream_next = 0;
    snp_stalled     = 1'b0;
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      snp_stream[slice]  = 0;
      snp_starved[slice] = 0;
    end
    /* verilator unroll_disable */
    for (int io = 0; io < NumIo; io++) begin
      io_req_sent[io] = 0;
      io_req_seen[io] = 0;
      io_rsp_seen[io] = 0;
      io_dat_seen[io] = 0;
      /* verilator unroll_disable */
      for (int slice = 0; slice < NumSlices; slice++) begin
        io_open[io][slice] = 0;
      end
    end
    /* verilator unroll_disable */
    for (int index = 0; index < 6; index++) begin
      lat_result[index] = -1;
    end
    configure();
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      disabled[slice] = (test == "forward_disabled") ? FwdDisabled : '0;
      hung_slice_done[slice] = 1'b0;
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        hung_grants[slice][pool] = 0;
      end
    end
    fwd_dropped       = 0;
    cut_seen          = 0;
    cut_fill_pending  = 1'b0;
    cut_disable_cycle = 0;
    stall_home_last   = -1;
    link_next_port    = '{0, 0};
    link_rsp_seen     = 0;
    link_dat_seen     = 0;
    sink_dropped      = 0;
    hung_first_cycle  = 0;
    hung_last_cycle   = 0;
    hung_gone_cycle   = 0;
    hung_arrival      = -1;
    hung_dropped      = 0;
    hung_seen_grant   = 1'b0;
    hung_seen_retry   = 1'b0;
    hung_seen_data    = 1'b0;
    hung_blocked      = 0;
    held_grants       = 0;
    held_pending      = 0;
    give_unreserved   = 0;
    give_start        = 0;
    // Disabled before reset, so the crossbar never counts a credit of these ports
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      port_gone[port] = (test == "forward_disabled") && (port < NumCores) && FwdDisabled[port];
      /* verilator unroll_disable */
      for (int chan = 0; chan < 3; chan++) begin
        port_returned[port][chan] = 0;
        port_taken[port][chan]    = 0;
        staged_credit[port][chan] = 1'b0;
        staged_older[port][chan]  = 1'b0;
      end
    end
    /* verilator unroll_disable */
    for (int port = 0; port < NumPorts; port++) begin
      port_in[port]       = '0;
      req_credit[port]    = 0;
      rsp_credit[port]    = 0;
      dat_credit[port]    = 0;
      fwd_credit[port]    = 0;
      snp_occ[port]       = 0;
      rsp_occ[port]       = 0;
      dat_occ[port]       = 0;
      snp_owed[port]      = (port < NumCores) ? snp_depth[port] : 0;
      rsp_owed[port]      = rsp_depth[port];
      dat_owed[port]      = dat_depth[port];
      port_open[port]     = -1;
      port_open_txn[port] = '0;
      xret_req[port]      = 0;
      xret_rsp[port]      = 0;
      xret_dat[port]      = 0;
      xret_fwd[port]      = 0;
      left_req[port]      = 0;
      left_rsp[port]      = 0;
      left_dat[port]      = 0;
      left_fwd[port]      = 0;
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_out[slice]      = '0;
      slice_rsp_occ[slice]  = 0;
      slice_dat_occ[slice]  = 0;
      slice_req_owed[slice] = ReqDepth;
      slice_rsp_owed[slice] = RspDepth;
      slice_dat_owed[slice] = DatDepth;
      slice_open[slice]     = -1;
      given_back[slice]     = 0;
      init_cycle[slice]     = $urandom_range(80, 20);
      slice_ready[slice]    = 1'b0;
      snp_credit[slice]     = 0;
      sdat_cont[slice]      = 1'b0;
      sdat_cont_at[slice]   = 0;
      xret_snp[slice]       = 0;
      snp_done[slice]       = 0;
      /* verilator unroll_disable */
      for (int port = 0; port < NumPorts; port++) begin
        srsp_owe[slice][port]  = 0;
        sdat_owe[slice][port]  = 0;
        xret_srsp[slice][port] = 0;
        xret_sdat[slice][port] = 0;
        left_srsp[slice][port] = 0;
        left_sdat[slice][port] = 0;
      end
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        rej_total[slice][pool]     = 0;
        res_total[slice][pool]     = 0;
        grant_total[slice][pool]   = 0;
        grant_seen[slice][pool]    = 0;
        last_granted[slice][pool]  = NumCores - 1;
        pend_model_q[slice][pool]  = 1'b0;
        pend_stable[slice][pool]   = 0;
        pend_miss[slice][pool]     = 0;
        res_owed[slice][pool]      = 0;
        share_held[slice][pool]    = '0;
        excess_cycles[slice][pool] = 0;
        /* verilator unroll_disable */
        for (int core = 0; core < NumCores; core++) begin
          retry_wait[slice][core][pool]   = 0;
          window_start[slice][core][pool] = 0;
          held_since[slice][pool][core]   = 0;
        end
      end
    end

    // Reset
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic, then drain with every receiver sinking at full rate
    traffic_on = 1'b1;
    while (cyc < traffic_cycles || !directed_done()) begin
      @(posedge clk);
      step();
      if (cyc > traffic_cycles + DrainLimit) begin
        fail("watchdog: test did not finish");
      end
    end
    traffic_on  = 1'b0;
    draining    = 1'b1;
    reject_rate = 0;
    reserve_rate = 100;
    set_sinks(100, 100);
    while (outstanding() != 0 || !credits_home()) begin
      @(posedge clk);
      step();
      if (cyc > traffic_cycles + DrainLimit) begin
        fail($sformatf("watchdog: drain did not finish, %0d outstanding", outstanding()));
      end
    end
    repeat (20) begin
      @(posedge clk);
      step();
    end

    // Final accounting
    if (outstanding() != 0 || !credits_home()) begin
      fail("messages or credits left after the drain");
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      /* verilator unroll_disable */
      for (int port = 0; port < NumPorts; port++) begin
        if (xret_srsp[slice][port] != left_srsp[slice][port] ||
            xret_sdat[slice][port] != left_sdat[slice][port]) begin
          fail($sformatf(
               "slice %0d port %0d: %0d/%0d RSP/DAT credits for %0d/%0d entries",
               slice,
               port,
               xret_srsp[slice][port],
               xret_sdat[slice][port],
               left_srsp[slice][port],
               left_sdat[slice][port]
               ));
        end
      end
    end
    if (test == "forward_disabled" && fwd_dropped < 200) begin
      fail($sformatf("only %0d forwarded beats of disabled cores", fwd_dropped));
    end
    if (test == "forward_disabled" && sink_dropped == 0) begin
      fail("no message to a disabled core was dropped");
    end
    if (test == "cut_to_slice" || test == "cut_to_core") begin
      $display("%s: bits set in cycle %0d, %0d messages ended after their first beat at slice %0d",
               test, cut_disable_cycle, cut_seen, CutSlice);
      if (test == "cut_to_slice" && cut_seen != 1) begin
        fail($sformatf("slice saw %0d cut messages, expected 1", cut_seen));
      end
    end
    if (test == "cut_to_core" && fwd_dropped != 1) begin
      fail($sformatf("%0d late beats of the cut core dropped, expected 1", fwd_dropped));
    end
    if (test == "hung_core") begin
      $display(
          "hung_core: bits set in cycles %0d to %0d, port dropped from cycle %0d, last message at the port in cycle %0d, %0d messages dropped",
          hung_first_cycle, hung_last_cycle, hung_gone_cycle, hung_arrival, hung_dropped);
      if (!hung_seen_grant || !hung_seen_retry || !hung_seen_data) begin
        fail("a Grant, two Retries and CompData were not all held for the hung core");
      end
      if (hung_gone_cycle > hung_last_cycle + HungBound) begin
        fail($sformatf(
             "port of the hung core dropped %0d cycles after the last bit, bound %0d",
             hung_gone_cycle - hung_last_cycle,
             HungBound
             ));
      end
      if (hung_dropped == 0) begin
        fail("nothing held for the hung core was dropped");
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (port_gone[port]) begin
        // The messages dropped for a disabled core spend no credit, and its later returns are not counted
        if (int'(dut_snp_count[port]) != port_returned[port][0] - port_taken[port][0] ||
            int'(dut_rsp_count[port]) != port_returned[port][1] - port_taken[port][1] ||
            int'(dut_dat_count[port]) != port_returned[port][2] - port_taken[port][2]) begin
          fail($sformatf(
               "crossbar holds %0d/%0d/%0d credits of disabled port %0d, expected %0d/%0d/%0d",
               dut_snp_count[port],
               dut_rsp_count[port],
               dut_dat_count[port],
               port,
               port_returned[port][0] - port_taken[port][0],
               port_returned[port][1] - port_taken[port][1],
               port_returned[port][2] - port_taken[port][2]
               ));
        end
      end else if (int'(dut_snp_count[port]) != ((port < NumCores) ? snp_depth[port] : 0) ||
          int'(dut_rsp_count[port]) != rsp_depth[port] ||
          int'(dut_dat_count[port]) != dat_depth[port]) begin
        fail($sformatf(
             "crossbar holds %0d/%0d/%0d SNP/RSP/DAT credits for port %0d, depth %0d/%0d/%0d",
             dut_snp_count[port],
             dut_rsp_count[port],
             dut_dat_count[port],
             port,
             snp_depth[port],
             rsp_depth[port],
             dat_depth[port]
             ));
      end
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (int'(dut_sreq_count[slice]) != ReqDepth || int'(dut_srsp_count[slice]) != RspDepth ||
          int'(dut_sdat_count[slice]) != DatDepth) begin
        fail($sformatf(
             "crossbar holds %0d/%0d/%0d REQ/RSP/DAT credits for slice %0d",
             dut_sreq_count[slice],
             dut_srsp_count[slice],
             dut_sdat_count[slice],
             slice
             ));
      end
    end
    /* verilator unroll_disable */
    for (int slice = 0; slice < NumSlices; slice++) begin
      /* verilator unroll_disable */
      for (int pool = 0; pool < NumPools; pool++) begin
        if (grant_total[slice][pool] != rej_total[slice][pool]) begin
          fail($sformatf(
               "slice %0d pool %0d: %0d retries, %0d grants",
               slice,
               pool,
               rej_total[slice][pool],
               grant_total[slice][pool]
               ));
        end
      end
    end
    if (test == "latency") begin
      $display("latency REQ core port to slice link: %0d cycles", lat_result[0]);
      $display("latency RSP core port to slice link: %0d cycles", lat_result[1]);
      $display("latency DAT core port to slice link: %0d cycles", lat_result[2]);
      $display("latency SNP slice link to core port: %0d cycles", lat_result[3]);
      $display("latency RSP slice link to core port: %0d cycles", lat_result[4]);
      $display("latency DAT slice link to core port: %0d cycles", lat_result[5]);
      /* verilator unroll_disable */
      for (int index = 0; index < 6; index++) begin
        if (lat_result[index] > LatencyBudget || lat_result[index] < 1) begin
          fail($sformatf(
               "latency %0d is %0d cycles, budget %0d", index, lat_result[index], LatencyBudget));
        end
      end
    end
    if (test == "io_ports") begin
      /* verilator unroll_disable */
      for (int io = 0; io < NumIo; io++) begin
        $display("io_ports: bridge %0d sent %0d REQs, got %0d RSPs and %0d DAT beats", io,
                 io_req_sent[io], io_rsp_seen[io], io_dat_seen[io]);
        if (io_req_sent[io] == 0 || io_req_seen[io] != io_req_sent[io] || io_rsp_seen[io] == 0 ||
            io_dat_seen[io] == 0) begin
          fail($sformatf("bridge %0d traffic incomplete", io));
        end
      end
      if (retries_seen == 0) begin
        fail("no core request was retried beside the bridge traffic");
      end
    end
    if (test == "share_held") begin
      $display(
          "share_held: %0d cycles of a core at its share of a slice pool with retries waiting, %0d Grants within %0d cycles of a bit",
          held_pending, held_grants, HeldLag);
      if (held_pending == 0) begin
        fail("no core at its share had a retry waiting");
      end
    end
    if (test == "snoop_stall" || test == "snoop_throughput" || test == "snoop_order") begin
      /* verilator unroll_disable */
      for (int slice = 0; slice < NumSlices; slice++) begin
        $display("%s: slice %0d waited %0d cycles for SNP credit", test, slice, snp_starved[slice]);
      end
    end
    $display("%s: %0d cycles, %0d messages delivered, %0d retries, worst grant wait %0d grants",
             test, cyc, delivered, retries_seen, max_window);
    if (errors == 0) begin
      $display("TEST PASSED %s", test);
    end else begin
      $display("TEST FAILED %s: %0d errors", test, errors);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
