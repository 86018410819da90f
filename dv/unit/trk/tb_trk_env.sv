// =============================================================================
// tb_trk_env.sv : Tracker stimulus, pipe model and reference model
// =============================================================================

module tb_trk_env
  import crw_pkg::*;
#(
    parameter cfg_t  Cfg     = CrwCfgFull,
    parameter string CfgName = "full"
) (
    input logic clk
);

  localparam int NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int NumAck = Cfg.AckWait;
  localparam int WbBase = Cfg.TrkGen;
  localparam int IoBase = WbBase + Cfg.TrkWb;
  localparam int IoHalf = Cfg.TrkIo / 2;
  localparam int SetW = $clog2(Cfg.LlcSets);
  localparam int NumSrc = NodeIoBase + MaxIo;
  localparam int NumCores = Cfg.NumCores;
  localparam int IoLimit = 2;
  localparam int Never = 32'h3fff_ffff;
  localparam int MoveSlack = NumTrk + 8;
  localparam int StarveLimit = 2000;
  localparam int VicSlack = 3;
  // The free victim tracker output is registered, so allocations are spaced
  // to let it move on to the next free tracker
  localparam int VicSpacing = 4;
  localparam int MaxCycles = 400000;
  localparam logic [SliceIdWidth-1:0] SliceId = 3'd5;
  localparam int ShareScale = 1;

  localparam int PoolSize[2] = '{Cfg.TrkGen, Cfg.TrkWb};

  // request states in the model
  localparam int StPending = 0;
  localparam int StPass = 1;
  localparam int StPost = 2;
  localparam int StHome = 3;

  // steps of an Atomic or WriteUnique after its filter pass
  localparam int HwDecide = 0;
  localparam int HwDbid = 1;
  localparam int HwData = 2;
  localparam int HwFetch = 3;
  localparam int HwMerge = 4;
  localparam int HwPlace = 5;
  localparam int HwComp = 6;

  // event kinds
  localparam int EvDlv = 0;
  localparam int EvUnlock = 1;
  localparam int EvWdata = 2;
  localparam int EvAck = 3;
  localparam int EvMerge = 4;
  localparam int NumEv = 5;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                             rst_n = 1'b0;

  logic                             req_valid;
  req_flit_t                        req;
  logic                             rej_valid;
  logic                             txn_reuse;
  retry_rej_t                       rej;
  logic         [NumRetryPools-1:0] grant_pend;
  logic         [NumRetryPools-1:0] reserve;
  unreserve_t   [NumRetryPools-1:0] unreserve;
  core_vec_t    [NumRetryPools-1:0] share_held;
  logic                             ack_valid;
  node_id_t                         ack_src;
  txn_id_t                          ack_txn;
  dbid_t                            ack_dbid;
  logic                             ack_miss;
  dbid_vec_t                        wdata_wait;
  logic                             res_fwd;
  logic                             hold_set;
  dbid_t                            hold_trk;
  dbid_t                            hold_dbid;
  logic                             wdata_valid;
  dbid_t                            wdata_trk;
  logic                             wdata_cancel;
  logic                             iss_valid;
  pass_req_t                        iss;
  logic                             iss_ack;
  logic         [              1:0] busy_valid;
  llc_set_t                         busy_set               [2];
  logic                             kill_valid;
  dbid_t                            kill_trk;
  llc_set_t                         lk_set;
  llc_way_vec_t                     lk_mask;
  logic                             res_valid;
  pass_res_t                        res;
  logic                             dlv_valid;
  dbid_t                            dlv_trk;
  logic         [              1:0] unlock_valid;
  dbid_t                            unlock_trk             [2];
  logic                             rsp_valid;
  rsp_flit_t                        rsp;
  logic                             rsp_ready;
  logic                             rsp_ready_q;
  logic         [              7:0] live_count;
  logic                             mbuf_free;
  logic                             mbuf_alloc;
  dbid_t                            mbuf_alloc_trk;
  req_flit_t                        mbuf_alloc_req;
  logic                             mbuf_poison;
  logic                             mbuf_done_valid;
  dbid_t                            mbuf_done_trk;
  dbid_vec_t                        trk_free;
  dbid_vec_t                        mbuf_release;

  // Snoop completions, driven by the directed cases of disabled cores only
  logic                             snp_done_valid = 1'b0;
  dbid_t                            snp_done_trk = '0;
  logic                             snp_done_fwded = 1'b0;
  logic                             snp_done_data = 1'b0;
  logic                             snp_done_poison = 1'b0;

  // Filter evictions arrive only in the victim test
  logic                             vic_free;
  dbid_t                            vic_trk;
  addr_t                            vic_addr;
  core_vec_t                        vic_targets;
  sf_own_e                          vic_own;
  core_idx_t                        vic_owner;

  core_vec_t                        disabled = '0;

  // Maintenance requests, driven by the directed lock case only
  logic                             mnt_valid = 1'b0;
  mnt_req_t                         mnt_req = '0;
  logic                             mnt_ready;
  logic                             ack_en_q;
  logic                             even_q;
  logic                             egr_ok_q;
  logic                             rsp_ok_q;
  logic                             iss_ready;
  port_vec_t                        dat_room;
  port_vec_t                        rsp_room;
  dbid_t                            fill_trk;
  node_id_t                         fill_src;
  logic         [       NumTrk-1:0] fill_room;

  crw_trk #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id_i       (SliceId),
      .disabled_i       (disabled),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .rej_valid_o      (rej_valid),
      .rej_o            (rej),
      .txn_reuse_o      (txn_reuse),
      .grant_pend_i     (grant_pend),
      .reserve_o        (reserve),
      .unreserve_i      (unreserve),
      .share_held_o     (share_held),
      .ack_valid_i      (ack_valid),
      .ack_src_i        (ack_src),
      .ack_txn_i        (ack_txn),
      .ack_dbid_i       (ack_dbid),
      .ack_miss_o       (ack_miss),
      .wdata_wait_o     (wdata_wait),
      .wdata_valid_i    (wdata_valid),
      .wdata_trk_i      (wdata_trk),
      .wdata_cancel_i   (wdata_cancel),
      .iss_valid_o      (iss_valid),
      .iss_o            (iss),
      .iss_ready_i      (iss_ready),
      .iss_egr_ok_i     (egr_ok_q),
      .iss_rsp_ok_i     (rsp_ok_q),
      .dat_room_i       (dat_room),
      .rsp_room_i       (rsp_room),
      .fill_trk_i       (fill_trk),
      .fill_src_o       (fill_src),
      .fill_room_o      (fill_room),
      .busy_valid_i     (busy_valid),
      .busy_set_i       (busy_set),
      .kill_valid_o     (kill_valid),
      .kill_trk_o       (kill_trk),
      .lk_set_i         (lk_set),
      .lk_mask_o        (lk_mask),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .res_fwd_i        (res_fwd),
      .vic_addr_i       (vic_addr),
      .vic_targets_i    (vic_targets),
      .vic_own_i        (vic_own),
      .vic_owner_i      (vic_owner),
      .vic_free_o       (vic_free),
      .vic_trk_o        (vic_trk),
      .mnt_valid_i      (mnt_valid),
      .mnt_req_i        (mnt_req),
      .mnt_ready_o      (mnt_ready),
      .mnt_live_o       (),
      .snp_done_valid_i (snp_done_valid),
      .snp_done_trk_i   (snp_done_trk),
      .snp_done_fwded_i (snp_done_fwded),
      .snp_done_data_i  (snp_done_data),
      .snp_done_poison_i(snp_done_poison),
      .hold_set_o       (hold_set),
      .hold_trk_o       (hold_trk),
      .hold_dbid_o      (hold_dbid),
      .dlv_valid_i      (dlv_valid),
      .dlv_trk_i        (dlv_trk),
      .unlock_valid_i   (unlock_valid),
      .unlock_trk_i     (unlock_trk),
      .mbuf_free_i      (mbuf_free),
      .mbuf_alloc_o     (mbuf_alloc),
      .mbuf_alloc_trk_o (mbuf_alloc_trk),
      .mbuf_alloc_req_o (mbuf_alloc_req),
      .mbuf_poison_o    (mbuf_poison),
      .mbuf_done_valid_i(mbuf_done_valid),
      .mbuf_done_trk_i  (mbuf_done_trk),
      .free_o           (trk_free),
      .mbuf_release_o   (mbuf_release),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rsp_ready_i      (rsp_ready),
      .live_count_o     (live_count)
  );

  // The pipe takes a pass on even cycles only, and every pass offered is taken
  assign iss_ready = ack_en_q && even_q;
  assign iss_ack   = iss_valid;

  // The egress takes a response only while its target has room
  assign rsp_ready = rsp_ready_q && port_has(rsp_room, rsp.tgt);

  function automatic bit port_has(port_vec_t room, node_id_t node);
    return (int'(node) < MaxPorts) && room[node];
  endfunction

  // ===========================================================================
  // Test profile
  // ===========================================================================

  string test;
  int    traffic_cycles;
  int    req_pct;
  int    num_lines;
  int    num_sets;
  int    core_limit;
  int w_rs, w_ru, w_cu, w_wb, w_ec, w_atom;
  int io_pct;
  int abort_pct;
  int ack_en_pct;
  int fit_pct;
  int rsp_ready_pct;
  int room_pct;
  int stall_pct;
  int stall_len;
  int min_bypass;
  int busy_inj_pct;
  int lock_pct;
  int cancel_pct;
  int dlv_pct;
  int ack_pct;
  int fwd_pct;
  int ec_dbid_pct;
  int dlv_lo, dlv_hi;
  int ack_lo, ack_hi;
  int unlock_lo, unlock_hi;
  int wdata_lo, wdata_hi;
  int grant_lo, grant_hi;
  int grant_lag;
  int num_resets;
  int vic_pct;
  int vic_line_pct;

  // minimum event counts that show the test reached its target
  int min_done, min_rej_gen, min_rej_wb, min_grant, min_spec, min_kill;
  int min_abort, min_moved, min_ackfull, min_depth, min_dbid, min_lock;
  int min_vic;
  int min_rej_share;

  task automatic set_defaults();
    traffic_cycles = 20000;
    req_pct        = 40;
    num_lines      = 64;
    num_sets       = 16;
    core_limit     = 8;
    w_rs           = 30;
    w_ru           = 20;
    w_cu           = 10;
    w_wb           = 15;
    w_ec           = 15;
    w_atom         = 5;
    io_pct         = 8;
    abort_pct      = 10;
    ack_en_pct     = 90;
    fit_pct        = 90;
    rsp_ready_pct  = 80;
    room_pct       = 100;
    stall_pct      = 0;
    stall_len      = 0;
    min_bypass     = 0;
    busy_inj_pct   = 20;
    lock_pct       = 30;
    cancel_pct     = 20;
    dlv_pct        = 90;
    fwd_pct        = 20;
    ack_pct        = 90;
    ec_dbid_pct    = 50;
    dlv_lo         = 2;
    dlv_hi         = 20;
    ack_lo         = 2;
    ack_hi         = 30;
    unlock_lo      = 1;
    unlock_hi      = 40;
    wdata_lo       = 2;
    wdata_hi       = 20;
    grant_lag      = 3;
    grant_lo       = 2;
    grant_hi       = 8;
    num_resets     = 0;
    vic_pct        = 0;
    vic_line_pct   = 0;
    min_vic        = 0;
    min_rej_share  = 0;
    min_done       = 1000;
    min_rej_gen    = 0;
    min_rej_wb     = 0;
    min_grant      = 0;
    min_spec       = 0;
    min_kill       = 0;
    min_abort      = 0;
    min_moved      = 0;
    min_ackfull    = 0;
    min_depth      = 0;
    min_dbid       = 0;
    min_lock       = 100;
  endtask

  task automatic set_profile();
    set_defaults();
    case (test)
      "basic_mix": begin
        grant_lag = 0;
        min_spec  = 50;
        min_kill  = 5;
        min_abort = 100;
        min_dbid  = 300;
        min_moved = 20;
      end
      "same_line_pileup": begin
        num_lines  = 3;
        num_sets   = 2;
        req_pct    = 60;
        core_limit = 3;
        io_pct     = 4;
        dlv_hi     = 10;
        ack_hi     = 12;
        unlock_hi  = 12;
        min_done   = 800;
        min_depth  = 10;
        min_kill   = 20;
      end
      "retry_storm": begin
        traffic_cycles = 30000;
        req_pct        = 95;
        num_lines      = 512;
        num_sets       = 256;
        core_limit     = 24;
        w_wb           = 25;
        w_ec           = 10;
        dlv_lo         = 40;
        dlv_hi         = 250;
        ack_lo         = 10;
        ack_hi         = 100;
        unlock_lo      = 10;
        unlock_hi      = 200;
        wdata_lo       = 20;
        wdata_hi       = 120;
        busy_inj_pct   = 5;
        min_rej_gen    = 500;
        min_rej_wb     = 500;
        min_grant      = 1000;
        min_rej_share  = 20;
        stall_pct      = 1;
        stall_len      = 150;
      end
      "wb_flow": begin
        w_rs          = 5;
        w_ru          = 5;
        w_cu          = 0;
        w_wb          = 60;
        w_ec          = 30;
        w_atom        = 0;
        io_pct        = 4;
        rsp_ready_pct = 30;
        cancel_pct    = 30;
        wdata_hi      = 40;
        num_lines     = 32;
        min_dbid      = 1500;
        min_rej_wb    = 50;
      end
      "abort_replay": begin
        abort_pct    = 50;
        busy_inj_pct = 60;
        ack_en_pct   = 60;
        num_lines    = 24;
        num_sets     = 6;
        min_abort    = 1500;
      end
      "spec_kill": begin
        grant_lag      = 0;
        req_pct        = 25;
        num_lines      = 6;
        num_sets       = 6;
        ack_en_pct     = 100;
        dlv_hi         = 6;
        ack_hi         = 6;
        unlock_hi      = 6;
        wdata_hi       = 6;
        min_spec       = 400;
        min_kill       = 100;
        traffic_cycles = 24000;
      end
      "ackwait_pressure": begin
        w_rs        = 50;
        w_ru        = 30;
        w_cu        = 20;
        w_wb        = 0;
        w_ec        = 0;
        w_atom      = 0;
        io_pct      = 0;
        req_pct     = 60;
        num_lines   = 256;
        num_sets    = 64;
        core_limit  = 6;
        dlv_pct     = 100;
        ack_pct     = 100;
        lock_pct    = 10;
        dlv_hi      = 8;
        unlock_hi   = 8;
        ack_lo      = 40;
        ack_hi      = 300;
        min_moved   = 300;
        min_ackfull = 1000;
      end
      "room_mix": begin
        room_pct   = 85;
        stall_pct  = 1;
        stall_len  = 300;
        min_bypass = 2000;
        min_dbid   = 300;
      end
      "reset_traffic": begin
        num_resets = 2;
        min_done   = 500;
      end
      "victim_fields": begin
        vic_pct      = 20;
        vic_line_pct = 50;
        min_vic      = 300;
      end
      "small_mix": begin
        core_limit  = 3;
        num_lines   = 24;
        num_sets    = 6;
        min_rej_gen = 200;
        min_rej_wb  = 100;
        min_spec    = 20;
        min_kill    = 5;
        min_moved   = 20;
        min_ackfull = 20;
      end
      "small_storm": begin
        traffic_cycles = 30000;
        req_pct        = 90;
        w_wb           = 25;
        core_limit     = 4;
        num_lines      = 64;
        num_sets       = 12;
        dlv_lo         = 10;
        dlv_hi         = 80;
        ack_lo         = 10;
        ack_hi         = 80;
        unlock_hi      = 80;
        wdata_hi       = 60;
        min_done       = 500;
        min_rej_gen    = 1000;
        min_rej_wb     = 500;
        min_grant      = 1500;
        min_ackfull    = 500;
      end
      default: begin
        $display("TEST FAILED %s: unknown test", test);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int between(int lo, int hi);
    return lo + $urandom_range(hi - lo);
  endfunction

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef struct {
    int         id;
    req_flit_t  flit;
    int         pool;
    line_addr_t line;
    int         acc;
    int         dbid;
    int         st;
    bit         had_abort;
    bit         kill_pend;
    bit         dbid_sent;
    bit         wdata_in;
    int         wdata_at;
    bit         cancel;
    bit         exp_dlv;
    bit         exp_wdata;
    bit         exp_ack;
    bit         resv;
    int         hold;
    bit         lock;
    int         lock_set;
    int         lock_way;
    int         ackonly_at;
    bit         ackonly_clear;
    int         free_min;
    int         free_max;
    bit         moved;
    int         ready_since;
    int         hw_step;
    bit         merge_in;
  } mreq_t;

  typedef struct {
    int        core;
    int        pool;
    req_flit_t flit;
  } retried_t;

  typedef struct {
    int due;
    int core;
    int pool;
  } resend_t;

  typedef struct {
    int id;
    int trk;
    bit spec;
    int issue;
    bit expect_kill;
    bit killed;
    int set;
    bit victim;
  } pass_t;

  // Victim trackers allocated by the pipe model
  typedef struct {
    int         trk;
    line_addr_t line;
    core_vec_t  targets;
    sf_own_e    own;
    core_idx_t  owner;
    int         alloc;
    bit         issued;
    int         done;
    // A request of the line is live, so the victim may park on it and free
    // its tracker, and take a tracker again, maybe another, as that request ends
    bit         parkable;
    int         hold_pool;
    int         issue_at;
  } victim_t;

  typedef struct {
    int kind;
    int id;
    int due;
  } event_t;

  mreq_t      reqs              [int];
  int         next_id;
  int         dbid_holder       [  NumTrk];
  int         dbid_prev_free    [  NumTrk];
  int         rsv               [       2];
  int         pend              [       2] [NumSrc];
  int         grant_ptr         [       2];
  int         src_out           [  NumSrc];
  bit         txn_busy          [  NumSrc] [   256];
  retried_t   retried           [       $];
  resend_t    resends           [       $];
  pass_t      passes            [       $];
  event_t     events            [       $];
  line_addr_t lines             [       $];
  victim_t    victims           [       $];
  int         vic_last = -Never;
  int         post_late         [       $];
  int         stall_until       [MaxPorts];
  int         comp_late         [       $];

  // what was driven into the current cycle
  bit         drv_req;
  bit         drv_granted;
  int         drv_pass;
  bit         drv_res_done;
  bit         drv_res_abort;
  bit         drv_res_fwd;
  int         drv_dlv;
  int         drv_unlock        [       2];
  int         drv_wdata;
  int         drv_merge;
  int         drv_ack;
  bit         rsp_shown;
  rsp_flit_t  rsp_prev;
  port_vec_t  rsp_room_last;

  int         cyc;
  int         last_progress;
  int         traffic_end;
  int         reset_at          [       $];
  bit         pend_hist         [       2] [     $];

  // statistics
  int n_acc, n_done, n_rej_gen, n_rej_wb, n_grant, n_spec, n_kill, n_abort;
  int n_moved, n_ackfull, n_depth, n_dbid, n_lock, n_iss, n_io, n_resets;
  int n_hold_full;
  int n_vic;
  int n_rej_share;
  int n_bypass;

  task automatic fail(string message);
    $display("TEST FAILED %s: cycle %0d: %s", test, cyc, message);
    $fatal(1, "%s", message);
  endtask

  function automatic int pool_of(req_flit_t flit);
    if (flit.op == ReqWriteBack || flit.op == ReqEvictClean) return PoolWb;
    if (flit.src >= node_id_t'(NodeIoBase) && flit.src < node_id_t'(NodeIoBase + MaxIo))
      return PoolIo;
    return PoolGen;
  endfunction

  function automatic bit dbid_fits(int dbid, int pool, int src);
    case (pool)
      PoolGen: return dbid >= 0 && dbid < WbBase;
      PoolWb:  return dbid >= WbBase && dbid < IoBase;
      default: begin
        if (src == NodeIoBase) return dbid >= IoBase && dbid < IoBase + IoHalf;
        return dbid >= IoBase + IoHalf && dbid < IoBase + Cfg.TrkIo;
      end
    endcase
  endfunction

  function automatic int set_of_line(line_addr_t line);
    return int'(line[SetW-1:0]);
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrWidth-1:LineOffWidth];
  endfunction

  task automatic model_reset();
    reqs.delete();
    retried.delete();
    resends.delete();
    passes.delete();
    events.delete();
    victims.delete();
    post_late.delete();
    comp_late.delete();
    for (int d = 0; d < NumTrk; d++) begin
      dbid_holder[d]    = -1;
      dbid_prev_free[d] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      pend_hist[p].delete();
      rsv[p]       = 0;
      grant_ptr[p] = 0;
      for (int s = 0; s < NumSrc; s++) pend[p][s] = 0;
    end
    for (int s = 0; s < NumSrc; s++) begin
      src_out[s] = 0;
      for (int t = 0; t < 256; t++) txn_busy[s][t] = 1'b0;
    end
    drv_req       = 1'b0;
    drv_granted   = 1'b0;
    drv_pass      = -1;
    drv_res_done  = 1'b0;
    drv_res_abort = 1'b0;
    drv_res_fwd   = 1'b0;
    drv_dlv       = -1;
    drv_unlock[0] = -1;
    drv_unlock[1] = -1;
    drv_wdata     = -1;
    drv_ack       = -1;
    drv_merge     = -1;
    rsp_shown     = 1'b0;
    rsp_room_last = '1;
    sh_valid      = 1'b0;
    foreach (stall_until[p]) stall_until[p] = 0;
    last_progress = cyc;
  endtask

  task automatic drive_idle();
    req_valid       <= 1'b0;
    req             <= '0;
    grant_pend      <= '0;
    unreserve       <= '0;
    ack_valid       <= 1'b0;
    ack_src         <= '0;
    ack_txn         <= '0;
    ack_dbid        <= '0;
    wdata_valid     <= 1'b0;
    wdata_trk       <= '0;
    wdata_cancel    <= 1'b0;
    busy_valid      <= '0;
    busy_set[0]     <= '0;
    busy_set[1]     <= '0;
    lk_set          <= '0;
    res_valid       <= 1'b0;
    res             <= '0;
    res_fwd         <= 1'b0;
    dlv_valid       <= 1'b0;
    dlv_trk         <= '0;
    unlock_valid    <= '0;
    unlock_trk[0]   <= '0;
    unlock_trk[1]   <= '0;
    mbuf_free       <= 1'b0;
    mbuf_done_valid <= 1'b0;
    mbuf_done_trk   <= '0;
    rsp_ready_q     <= 1'b0;
    dat_room        <= '1;
    rsp_room        <= '1;
    fill_trk        <= '0;
    vic_addr        <= '0;
    vic_targets     <= '0;
    vic_own         <= SfOwnNone;
    vic_owner       <= '0;
    ack_en_q        <= 1'b0;
    even_q          <= 1'b0;
    egr_ok_q        <= 1'b0;
    rsp_ok_q        <= 1'b0;
  endtask

  // ===========================================================================
  // Model helpers
  // ===========================================================================

  // A request is the head of its line when no earlier request to the line is
  // still live (a CompAck-wait entry counts as live)
  function automatic bit is_head(int id);
    foreach (reqs[k]) begin
      if (k < id && reqs[k].line == reqs[id].line) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int line_depth(line_addr_t line);
    int depth = 0;
    foreach (reqs[k]) if (reqs[k].line == line) depth++;
    return depth;
  endfunction

  function automatic int find_req(node_id_t src, txn_id_t txn);
    foreach (reqs[k]) begin
      if (reqs[k].flit.src == src && reqs[k].flit.txn == txn) return k;
    end
    return -1;
  endfunction

  task automatic complete(int id, int c);
    int dbid = reqs[id].dbid;
    int src = int'(reqs[id].flit.src);
    if (dbid >= 0 && dbid_holder[dbid] == id) begin
      dbid_holder[dbid]    = -1;
      // A tracker that waited only for its CompAck may have left earlier
      dbid_prev_free[dbid] = (reqs[id].ackonly_at >= 0) ? reqs[id].free_min : c + 1;
    end
    src_out[src]--;
    txn_busy[src][reqs[id].flit.txn] = 1'b0;
    reqs.delete(id);
    n_done++;
    last_progress = c;
  endtask

  // Binds a tracker index seen at the ports to a request, and infers a move
  // into a CompAck-wait entry when the index is reused
  task automatic bind_dbid(int id, int dbid, int c);
    int holder;
    int moved_live;
    if (reqs[id].dbid >= 0) begin
      if (reqs[id].dbid != dbid)
        fail($sformatf("request %0d uses dbid %0d, bound to %0d", id, dbid, reqs[id].dbid));
      return;
    end
    if (!dbid_fits(dbid, reqs[id].pool, int'(reqs[id].flit.src))) begin
      fail($sformatf("request %0d of pool %0d got dbid %0d", id, reqs[id].pool, dbid));
    end
    holder = dbid_holder[dbid];
    if (holder >= 0 && holder != id) begin
      if (!(reqs[holder].ackonly_at >= 0 && reqs[holder].free_min <= reqs[id].acc)) begin
        fail($sformatf("dbid %0d given to request %0d while request %0d holds it", dbid, id, holder
             ));
      end
      reqs[holder].moved = 1'b1;
      if (reqs[id].acc < reqs[holder].free_max) reqs[holder].free_max = reqs[id].acc;
      n_moved++;
      moved_live = 0;
      foreach (reqs[k]) if (reqs[k].moved) moved_live++;
      if (moved_live > NumAck)
        fail($sformatf("%0d trackers left for CompAck-wait entries", moved_live));
    end else if (holder < 0 && dbid_prev_free[dbid] > reqs[id].acc) begin
      fail($sformatf(
           "dbid %0d given to request %0d at %0d before its last holder left at %0d",
           dbid,
           id,
           reqs[id].acc,
           dbid_prev_free[dbid]
           ));
    end
    dbid_holder[dbid] = id;
    reqs[id].dbid     = dbid;
    reqs[id].hold     = dbid;
  endtask

  task automatic post_update(int id, int c);
    if (!reqs.exists(id) || reqs[id].st != StPost) return;
    if (!reqs[id].exp_dlv && !reqs[id].exp_wdata && !reqs[id].exp_ack && !reqs[id].lock) begin
      complete(id, c);
    end else if (reqs[id].exp_ack && !reqs[id].exp_dlv && !reqs[id].exp_wdata && !reqs[id].lock &&
                 reqs[id].ackonly_at < 0 && reqs[id].resv) begin
      reqs[id].ackonly_at    = c;
      reqs[id].ackonly_clear = 1'b1;
      reqs[id].free_min      = c + 1;
    end
  endtask

  // A pass result that leaves nothing owed completes the tracker in the next
  // cycle, from its post state
  task automatic post_result(int id, int c);
    if (!reqs[id].exp_dlv && !reqs[id].exp_wdata && !reqs[id].exp_ack && !reqs[id].lock) begin
      post_late.push_back(id);
    end else begin
      post_update(id, c);
    end
  endtask

  task automatic add_event(int kind, int id, int due);
    event_t ev;
    ev.kind = kind;
    ev.id   = id;
    ev.due  = due;
    events.push_back(ev);
  endtask

  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================

  int arrival_id;

  // Share rule bounds of the previous cycle, which share_held shows now
  bit sh_valid;
  bit sh_may[2][NumCores];
  bit sh_sure[2][NumCores];

  task automatic check_occupancy(int c);
    int bmin[4];
    int bmax[4];
    int hmin[2][NumSrc];
    int hmax[2][NumSrc];
    int bmin_all, bmax_all;
    int eligible, moved_live, maybe_in_ackw, must_free, lower, resv_live;
    llc_way_vec_t mask;
    for (int p = 0; p < 4; p++) begin
      bmin[p] = 0;
      bmax[p] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < NumSrc; s++) begin
        hmin[p][s] = 0;
        hmax[p][s] = 0;
      end
    end
    eligible      = 0;
    moved_live    = 0;
    maybe_in_ackw = 0;
    must_free     = 0;
    resv_live     = 0;
    mask          = '0;
    foreach (reqs[k]) begin
      if (reqs[k].acc < c) begin
        if (c < reqs[k].free_min) bmin[reqs[k].pool]++;
        if (c < reqs[k].free_max) bmax[reqs[k].pool]++;
        if (reqs[k].pool < 2) begin
          if (c < reqs[k].free_min) hmin[reqs[k].pool][reqs[k].flit.src]++;
          if (c < reqs[k].free_max) hmax[reqs[k].pool][reqs[k].flit.src]++;
        end
      end
      if (reqs[k].ackonly_at >= 0 && reqs[k].free_min <= c) begin
        maybe_in_ackw++;
        if (c < reqs[k].free_max) eligible++;
      end
      if (reqs[k].moved) moved_live++;
      if (reqs[k].resv) resv_live++;
      if (reqs[k].lock && reqs[k].lock_set == int'(lk_set[SetW-1:0])) mask[reqs[k].lock_way] = 1'b1;
    end

    // a request that only the tracker holds up must make progress
    begin
      int head_of[line_addr_t];
      foreach (reqs[k]) begin
        if (!head_of.exists(reqs[k].line) || k < head_of[reqs[k].line]) head_of[reqs[k].line] = k;
      end
      foreach (reqs[k]) begin
        bit ready = reqs[k].st == StPending && !reqs[k].kill_pend && head_of[reqs[k].line] == k &&
                    (reqs[k].flit.op != ReqWriteBack || reqs[k].wdata_in || !reqs[k].dbid_sent) &&
                    reqs[k].acc < c;
        if (!ready) reqs[k].ready_since = -1;
        else if (reqs[k].ready_since < 0) reqs[k].ready_since = c;
        else if (c - reqs[k].ready_since > StarveLimit)
          fail($sformatf("request %0d ready for %0d cycles", k, StarveLimit));
      end
    end

    // way locks
    if (lk_mask !== mask)
      fail($sformatf("lock mask of set %0d is %h, model %h", lk_set, lk_mask, mask));
    if (mask != '0) n_lock++;

    // CompAck-wait capacity and prompt moves. A tracker that has not moved
    // finds a free entry unless the others fill all of them.
    if (maybe_in_ackw > NumAck) begin
      foreach (reqs[k]) reqs[k].ackonly_clear = 1'b0;
    end
    if (resv_live >= NumAck) n_ackfull++;
    foreach (reqs[k]) begin
      if (reqs[k].ackonly_at >= 0 && reqs[k].ackonly_clear &&
          c >= reqs[k].ackonly_at + 1 + MoveSlack &&
          c < reqs[k].free_max && reqs[k].acc < c) begin
        must_free++;
      end
    end
    bmin_all = bmin[PoolGen] + bmin[PoolWb] + bmin[PoolIo];
    bmax_all = bmax[PoolGen] + bmax[PoolWb] + bmax[PoolIo];

    // A victim is counted live from the cycle after its allocation to its pass
    // result. One that may have parked is counted for certain only from its
    // pass, and the request it parked on may stay live past its own end until
    // the victim has a tracker again.
    for (int k = victims.size() - 1; k >= 0; k--) begin
      if (c > victims[k].done + VicSlack) begin
        victims.delete(k);
      end else begin
        if (!victims[k].parkable && c >= victims[k].alloc + VicSlack && c < victims[k].done)
          bmin_all++;
        if (victims[k].parkable && c > victims[k].issue_at && c < victims[k].done) bmin_all++;
        bmax_all++;
        if (victims[k].parkable && c <= victims[k].issue_at) begin
          bmax_all++;
          bmax[victims[k].hold_pool]++;
        end
      end
    end
    lower = bmin_all + ((eligible > NumAck - moved_live) ? eligible - (NumAck - moved_live) : 0);
    if (int'(live_count) < lower || int'(live_count) > bmax_all - must_free) begin
      fail($sformatf("live count %0d outside [%0d, %0d]", live_count, lower, bmax_all - must_free));
    end

    // share rule: a core without room, its held count against ShareScale times the entries not busy
    for (int p = 0; p < 2; p++) begin
      for (int core = 0; core < NumCores; core++) begin
        bit roomy;
        roomy = dat_room[core] && rsp_room[core];
        if (sh_valid && share_held[p][core] && !sh_may[p][core])
          fail($sformatf("core %0d held from pool %0d, which it may enter", core, p));
        if (sh_valid && !share_held[p][core] && sh_sure[p][core])
          fail($sformatf("core %0d not held from pool %0d beyond its share", core, p));
        sh_may[p][core]  = !roomy && (hmax[p][core] >= ShareScale * (PoolSize[p] - bmax[p]));
        sh_sure[p][core] = !roomy && (hmin[p][core] >= ShareScale * (PoolSize[p] - bmin[p]));
      end
      for (int core = NumCores; core < MaxCores; core++) begin
        if (share_held[p][core]) fail($sformatf("share_held set for absent core %0d", core));
      end
    end
    sh_valid = 1'b1;

    // reservations
    for (int p = 0; p < 2; p++) begin
      int sure_free = PoolSize[p] - bmax[p] - rsv[p];
      int may_free = PoolSize[p] - bmin[p] - rsv[p];
      int owed = 0;
      for (int s = 0; s < NumSrc; s++) owed += pend[p][s];
      if (reserve[p] && owed == 0) fail($sformatf("pool %0d reserved beyond its rejections", p));
      if (reserve[p] && !(grant_pend[p] && may_free >= 1)) begin
        fail($sformatf(
             "pool %0d reserved with pending %b, at most %0d free", p, grant_pend[p], may_free));
      end
      if (!reserve[p] && grant_pend[p] && owed > 0 && sure_free >= 1) begin
        fail($sformatf("pool %0d not reserved with a grant pending and %0d free", p, sure_free));
      end
    end

    // acceptance
    arrival_id = -1;
    if (drv_req) begin
      int pool = pool_of(req);
      bit accepted = !rej_valid;
      if (pool == PoolIo) begin
        if (!accepted) fail("I/O request rejected");
      end else if (drv_granted) begin
        if (!accepted)
          fail($sformatf("granted request src %0d txn %0d rejected", req.src, req.txn));
        if (rsv[pool] < 1) fail("granted request without a reservation");
        rsv[pool]--;
        n_grant++;
      end else begin
        int sure_free = PoolSize[pool] - bmax[pool] - rsv[pool] - int'(reserve[pool]);
        int may_free = PoolSize[pool] - bmin[pool] - rsv[pool] - int'(reserve[pool]);
        bit share_may = 1'b1;
        bit share_sure = 1'b1;
        if (int'(req.src) < NumCores && !(dat_room[req.src] && rsp_room[req.src])) begin
          share_may  = hmin[pool][req.src] < ShareScale * (PoolSize[pool] - bmin[pool]);
          share_sure = hmax[pool][req.src] < ShareScale * (PoolSize[pool] - bmax[pool]);
        end
        if (accepted && may_free < 1)
          fail($sformatf("pool %0d accepted with at most %0d free", pool, may_free));
        if (accepted && !share_may)
          fail($sformatf(
               "pool %0d accepted src %0d holding at least %0d with at most %0d not busy",
               pool,
               req.src,
               hmin[pool][req.src],
               PoolSize[pool] - bmin[pool]
               ));
        if (!accepted && sure_free >= 1 && share_sure)
          fail($sformatf("pool %0d rejected src %0d with %0d free within its share", pool, req.src,
                         sure_free));
        if (!accepted && sure_free >= 1) n_rej_share++;
      end
      if (rej_valid && (rej.src != req.src || rej.txn != req.txn ||
                        rej.pool != pool_e'(pool))) begin
        fail("reject report does not name the request");
      end
      if (accepted) begin
        mreq_t r;
        r.id            = next_id;
        r.flit          = req;
        r.pool          = pool;
        r.line          = line_of(req.addr);
        r.acc           = c;
        r.dbid          = -1;
        r.st            = StPending;
        r.had_abort     = 1'b0;
        r.kill_pend     = 1'b0;
        r.dbid_sent     = 1'b0;
        r.wdata_in      = 1'b0;
        r.wdata_at      = 0;
        r.cancel        = 1'b0;
        r.exp_dlv       = 1'b0;
        r.exp_wdata     = 1'b0;
        r.exp_ack       = 1'b0;
        r.resv          = 1'b0;
        r.hold          = -1;
        r.lock          = 1'b0;
        r.lock_set      = 0;
        r.lock_way      = 0;
        r.ackonly_at    = -1;
        r.ackonly_clear = 1'b0;
        r.free_min      = Never;
        r.free_max      = Never;
        r.moved         = 1'b0;
        r.ready_since   = -1;
        r.hw_step       = HwDecide;
        r.merge_in      = 1'b0;
        reqs[next_id]   = r;
        arrival_id      = next_id;
        next_id++;
        n_acc++;
        if (pool == PoolIo) n_io++;
        if (line_depth(r.line) > n_depth) n_depth = line_depth(r.line);
      end else begin
        retried_t item;
        item.core = int'(req.src);
        item.pool = pool;
        item.flit = req;
        retried.push_back(item);
        pend[pool][req.src]++;
        if (pool == PoolGen) n_rej_gen++;
        else n_rej_wb++;
      end
    end else if (rej_valid) begin
      fail("reject without a request");
    end

    // grants follow reservations round-robin over the requesters
    for (int p = 0; p < 2; p++) begin
      if (reserve[p]) begin
        rsv[p]++;
        for (int step = 0; step < NumSrc; step++) begin
          int s = (grant_ptr[p] + step) % NumSrc;
          if (pend[p][s] > 0) begin
            resend_t item;
            pend[p][s]--;
            grant_ptr[p] = (s + 1) % NumSrc;
            item.due = c + between(grant_lo, grant_hi);
            item.core = s;
            item.pool = p;
            resends.push_back(item);
            break;
          end
        end
      end
    end
  endtask

  task automatic check_victim_line(int id, pass_phase_e phase, int c);
    foreach (victims[k]) begin
      if (victims[k].line == reqs[id].line && phase == PhDecide &&
          c >= victims[k].alloc + VicSlack && c < victims[k].done) begin
        fail($sformatf(
             "request %0d made its filter pass while victim trk %0d of its line was live",
             id,
             victims[k].trk
             ));
      end
    end
  endtask

  // Victims that may be parked on a request of the line, which then stays
  // live in the tracker after its end in the model
  function automatic int parked_on(line_addr_t line, bit any);
    int count = 0;
    foreach (victims[k]) begin
      if (victims[k].parkable && !victims[k].issued && (any || victims[k].line == line)) count++;
    end
    return count;
  endfunction

  task automatic check_kill(int c);
    bit found = 1'b0;
    foreach (passes[k]) begin
      if (passes[k].spec && passes[k].issue == c - 1) begin
        found = 1'b1;
        if (passes[k].expect_kill) begin
          if (!kill_valid || kill_trk != dbid_t'(passes[k].trk)) begin
            fail($sformatf("speculative pass of trk %0d on a live line not killed", passes[k].trk));
          end
          passes[k].killed             = 1'b1;
          reqs[passes[k].id].st        = StPending;
          reqs[passes[k].id].kill_pend = 1'b1;
          n_kill++;
        end else if (kill_valid && kill_trk == dbid_t'(passes[k].trk) && parked_on(
                reqs[passes[k].id].line, 1'b0
            ) != 0) begin
          passes[k].killed             = 1'b1;
          reqs[passes[k].id].st        = StPending;
          reqs[passes[k].id].kill_pend = 1'b1;
          n_kill++;
        end else if (kill_valid) begin
          fail($sformatf("speculative pass of trk %0d killed on a free line", passes[k].trk));
        end else begin
          check_victim_line(passes[k].id, PhDecide, passes[k].issue);
        end
      end
    end
    if (!found && kill_valid) fail("kill without a speculative pass");
  endtask

  task automatic check_victim_issue(int c);
    int    index = -1;
    pass_t pass;
    foreach (victims[k]) begin
      if (victims[k].trk == int'(iss.trk) && !victims[k].issued) index = k;
    end
    foreach (victims[k]) begin
      if (victims[k].parkable && !victims[k].issued &&
          victims[k].line == iss.req.addr[AddrWidth-1:LineOffWidth])
        index = k;
    end
    if (index < 0) fail($sformatf("victim pass of trk %0d, which holds no victim", iss.trk));
    victims[index].trk      = int'(iss.trk);
    victims[index].issue_at = c;
    if (iss.spec || iss.req.addr[AddrWidth-1:LineOffWidth] != victims[index].line)
      fail($sformatf("victim pass of trk %0d for another line", iss.trk));
    if (iss.targets != victims[index].targets || iss.vic_own != victims[index].own ||
        iss.vic_owner != victims[index].owner) begin
      fail($sformatf(
           "victim pass of trk %0d carries %h %s %0d, allocated with %h %s %0d",
           iss.trk,
           iss.targets,
           iss.vic_own.name(),
           iss.vic_owner,
           victims[index].targets,
           victims[index].own.name(),
           victims[index].owner
           ));
    end
    victims[index].issued = 1'b1;
    pass.id               = -1;
    pass.trk              = int'(iss.trk);
    pass.spec             = 1'b0;
    pass.issue            = c;
    pass.killed           = 1'b0;
    pass.set              = set_of_line(victims[index].line);
    pass.victim           = 1'b1;
    passes.push_back(pass);
  endtask

  task automatic check_issue(int c);
    int id;
    pass_t pass;
    if (!iss_ack) return;
    n_iss++;
    if (!iss_ready || !pass_fits(iss, egr_ok_q, rsp_ok_q))
      fail("pass offered that the pipe cannot take");
    if (!pass_fits(iss, port_has(dat_room, iss.req.src), port_has(rsp_room, iss.req.src)))
      fail($sformatf("pass offered for src %0d, whose egress has no room for it", iss.req.src));
    if (stalled_pending(int'(iss.req.src))) n_bypass++;
    if (iss.victim) begin
      check_victim_issue(c);
      return;
    end
    if (iss.spec) begin
      if (!drv_req || rej_valid || arrival_id < 0 || iss.req != req)
        fail("speculative pass is not the arriving request");
      id = arrival_id;
      if (pool_of(req) == PoolWb && req.op == ReqWriteBack) fail("speculative WriteBack pass");
      n_spec++;
    end else begin
      id = find_req(iss.req.src, iss.req.txn);
      if (id < 0) fail($sformatf("pass for unknown src %0d txn %0d", iss.req.src, iss.req.txn));
      if (reqs[id].acc >= c) fail("non-speculative pass in the arrival cycle");
    end
    if (iss.req != reqs[id].flit) fail("pass carries a different request");
    if (iss.poison) fail("poisoned pass, though nothing here poisons a line");
    // A speculative pass is checked once it is known not to be killed
    if (!iss.spec) check_victim_line(id, iss.phase, c);
    bind_dbid(id, int'(iss.trk), c);
    if (reqs[id].st != StPending)
      fail($sformatf("request %0d issued in state %0d", id, reqs[id].st));
    if (reqs[id].kill_pend)
      fail($sformatf("request %0d issued before its killed pass returned", id));
    if (home_write_op(reqs[id].flit)) begin
      pass_phase_e want;
      want = (reqs[id].hw_step == HwFetch) ? PhRead :
             (reqs[id].hw_step == HwPlace) ? PhPlace : PhDecide;
      if (!(reqs[id].hw_step inside {HwDecide, HwFetch, HwPlace}) || iss.phase != want)
        fail($sformatf(
             "request %0d issued a %s pass at step %0d", id, iss.phase.name(), reqs[id].hw_step));
    end
    if (reqs[id].flit.op == ReqWriteBack) begin
      if (!reqs[id].wdata_in || reqs[id].wdata_at >= c) fail("WriteBack issued before its data");
      if (!iss.wdata_valid || iss.wdata_cancel != reqs[id].cancel)
        fail("WriteBack pass data flags wrong");
    end else if (home_write_op(reqs[id].flit) && reqs[id].hw_step == HwPlace) begin
      if (!iss.wdata_valid || iss.wdata_cancel) fail("home write placement without its data");
    end else if (iss.wdata_valid) begin
      fail("wdata_valid on a pass that has no data");
    end
    if (iss.replay != reqs[id].had_abort)
      fail($sformatf("replay %b after abort %b", iss.replay, reqs[id].had_abort));
    for (int k = 0; k < 2; k++) begin
      if (busy_valid[k] && busy_set[k][SetW-1:0] == iss.req.addr[LineOffWidth+:SetW]) begin
        fail($sformatf("pass issued to busy set %0d", busy_set[k]));
      end
    end
    pass.id          = id;
    pass.trk         = int'(iss.trk);
    pass.spec        = iss.spec;
    pass.issue       = c;
    pass.killed      = 1'b0;
    pass.set         = set_of_line(reqs[id].line);
    pass.victim      = 1'b0;
    pass.expect_kill = !is_head(id);
    if (!iss.spec && pass.expect_kill)
      fail($sformatf("request %0d issued behind a live request to its line", id));
    reqs[id].st = StPass;
    passes.push_back(pass);
  endtask

  // A response is offered for a request that waits for it, and is loaded only
  // for a target with RSP room. One that is not taken may be replaced by
  // another, and only a taken response moves its request on.
  task automatic check_rsp(int c);
    int id;
    bit fresh;
    // A tracker whose Comp is taken frees in the next cycle
    foreach (comp_late[k]) complete(comp_late[k], c);
    comp_late.delete();
    fresh = rsp_valid && (!rsp_shown || rsp != rsp_prev);
    rsp_shown = rsp_valid;
    rsp_prev = rsp;
    if (rsp_valid) begin
      if (fresh && !port_has(rsp_room_last, rsp.tgt))
        fail($sformatf("response loaded for tgt %0d, which had no RSP room", rsp.tgt));
      if (rsp.src != slice_node(SliceId) || rsp.err != RespOk) fail("bad response fields");
      id = find_req(rsp.tgt, rsp.txn);
      if (rsp.op == RspComp) begin
        if (id < 0 || !home_write_op(
                reqs[id].flit
            ) || reqs[id].hw_step != HwComp || reqs[id].flit.op == ReqAtomic || rsp.state != StI)
          fail($sformatf("Comp for tgt %0d txn %0d, which waits for none", rsp.tgt, rsp.txn));
      end else if (rsp.op != RspDbid) begin
        fail("bad DBID response fields");
      end else if (id >= 0 && home_write_op(reqs[id].flit)) begin
        if (reqs[id].hw_step != HwDbid)
          fail($sformatf("DBID for request %0d at step %0d", id, reqs[id].hw_step));
      end else if (id < 0 || reqs[id].flit.op != ReqWriteBack) begin
        fail($sformatf("DBID for unknown WriteBack tgt %0d txn %0d", rsp.tgt, rsp.txn));
      end else if (reqs[id].dbid_sent) begin
        fail("second DBID for one WriteBack");
      end else if (!is_head(id)) begin
        fail($sformatf("DBID for request %0d behind a live request to its line", id));
      end
    end
    rsp_room_last = rsp_room;
    if (!(rsp_valid && rsp_ready)) return;
    if (stalled_pending(int'(rsp.tgt))) n_bypass++;
    bind_dbid(id, int'(rsp.dbid), c);
    if (rsp.op == RspComp) begin
      comp_late.push_back(id);
    end else if (home_write_op(reqs[id].flit)) begin
      reqs[id].hw_step = HwData;
      reqs[id].cancel  = 1'b0;
      add_event(EvWdata, id, c + between(2, 8));
      n_dbid++;
    end else begin
      reqs[id].dbid_sent = 1'b1;
      reqs[id].cancel    = chance(cancel_pct);
      add_event(EvWdata, id, c + between(wdata_lo, wdata_hi));
      n_dbid++;
    end
  endtask

  // Whether another port's request waits in a stall window
  function automatic bit stalled_pending(int src);
    foreach (reqs[k]) begin
      int other = int'(reqs[k].flit.src);
      if (other != src && other < MaxPorts && stall_until[other] > cyc && reqs[k].st == StPending)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Room of each port for the next cycle. A port in a stall window has
  // neither DAT nor RSP room.
  task automatic drive_room(int nc);
    port_vec_t dat;
    port_vec_t rsp;
    for (int p = 0; p < MaxPorts; p++) begin
      if (stall_until[p] <= nc && chance(stall_pct)) stall_until[p] = nc + stall_len;
      dat[p] = stall_until[p] <= nc && chance(room_pct);
      rsp[p] = stall_until[p] <= nc && chance(room_pct);
    end
    dat_room <= dat;
    rsp_room <= rsp;
  endtask

  // A read's filter pass reserves a CompAck-wait entry unless its snoop asks an
  // owner to forward or it is an upgrade, and only an exhausted pool is an excuse
  task automatic check_hold(int id);
    bit want;
    int live_resv;
    want = res.exp_ack && !drv_res_fwd && (res.as_read || reqs[id].flit.op != ReqCleanUnique);
    live_resv = 0;
    foreach (reqs[k]) if (reqs[k].resv) live_resv++;
    if (hold_set && !want) fail($sformatf("request %0d reserved a CompAck-wait entry", id));
    if (hold_set && int'(hold_trk) != reqs[id].dbid)
      fail($sformatf("reservation for tracker %0d, pass of %0d", hold_trk, reqs[id].dbid));
    if (hold_set && (int'(hold_dbid) < NumTrk || int'(hold_dbid) >= NumTrk + NumAck))
      fail($sformatf("reserved index %0d outside the CompAck-wait entries", hold_dbid));
    if (hold_set) begin
      foreach (reqs[k]) begin
        if (reqs[k].resv && reqs[k].hold == int'(hold_dbid))
          fail($sformatf("index %0d reserved for %0d while request %0d holds it", hold_dbid, id, k
               ));
      end
      reqs[id].resv = 1'b1;
      reqs[id].hold = int'(hold_dbid);
    end else if (want) begin
      n_hold_full++;
      if (live_resv + parked_on('0, 1'b1) < NumAck)
        fail($sformatf(
             "request %0d kept its tracker with %0d of %0d entries reserved", id, live_resv, NumAck
             ));
    end
  endtask

  task automatic apply_res(int c);
    int id;
    pass_t pass;
    int index = -1;
    if (drv_pass < 0) begin
      if (hold_set) fail("CompAck-wait entry reserved without a pass result");
      return;
    end
    foreach (passes[k]) if (passes[k].issue == drv_pass) index = k;
    if (index < 0) fail("result for a pass that is not in flight");
    pass = passes[index];
    passes.delete(index);
    if (hold_set && (pass.victim || pass.killed || drv_res_abort || home_write_op(
            reqs[pass.id].flit
        )))
      fail("CompAck-wait entry reserved by a pass that expects no CompAck");
    if (pass.victim) begin
      foreach (victims[k]) begin
        if (victims[k].trk == pass.trk && victims[k].issued && victims[k].done == Never) begin
          victims[k].done = c;
        end
      end
      n_vic++;
      return;
    end
    id = pass.id;
    if (pass.killed) begin
      reqs[id].kill_pend = 1'b0;
    end else if (drv_res_abort) begin
      reqs[id].st        = StPending;
      reqs[id].had_abort = 1'b1;
      n_abort++;
    end else if (home_write_op(reqs[id].flit)) begin
      reqs[id].lock     = res.lock;
      reqs[id].lock_set = int'(res.lock_set[SetW-1:0]);
      reqs[id].lock_way = int'(res.lock_way);
      // The old-line read of a merge releases its lock when the array read is done
      if (res.lock) add_event(EvUnlock, id, c + between(1, 6));
      reqs[id].st = StHome;
      case (reqs[id].hw_step)
        HwDecide: reqs[id].hw_step = HwDbid;
        HwFetch: begin
          reqs[id].hw_step = HwMerge;
          add_event(EvMerge, id, c + between(3, 6));
        end
        default: begin
          if (reqs[id].flit.op == ReqAtomic) begin
            reqs[id].st      = StPost;
            reqs[id].exp_dlv = res.exp_dlv;
            if (res.exp_dlv) add_event(EvDlv, id, c + between(dlv_lo, dlv_hi));
            post_result(id, c);
          end else begin
            reqs[id].hw_step = HwComp;
          end
        end
      endcase
    end else begin
      check_hold(id);
      reqs[id].st        = StPost;
      reqs[id].exp_dlv   = res.exp_dlv;
      reqs[id].exp_wdata = res.exp_wdata;
      reqs[id].exp_ack   = res.exp_ack;
      reqs[id].lock      = res.lock;
      reqs[id].lock_set  = int'(res.lock_set[SetW-1:0]);
      reqs[id].lock_way  = int'(res.lock_way);
      if (res.exp_dlv) add_event(EvDlv, id, c + between(dlv_lo, dlv_hi));
      else if (res.exp_ack) add_event(EvAck, id, c + between(ack_lo, ack_hi));
      if (res.lock) add_event(EvUnlock, id, c + between(unlock_lo, unlock_hi));
      if (res.exp_wdata) add_event(EvWdata, id, c + between(wdata_lo, wdata_hi));
      post_result(id, c);
    end
  endtask

  task automatic apply_events(int c);
    int touched[$];
    if (drv_dlv >= 0) begin
      reqs[drv_dlv].exp_dlv = 1'b0;
      if (reqs[drv_dlv].exp_ack) add_event(EvAck, drv_dlv, c + between(ack_lo, ack_hi));
      touched.push_back(drv_dlv);
    end
    for (int k = 0; k < 2; k++) begin
      if (drv_unlock[k] >= 0) begin
        reqs[drv_unlock[k]].lock = 1'b0;
        touched.push_back(drv_unlock[k]);
      end
    end
    if (drv_merge >= 0) begin
      reqs[drv_merge].merge_in = 1'b1;
      touched.push_back(drv_merge);
    end
    if (drv_wdata >= 0 && home_write_op(reqs[drv_wdata].flit)) begin
      if (reqs[drv_wdata].hw_step != HwData) fail("WriteData driven to a home write not waiting");
      reqs[drv_wdata].st      = StPending;
      reqs[drv_wdata].hw_step = merge_op(reqs[drv_wdata].flit) ? HwFetch : HwPlace;
    end else if (drv_wdata >= 0) begin
      if (reqs[drv_wdata].st == StPending) begin
        reqs[drv_wdata].wdata_in = 1'b1;
        reqs[drv_wdata].wdata_at = c;
      end else begin
        reqs[drv_wdata].exp_wdata = 1'b0;
        touched.push_back(drv_wdata);
      end
    end
    if (drv_ack >= 0) begin
      reqs[drv_ack].exp_ack = 1'b0;
      touched.push_back(drv_ack);
    end
    foreach (touched[k]) begin
      post_update(touched[k], c);
      merge_update(touched[k]);
    end
  endtask

  // The placement of a merge follows its result and the release of the old
  // line's way lock
  task automatic merge_update(int id);
    if (!reqs.exists(id) || reqs[id].st != StHome || reqs[id].hw_step != HwMerge) return;
    if (reqs[id].merge_in && !reqs[id].exp_dlv && !reqs[id].lock) begin
      reqs[id].st        = StPending;
      reqs[id].hw_step   = HwPlace;
      reqs[id].had_abort = 1'b0;
    end
  endtask

  // A merge buffer entry is taken only when one is free, with the DBID of a merge
  task automatic check_mbuf(int c);
    int id;
    if (!mbuf_alloc) return;
    if (!mbuf_free) fail("merge buffer entry taken while none is free");
    id = find_req(mbuf_alloc_req.src, mbuf_alloc_req.txn);
    if (id < 0 || !merge_op(reqs[id].flit) || reqs[id].hw_step != HwDbid)
      fail($sformatf(
           "merge buffer entry taken for src %0d txn %0d", mbuf_alloc_req.src, mbuf_alloc_req.txn));
    if (mbuf_alloc_req != reqs[id].flit) fail("merge buffer entry carries a different request");
  endtask

  task automatic check_cycle(int c);
    check_mbuf(c);
    check_occupancy(c);
    check_kill(c);
    check_issue(c);
    check_rsp(c);
    foreach (post_late[k]) post_update(post_late[k], c);
    post_late.delete();
    apply_res(c);
    apply_events(c);
  endtask

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================

  function automatic bit src_has_line(int src, line_addr_t line);
    foreach (reqs[k]) if (int'(reqs[k].flit.src) == src && reqs[k].line == line) return 1'b1;
    foreach (retried[k])
    if (retried[k].core == src && line_of(retried[k].flit.addr) == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit new_request(output req_flit_t flit);
    int src = -1;
    int pick;
    req_op_e op;
    line_addr_t line;
    bit found = 1'b0;
    flit = '0;
    if (chance(io_pct)) begin
      int io = NodeIoBase + $urandom_range(MaxIo - 1);
      if (src_out[io] < IoLimit) src = io;
    end
    if (src < 0) begin
      int core = $urandom_range(NumCores - 1);
      if (src_out[core] < core_limit) src = core;
    end
    if (src < 0) return 1'b0;
    if (src >= NodeIoBase) begin
      pick = $urandom_range(2);
      op   = (pick == 0) ? ReqReadOnce : (pick == 1) ? ReqWriteUniqueFull : ReqWriteUniquePtl;
    end else begin
      pick = $urandom_range(w_rs + w_ru + w_cu + w_wb + w_ec + w_atom - 1);
      if (pick < w_rs) op = ReqReadShared;
      else if (pick < w_rs + w_ru) op = ReqReadUnique;
      else if (pick < w_rs + w_ru + w_cu) op = ReqCleanUnique;
      else if (pick < w_rs + w_ru + w_cu + w_wb) op = ReqWriteBack;
      else if (pick < w_rs + w_ru + w_cu + w_wb + w_ec) op = ReqEvictClean;
      else op = ReqAtomic;
    end
    for (int tries = 0; tries < 8 && !found; tries++) begin
      line  = lines[$urandom_range(lines.size()-1)];
      found = !src_has_line(src, line);
    end
    if (!found) return 1'b0;
    flit.op      = op;
    flit.src     = node_id_t'(src);
    flit.addr    = {line, 6'b0};
    flit.granted = 1'b0;
    flit.part    = part_id_t'($urandom_range(7));
    if (op == ReqAtomic) begin
      flit.addr[5:3] = 3'($urandom_range(7));
      flit.atom_op   = AtomAdd;
      flit.atom_dw   = 1'($urandom_range(1));
    end
    found = 1'b0;
    for (int tries = 0; tries < 16 && !found; tries++) begin
      flit.txn = txn_id_t'($urandom_range(255));
      found    = !txn_busy[src][flit.txn];
    end
    if (!found) return 1'b0;
    txn_busy[src][flit.txn] = 1'b1;
    src_out[src]++;
    return 1'b1;
  endfunction

  task automatic drive_request(int nc);
    req_flit_t flit;
    int resend = -1;
    drv_req     = 1'b0;
    drv_granted = 1'b0;
    foreach (resends[k]) begin
      if (resend < 0 && resends[k].due <= nc) resend = k;
    end
    if (resend >= 0) begin
      int index = -1;
      foreach (retried[k]) begin
        if (index < 0 && retried[k].core == resends[resend].core &&
            retried[k].pool == resends[resend].pool)
          index = k;
      end
      if (index < 0) fail("grant for a requester with no retried request");
      flit         = retried[index].flit;
      flit.granted = 1'b1;
      retried.delete(index);
      resends.delete(resend);
      drv_req     = 1'b1;
      drv_granted = 1'b1;
    end else if (nc < traffic_end && chance(req_pct)) begin
      drv_req = new_request(flit);
    end
    req_valid <= drv_req;
    req       <= drv_req ? flit : '0;
    // The crossbar sees rejections and reservations through registers, so
    // grant_pend arrives grant_lag cycles late
    for (int p = 0; p < 2; p++) begin
      bit any = 1'b0;
      for (int s = 0; s < NumSrc; s++) if (pend[p][s] > 0) any = 1'b1;
      pend_hist[p].push_back(any);
      if (pend_hist[p].size() > grant_lag + 1) void'(pend_hist[p].pop_front());
      grant_pend[p] <= (pend_hist[p].size() == grant_lag + 1) ? pend_hist[p][0] : 1'b0;
    end
  endtask

  // One event of each kind per cycle, two unlocks, earliest due first
  task automatic drive_events(int nc);
    int pick[NumEv];
    int second = -1;
    for (int kind = 0; kind < NumEv; kind++) pick[kind] = -1;
    foreach (events[k]) begin
      int kind = events[k].kind;
      if (events[k].due <= nc) begin
        if (pick[kind] < 0 || events[k].due < events[pick[kind]].due) begin
          if (kind == EvUnlock) second = pick[kind];
          pick[kind] = k;
        end else if (kind == EvUnlock && (second < 0 || events[k].due < events[second].due)) begin
          second = k;
        end
      end
    end
    drv_dlv       = (pick[EvDlv] >= 0) ? events[pick[EvDlv]].id : -1;
    drv_unlock[0] = (pick[EvUnlock] >= 0) ? events[pick[EvUnlock]].id : -1;
    drv_unlock[1] = (second >= 0) ? events[second].id : -1;
    drv_wdata     = (pick[EvWdata] >= 0) ? events[pick[EvWdata]].id : -1;
    drv_ack       = (pick[EvAck] >= 0) ? events[pick[EvAck]].id : -1;
    drv_merge     = (pick[EvMerge] >= 0) ? events[pick[EvMerge]].id : -1;

    dlv_valid       <= drv_dlv >= 0;
    dlv_trk         <= (drv_dlv >= 0) ? dbid_t'(reqs[drv_dlv].hold) : '0;
    unlock_valid    <= {drv_unlock[1] >= 0, drv_unlock[0] >= 0};
    unlock_trk[0]   <= (drv_unlock[0] >= 0) ? dbid_t'(reqs[drv_unlock[0]].dbid) : '0;
    unlock_trk[1]   <= (drv_unlock[1] >= 0) ? dbid_t'(reqs[drv_unlock[1]].dbid) : '0;
    wdata_valid     <= drv_wdata >= 0;
    wdata_trk       <= (drv_wdata >= 0) ? dbid_t'(reqs[drv_wdata].dbid) : '0;
    wdata_cancel    <= (drv_wdata >= 0) ? reqs[drv_wdata].cancel : 1'b0;
    ack_valid       <= drv_ack >= 0;
    ack_src         <= (drv_ack >= 0) ? reqs[drv_ack].flit.src : '0;
    ack_txn         <= (drv_ack >= 0) ? reqs[drv_ack].flit.txn : '0;
    ack_dbid        <= (drv_ack >= 0) ? dbid_t'(reqs[drv_ack].hold) : '0;
    mbuf_done_valid <= drv_merge >= 0;
    mbuf_done_trk   <= (drv_merge >= 0) ? dbid_t'(reqs[drv_merge].dbid) : '0;
    mbuf_free       <= chance(85);

    // drop the chosen events, highest index first
    for (int k = events.size() - 1; k >= 0; k--) begin
      if (k == pick[EvDlv] || k == pick[EvUnlock] || k == second || k == pick[EvWdata] ||
          k == pick[EvAck] || k == pick[EvMerge]) begin
        events.delete(k);
      end
    end
  endtask

  // The filter of a full set hands an evicted entry to the free victim
  // tracker with the pass result
  task automatic allocate_victim(int nc, line_addr_t own_line, inout pass_res_t result);
    victim_t    victim;
    line_addr_t line;
    line_addr_t taken  [$];
    bit         used;
    do begin
      line = line_addr_t'({$urandom, $urandom});
      used = 1'b0;
      foreach (lines[k]) if (lines[k] == line) used = 1'b1;
    end while (used);

    // Half the victims take the line of a live request, which must then wait
    if (vic_line_pct > 0) begin
      if (chance(vic_line_pct)) begin
        foreach (reqs[k]) begin
          used = reqs[k].line == own_line;
          foreach (victims[v]) if (victims[v].line == reqs[k].line) used = 1'b1;
          if (!used) taken.push_back(reqs[k].line);
        end
        if (taken.size() != 0) line = taken[$urandom_range(taken.size()-1)];
      end
    end
    victim.trk       = int'(vic_trk);
    victim.line      = line;
    victim.targets   = core_vec_t'($urandom);
    victim.own       = sf_own_e'($urandom_range(3));
    victim.owner     = core_idx_t'($urandom);
    victim.alloc     = nc;
    victim.issued    = 1'b0;
    victim.done      = Never;
    victim.parkable  = 1'b0;
    victim.hold_pool = PoolGen;
    victim.issue_at  = Never;
    foreach (reqs[k]) begin
      if (reqs[k].line == line && !victim.parkable) begin
        victim.parkable  = 1'b1;
        victim.hold_pool = reqs[k].pool;
      end
    end
    victims.push_back(victim);
    result.vic_alloc = 1'b1;
    result.vic_trk   = vic_trk;
    vic_addr    <= addr_t'({line, LineOffWidth'(0)});
    vic_targets <= victim.targets;
    vic_own     <= victim.own;
    vic_owner   <= victim.owner;
  endtask

  task automatic drive_pipe(int nc);
    pass_res_t result;
    int slot = 0;
    llc_set_t sets[2];
    logic [1:0] valid = '0;

    sets[0]       = '0;
    sets[1]       = '0;

    // pass outcome five cycles after issue
    drv_pass      = -1;
    drv_res_abort = 1'b0;
    drv_res_fwd   = 1'b0;
    result        = '0;
    foreach (passes[k]) begin
      if (passes[k].issue == nc - 5 && passes[k].victim) begin
        drv_pass      = passes[k].issue;
        result.trk    = dbid_t'(passes[k].trk);
        result.status = PassDone;
      end else if (passes[k].issue == nc - 5) begin
        mreq_t r = reqs[passes[k].id];
        drv_pass   = passes[k].issue;
        result.trk = dbid_t'(passes[k].trk);
        if (passes[k].killed) begin
          result.status = PassKilled;
        end else if (chance(abort_pct)) begin
          result.status = PassAbort;
          drv_res_abort = 1'b1;
        end else begin
          result.status = PassDone;
          case (r.flit.op)
            ReqReadShared, ReqReadUnique, ReqCleanUnique: begin
              result.exp_dlv = chance(dlv_pct);
              result.exp_ack = chance(ack_pct);
              drv_res_fwd    = result.exp_ack && chance(fwd_pct);
            end
            ReqAtomic: begin
              result.exp_dlv   = chance(dlv_pct);
              result.exp_wdata = chance(50);
            end
            ReqReadOnce: result.exp_dlv = chance(dlv_pct);
            ReqWriteUniqueFull, ReqWriteUniquePtl: result.exp_wdata = chance(80);
            ReqEvictClean: result.exp_wdata = chance(ec_dbid_pct);
            default: ;
          endcase
          result.exp_fill = 1'($urandom_range(1));
          result.lock     = chance(lock_pct);
          // A home write's passes expect nothing, but its old-line read may lock a way and
          // the placement pass of an atomic sends its CompData
          if (home_write_op(r.flit)) begin
            result.exp_dlv   = (r.flit.op == ReqAtomic) && (r.hw_step == HwPlace);
            result.exp_wdata = 1'b0;
            result.exp_ack   = 1'b0;
            result.lock      = (r.hw_step == HwFetch) && chance(lock_pct);
          end
          result.lock_set = llc_set_t'(passes[k].set);
          result.lock_way = llc_way_t'($urandom_range(MaxLlcWays - 1));
          if (vic_pct > 0 && !home_write_op(r.flit)) begin
            if (vic_free && nc >= vic_last + VicSpacing && chance(vic_pct)) begin
              allocate_victim(nc, r.line, result);
              vic_last = nc;
            end
          end
        end
      end
    end
    res_valid <= drv_pass >= 0;
    res       <= result;
    res_fwd   <= drv_res_fwd;

    // sets of passes in P0 to P4 at the next cycle, then injected ones
    foreach (passes[k]) begin
      if (passes[k].issue >= nc - 4 && passes[k].issue <= nc - 1 && slot < 2) begin
        sets[slot]  = llc_set_t'(passes[k].set);
        valid[slot] = 1'b1;
        slot++;
      end
    end
    if (slot < 2 && chance(busy_inj_pct)) begin
      if (reqs.size() != 0 && chance(50)) begin
        int pick = $urandom_range(reqs.size() - 1);
        int step = 0;
        foreach (reqs[k]) begin
          if (step == pick) sets[slot] = llc_set_t'(set_of_line(reqs[k].line));
          step++;
        end
      end else begin
        sets[slot] = llc_set_t'(set_of_line(lines[$urandom_range(lines.size()-1)]));
      end
      valid[slot] = 1'b1;
      slot++;
    end
    if (chance(50)) begin
      llc_set_t first = sets[0];
      valid   = {valid[0], valid[1]};
      sets[0] = sets[1];
      sets[1] = first;
    end
    foreach (passes[k]) begin
      if (passes[k].issue >= nc - 4 && passes[k].issue <= nc - 1 &&
          !(valid[0] && sets[0] == llc_set_t'(passes[k].set)) &&
          !(valid[1] && sets[1] == llc_set_t'(passes[k].set))) begin
        fail($sformatf("pipe model lost the busy set of the pass issued at %0d", passes[k].issue));
      end
    end
    busy_valid  <= valid;
    busy_set[0] <= valid[0] ? sets[0] : llc_set_t'($urandom);
    busy_set[1] <= valid[1] ? sets[1] : llc_set_t'($urandom);

    ack_en_q  <= chance(ack_en_pct);
    even_q    <= (nc % 2) == 0;
    egr_ok_q  <= chance(fit_pct);
    rsp_ok_q  <= chance(fit_pct);
    rsp_ready_q <= chance(rsp_ready_pct);
    drive_room(nc);
  endtask

  // Lock probes go to a locked set, a locked set with one bit flipped, or
  // the set of a line in use
  task automatic drive_lock_probe();
    int locked[$];
    llc_set_t set;
    foreach (reqs[k]) if (reqs[k].lock) locked.push_back(reqs[k].lock_set);
    if (locked.size() != 0 && chance(60)) begin
      set = llc_set_t'(locked[$urandom_range(locked.size()-1)]);
      if (chance(30)) set[$urandom_range(SetW-1)] ^= 1'b1;
    end else begin
      set = llc_set_t'(set_of_line(lines[$urandom_range(lines.size()-1)]));
    end
    lk_set <= set;
  endtask

  // ===========================================================================
  // Directed case: reused txn across a disabled requester
  // ===========================================================================

  // Core 1's read of line A has its pass and waits for its CompAck. Core 1
  // reuses the txn for a read of line B, and the pipe takes no pass while B
  // waits. Core 1 is disabled, which ends the read
  // of A without its CompAck, and its input is then dropped again. The entry
  // of B keeps core 1 marked as disabled, so B ends without a pass, and core
  // 2's read of line B, which waits behind it in the line CAM, must issue. In
  // the control case the read of A ends by its CompAck, and B makes its pass
  // and is ended by its one CompAck.
  bit directed = 1'b0;
  bit pipe_on = 1'b0;

  typedef struct {
    dbid_t       trk;
    line_addr_t  line;
    int          due;
    bit          killed;
    pass_phase_e phase;
    bit          poison;
    bit          wdata;
    int          issued;
  } directed_pass_t;

  directed_pass_t directed_passes           [          $];
  line_addr_t     issued_lines              [          $];
  directed_pass_t answered                  [          $];

  // Results of the next passes, in order, given by a directed case. Passes
  // beyond them are reads that expect their CompAck.
  pass_res_t      script_res                [          $];
  // Results of the passes of given lines, ahead of the ordered ones
  pass_res_t      script_line               [line_addr_t];
  // Whether each scripted result is a read pass whose snoop asks its owner to forward
  bit             script_fwd                [          $];
  // index named by the last completion of each line's read
  dbid_t          hold_of_line              [line_addr_t];

  // inputs set by the directed tasks and driven at the next clock edge
  logic           stage_req_valid = 1'b0;
  req_flit_t      stage_req = '0;
  logic           stage_ack_valid = 1'b0;
  node_id_t       stage_ack_src = '0;
  txn_id_t        stage_ack_txn = '0;
  dbid_t          stage_ack_dbid = '0;
  logic           stage_wdata_valid = 1'b0;
  dbid_t          stage_wdata_trk = '0;
  logic           stage_unlock_valid = 1'b0;
  dbid_t          stage_unlock_trk = '0;
  port_vec_t      stage_dat_room = '1;
  port_vec_t      stage_rsp_room = '1;
  logic       [NumRetryPools-1:0] stage_grant_pend = '0;
  unreserve_t [NumRetryPools-1:0] stage_unreserve = '0;

  // Every pass is answered five cycles after its issue as a read that
  // expects its CompAck, and a speculative pass killed in the next cycle
  // is answered as killed
  line_addr_t     hold_line_q;
  bit             hold_seen_q = 1'b0;

  task automatic directed_drive();
    pass_res_t result;
    bit        answer;
    bit        forward;
    if (hold_seen_q && hold_set) hold_of_line[hold_line_q] = hold_dbid;
    hold_seen_q = 1'b0;
    if (!rst_n) begin
      drive_idle();
      return;
    end
    req_valid     <= stage_req_valid;
    req           <= stage_req;
    ack_valid     <= stage_ack_valid;
    ack_src       <= stage_ack_src;
    ack_txn       <= stage_ack_txn;
    ack_dbid      <= stage_ack_dbid;
    wdata_valid   <= stage_wdata_valid;
    wdata_trk     <= stage_wdata_trk;
    wdata_cancel  <= 1'b0;
    unlock_valid  <= {1'b0, stage_unlock_valid};
    unlock_trk[0] <= stage_unlock_trk;
    unlock_trk[1] <= '0;
    res_fwd       <= 1'b0;
    rsp_ready_q   <= !directed_rsp_stall;
    dat_room      <= stage_dat_room;
    rsp_room      <= stage_rsp_room;
    grant_pend    <= stage_grant_pend;
    unreserve     <= stage_unreserve;
    mbuf_free     <= !directed_mbuf_full;
    egr_ok_q      <= 1'b1;
    rsp_ok_q      <= 1'b1;
    even_q        <= !even_q;
    ack_en_q      <= pipe_on;

    if (kill_valid) begin
      foreach (directed_passes[k]) begin
        if (directed_passes[k].trk == kill_trk && directed_passes[k].due == cyc + 3)
          directed_passes[k].killed = 1'b1;
      end
    end
    if (iss_valid) begin
      directed_passes.push_back('{trk: iss.trk, line: line_of(iss.req.addr), due: cyc + 4,
                                killed: 1'b0, phase: iss.phase, poison: iss.poison,
                                wdata: iss.wdata_valid, issued: cyc});
    end
    result  = '0;
    forward = 1'b0;
    answer  = directed_passes.size() != 0 && directed_passes[0].due == cyc;
    if (answer) begin
      result.trk = directed_passes[0].trk;
      if (directed_passes[0].killed) begin
        result.status = PassKilled;
      end else begin
        if (script_line.exists(directed_passes[0].line)) begin
          result = script_line[directed_passes[0].line];
          result.trk = directed_passes[0].trk;
        end else if (script_res.size() != 0) begin
          result = script_res.pop_front();
          result.trk = directed_passes[0].trk;
          if (script_fwd.size() != 0) forward = script_fwd.pop_front();
        end else begin
          // as in P4, only a read's decision pass expects its CompAck
          result.exp_ack = directed_passes[0].phase == PhDecide;
          result.grant   = StS;
        end
        result.status = PassDone;
        issued_lines.push_back(directed_passes[0].line);
        answered.push_back(directed_passes[0]);
        // the reservation, if any, is seen in the cycle the result arrives
        hold_of_line[directed_passes[0].line] = directed_passes[0].trk;
        hold_line_q = directed_passes[0].line;
        hold_seen_q = 1'b1;
      end
      void'(directed_passes.pop_front());
    end
    res_valid <= answer;
    res       <= result;
    res_fwd   <= forward;
    starve_drive();
  endtask

  function automatic int passes_of(line_addr_t line);
    int count = 0;
    foreach (issued_lines[k]) if (issued_lines[k] == line) count++;
    return count;
  endfunction

  task automatic send_read(node_id_t src, txn_id_t txn, line_addr_t line);
    req_flit_t flit;
    flit      = '0;
    flit.op   = ReqReadShared;
    flit.src  = src;
    flit.txn  = txn;
    flit.addr = addr_t'({line, LineOffWidth'(0)});
    @(negedge clk);
    stage_req_valid = 1'b1;
    stage_req       = flit;
    @(negedge clk);
    stage_req_valid = 1'b0;
    stage_req       = '0;
    repeat (3) begin
      @(posedge clk);
      if (rej_valid && rej.src == src && rej.txn == txn)
        fail($sformatf("read of src %0d txn %0d rejected", src, txn));
    end
  endtask

  // The CompAck returns the index that the read's completion carried
  task automatic send_ack(node_id_t src, txn_id_t txn, line_addr_t line);
    @(negedge clk);
    stage_ack_valid = 1'b1;
    stage_ack_src   = src;
    stage_ack_txn   = txn;
    stage_ack_dbid  = hold_of_line.exists(line) ? hold_of_line[line] : '0;
    @(negedge clk);
    stage_ack_valid = 1'b0;
    stage_ack_src   = '0;
    stage_ack_txn   = '0;
    stage_ack_dbid  = '0;
  endtask

  // Wait until a line has had the given number of passes and their results
  task automatic wait_passes(line_addr_t line, int count, int limit, output bit found);
    found = 1'b0;
    for (int cycle = 0; cycle < limit && !found; cycle++) begin
      @(negedge clk);
      found = passes_of(line) >= count;
    end
    if (found) repeat (4) @(negedge clk);
  endtask

  task automatic compack_skip_disable();
    localparam node_id_t Core = node_id_t'(1);
    localparam node_id_t Other = node_id_t'(2);
    localparam txn_id_t Txn = txn_id_t'(5);
    line_addr_t first_line;
    line_addr_t second_line;
    bit         found;

    first_line            = line_addr_t'({$urandom, $urandom});
    first_line[SetW-1:0]  = SetW'(3);
    second_line           = line_addr_t'({$urandom, $urandom});
    second_line[SetW-1:0] = SetW'(9);

    // reset with every input idle, then the pipe's resources free
    directed              = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // first read, CompAck held
    pipe_on = 1'b1;
    send_read(Core, Txn, first_line);
    wait_passes(first_line, 1, 40, found);
    if (!found) fail("the read of line A was never issued");
    repeat (10) @(negedge clk);

    // second read of the same txn, held out of the pipe
    pipe_on = 1'b0;
    repeat (2) @(negedge clk);
    send_read(Core, Txn, second_line);
    repeat (10) @(negedge clk);

    // core 1 disabled and enabled again, or in the control case the read of
    // A ended by its own CompAck
    if (test == "compack_skip_control") begin
      send_ack(Core, Txn, first_line);
      repeat (39) @(negedge clk);
    end else begin
      disabled[1] <= 1'b1;
      repeat (20) @(negedge clk);
      disabled[1] <= 1'b0;
      repeat (20) @(negedge clk);
    end

    // the second read makes its pass and gets its one CompAck, or ends
    // without a pass when its requester was disabled
    pipe_on = 1'b1;
    wait_passes(second_line, 1, 40, found);
    if (test == "compack_skip_control") begin
      if (!found) fail("the read of line B was never issued");
      repeat (10) @(negedge clk);
      send_ack(Core, Txn, second_line);
    end else if (found) begin
      fail("the read of line B made a pass after core 1 was disabled");
    end
    repeat (10) @(negedge clk);

    // core 2's read of line B waits for that CompAck only
    send_read(Other, txn_id_t'(9), second_line);
    wait_passes(second_line, (test == "compack_skip_control") ? 2 : 1, 500, found);
    if (!found)
      fail({
           "core 2's read of line B never issued: the CompAck of core 1's read of B was taken ",
           "for the read of A, which had ended when core 1 was disabled"
           });
    repeat (10) @(negedge clk);
    send_ack(Other, txn_id_t'(9), second_line);
    repeat (40) @(negedge clk);
    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    $display("TEST PASSED %s", test);
    $finish;
  endtask

  // ===========================================================================
  // Directed case: read queued across a disable and a reset of its requester
  // ===========================================================================

  // Core 2's read of line B has made its pass and holds the line until its
  // CompAck. Core 1's read of B waits behind it in the line queue. Core 1 is
  // disabled, and its input is then dropped again, so it never sends the
  // CompAck of that read. Core 2's CompAck then wakes core 1's read, which
  // must end without a pass, so that core 3's read of B can issue.
  task automatic disabled_queued_read();
    localparam node_id_t Reset = node_id_t'(1);
    localparam node_id_t Owner = node_id_t'(2);
    localparam node_id_t Later = node_id_t'(3);
    line_addr_t line;
    bit         found;

    line           = line_addr_t'({$urandom, $urandom});
    line[SetW-1:0] = SetW'(9);

    directed       = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // owner's read passes and holds the line
    pipe_on = 1'b1;
    send_read(Owner, txn_id_t'(9), line);
    wait_passes(line, 1, 40, found);
    if (!found) fail("core 2's read of line B was never issued");

    // core 1's read queues behind it
    send_read(Reset, txn_id_t'(5), line);
    repeat (10) @(negedge clk);
    if (passes_of(line) != 1) fail("core 1's read of line B passed ahead of core 2's CompAck");

    // core 1 disabled, and its input dropped again
    disabled[1] <= 1'b1;
    repeat (20) @(negedge clk);
    disabled[1] <= 1'b0;
    repeat (20) @(negedge clk);

    // core 2's CompAck wakes core 1's read, which ends without a pass
    send_ack(Owner, txn_id_t'(9), line);
    wait_passes(line, 2, 200, found);
    if (found) fail("core 1's read of line B made a pass after core 1 was disabled");

    // core 3's read must not wait for a CompAck that core 1 never sends
    send_read(Later, txn_id_t'(7), line);
    wait_passes(line, 2, 500, found);
    if (!found)
      fail({
           "core 3's read of line B never issued: core 1's read of B, queued when core 1 ",
           "was disabled, still waits for a CompAck from the reset core"
           });
    repeat (10) @(negedge clk);
    send_ack(Later, txn_id_t'(7), line);
    repeat (40) @(negedge clk);
    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    $display("TEST PASSED %s", test);
    $finish;
  endtask

  `include "tb_trk_starve.svh"
  `include "tb_trk_port.svh"
  `include "tb_trk_room.svh"
  `include "tb_trk_share.svh"
  `include "tb_trk_park.svh"

  // ===========================================================================
  // Directed cases: snoops and atomics of disabled cores
  // ===========================================================================

  int dbid_cycle[NumSrc];
  // Holds the directed cases' response output, so a DBID waits in its tracker
  bit directed_rsp_stall = 1'b0;
  // Takes every merge buffer entry, so an Atomic cannot send its DBID
  bit directed_mbuf_full = 1'b0;

  always @(posedge clk) begin
    if (rsp_valid && rsp_ready && (rsp.op == RspDbid) && (int'(rsp.tgt) < NumSrc))
      dbid_cycle[rsp.tgt] = cyc;
  end

  function automatic pass_res_t snoop_res();
    pass_res_t result;
    result         = '0;
    result.exp_ack = 1'b1;
    result.exp_snp = 1'b1;
    result.grant   = StS;
    return result;
  endfunction

  task automatic send_flit(req_flit_t flit);
    @(negedge clk);
    stage_req_valid = 1'b1;
    stage_req       = flit;
    @(negedge clk);
    stage_req_valid = 1'b0;
    stage_req       = '0;
  endtask

  // Tracker of the filter pass of a line
  function automatic int trk_of(line_addr_t line);
    foreach (answered[k]) begin
      if (answered[k].line == line && answered[k].phase == PhDecide) return int'(answered[k].trk);
    end
    return -1;
  endfunction

  function automatic int passes_in(line_addr_t line, pass_phase_e phase);
    int count = 0;
    foreach (answered[k]) if (answered[k].line == line && answered[k].phase == phase) count++;
    return count;
  endfunction

  function automatic int first_in(line_addr_t line, pass_phase_e phase);
    foreach (answered[k]) begin
      if (answered[k].line == line && answered[k].phase == phase) return answered[k].issued;
    end
    return -1;
  endfunction

  task automatic snoop_done(int trk, bit fwded, bit data, bit poison);
    @(negedge clk);
    snp_done_valid  = 1'b1;
    snp_done_trk    = dbid_t'(trk);
    snp_done_fwded  = fwded;
    snp_done_data   = data;
    snp_done_poison = poison;
    @(negedge clk);
    snp_done_valid  = 1'b0;
    snp_done_trk    = '0;
    snp_done_fwded  = 1'b0;
    snp_done_data   = 1'b0;
    snp_done_poison = 1'b0;
  endtask

  function automatic line_addr_t directed_line(int set);
    line_addr_t line;
    line           = line_addr_t'({$urandom, $urandom});
    line[SetW-1:0] = SetW'(set);
    return line;
  endfunction

  task automatic directed_start();
    directed = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    pipe_on = 1'b1;
  endtask

  task automatic directed_end();
    repeat (40) @(negedge clk);
    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    $display("TEST PASSED %s after %0d cycles", test, cyc);
    $finish;
  endtask

  // Three ReadShared passes snoop an owner with a forward, and each owner is
  // counted silent with no data, which poisons the line. The placement pass
  // writes the poison. Core 1's CompAck overtakes the snoop answer and core
  // 2's arrives 100 cycles after it, each for a forward that reached its
  // requester, so neither read makes its read pass. Core 3 sends none, so
  // its read pass, which sends the home's CompData, waits between 1,536 and
  // 2,048 cycles after the snoop answer. Core 6's read is disabled during
  // its snoop and ends without its read pass.
  task automatic forward_lost();
    localparam int Early = 1;
    localparam int Late = 2;
    localparam int Slow = 3;
    localparam int Gone = 6;
    line_addr_t lines   [4];
    int         srcs    [4] = '{Early, Late, Slow, Gone};
    int         trks    [4];
    int         done_at;
    bit         found;
    req_flit_t  flit;

    directed_start();
    foreach (lines[k]) begin
      lines[k]  = directed_line(2 + 5 * k);
      flit      = '0;
      flit.op   = ReqReadShared;
      flit.src  = node_id_t'(srcs[k]);
      flit.txn  = txn_id_t'(k + 1);
      flit.addr = addr_t'({lines[k], LineOffWidth'(0)});
      script_res.push_back(snoop_res());
      script_fwd.push_back(1'b1);
      send_flit(flit);
      wait_passes(lines[k], 1, 40, found);
      if (!found) fail($sformatf("the read of core %0d was never issued", srcs[k]));
      trks[k] = trk_of(lines[k]);
    end

    send_ack(node_id_t'(Early), txn_id_t'(1), lines[0]);
    repeat (5) @(negedge clk);
    snoop_done(trks[0], 1'b0, 1'b0, 1'b1);
    snoop_done(trks[1], 1'b0, 1'b0, 1'b1);
    snoop_done(trks[2], 1'b0, 1'b0, 1'b1);
    done_at = cyc;
    disabled[Gone] <= 1'b1;
    repeat (5) @(negedge clk);
    snoop_done(trks[3], 1'b0, 1'b0, 1'b0);
    repeat (100) @(negedge clk);
    send_ack(node_id_t'(Late), txn_id_t'(2), lines[1]);
    repeat (200) @(negedge clk);

    for (int k = 0; k < 3; k++) begin
      if (passes_in(lines[k], PhPlace) != 1)
        fail($sformatf(
             "core %0d's read placed its poisoned line %0d times, expected once",
             srcs[k],
             passes_in(
                 lines[k], PhPlace
             )
             ));
    end
    if (passes_in(lines[0], PhRead) != 0)
      fail("core 1's read made its read pass after its CompAck had arrived");
    if (passes_in(lines[1], PhRead) != 0)
      fail("core 2's read made its read pass ahead of its CompAck, 100 cycles after the snoop");
    if (passes_in(lines[3], PhRead) != 0 || passes_in(lines[3], PhPlace) != 0)
      fail("core 6's read made a pass after core 6 was disabled");
    if (live_count != 1)
      fail($sformatf("%0d trackers live, expected core 3's read alone", live_count));

    while (cyc < done_at + 1530) begin
      @(negedge clk);
      if (passes_in(lines[2], PhRead) != 0)
        fail($sformatf(
             "core 3's read made its read pass %0d cycles after the snoop answer", cyc - done_at));
    end
    while (cyc < done_at + 2100 && passes_in(lines[2], PhRead) == 0) @(negedge clk);
    if (passes_in(lines[2], PhRead) != 1)
      fail("core 3's read did not make its read pass within 2,100 cycles of the snoop answer");
    else
      $display(
          "%s: read pass %0d cycles after the snoop answer",
          test,
          first_in(
              lines[2], PhRead
          ) - done_at
      );
    repeat (10) @(negedge clk);
    send_ack(node_id_t'(Slow), txn_id_t'(3), lines[2]);
    directed_end();
  endtask

  // An Atomic of one core whose first pass snoops its line, and its tracker
  task automatic atomic_snooped(int src, txn_id_t txn, line_addr_t line, output int trk);
    bit        found;
    req_flit_t flit;
    pass_res_t result;
    flit           = '0;
    flit.op        = ReqAtomic;
    flit.src       = node_id_t'(src);
    flit.txn       = txn;
    flit.atom_op   = AtomAdd;
    flit.atom_dw   = 1'b1;
    flit.addr      = addr_t'({line, 6'h08});
    result         = '0;
    result.exp_snp = 1'b1;
    script_res.push_back(result);
    send_flit(flit);
    wait_passes(line, 1, 40, found);
    if (!found) fail($sformatf("the Atomic of core %0d was never issued", src));
    trk = trk_of(line);
  endtask

  // Three Atomics snoop their line and are sent DBID, and each requester is
  // then disabled, so its WriteData never comes. Core 1's snoops collected
  // dirty data, which is placed unpoisoned. Core 4's collected nothing and
  // found no silent holder, so the line is left as it is. Core 5's found a
  // silent owner, so the line is placed poisoned. None is performed, so no
  // read pass fetches an old line, and each merge buffer entry is released
  // when its requester is disabled.
  task automatic atomic_disabled_after_dbid();
    line_addr_t lines    [3];
    int         srcs     [3] = '{1, 4, 5};
    bit         data     [3] = '{1'b1, 1'b0, 1'b0};
    bit         poison   [3] = '{1'b0, 1'b0, 1'b1};
    int         trk;
    int         released;

    directed_start();
    foreach (lines[k]) begin
      lines[k] = directed_line(4 + 3 * k);
      dbid_cycle[srcs[k]] = -1;
      atomic_snooped(srcs[k], txn_id_t'(k + 8), lines[k], trk);
      snoop_done(trk, 1'b0, data[k], poison[k]);
      for (int cycle = 0; cycle < 40 && dbid_cycle[srcs[k]] < 0; cycle++) @(negedge clk);
      if (dbid_cycle[srcs[k]] < 0)
        fail($sformatf("core %0d's Atomic was never sent DBID", srcs[k]));
      repeat (5) @(negedge clk);
      disabled[srcs[k]] <= 1'b1;
      released = 0;
      for (int cycle = 0; cycle < 6 && released == 0; cycle++) begin
        @(posedge clk);
        if (mbuf_release[trk]) released = 1;
      end
      if (released == 0)
        fail($sformatf("core %0d's merge buffer entry was not released at its disable", srcs[k]));
      repeat (100) @(negedge clk);
      if (passes_in(lines[k], PhRead) != 0)
        fail($sformatf(
             "core %0d's Atomic fetched its old line after its requester was disabled", srcs[k]));
      if (passes_in(lines[k], PhPlace) != int'(data[k] || poison[k]))
        fail($sformatf(
             "core %0d's Atomic made %0d placement passes, expected %0d",
             srcs[k],
             passes_in(
                 lines[k], PhPlace
             ),
             int'(data[k] || poison[k])
             ));
      foreach (answered[p]) begin
        if (answered[p].line == lines[k] && answered[p].phase == PhPlace &&
            (answered[p].poison != poison[k] || !answered[p].wdata))
          fail($sformatf(
               "core %0d's placement pass has poison %0d and line %0d, expected %0d and 1",
               srcs[k],
               answered[p].poison,
               answered[p].wdata,
               poison[k]
               ));
      end
      if (live_count != 0)
        fail($sformatf("%0d trackers live after core %0d's Atomic", live_count, srcs[k]));
    end
    directed_end();
  endtask

  // Core 1's Atomic snoops its line and collects dirty data, and the response
  // output is held, so its DBID does not leave. Core 1 is disabled while the
  // DBID waits there, so the Atomic is not performed, and the collected line
  // is placed unpoisoned with no read pass.
  task automatic atomic_disabled_before_dbid();
    localparam int Src = 1;
    line_addr_t line;
    int         trk;

    directed_start();
    line = directed_line(4);
    atomic_snooped(Src, txn_id_t'(8), line, trk);
    directed_rsp_stall = 1'b1;
    snoop_done(trk, 1'b0, 1'b1, 1'b0);
    repeat (10) @(negedge clk);
    disabled[Src] <= 1'b1;
    repeat (10) @(negedge clk);
    directed_rsp_stall = 1'b0;
    repeat (100) @(negedge clk);
    if (passes_in(line, PhRead) != 0)
      fail("core 1's Atomic fetched its old line after its requester was disabled");
    if (passes_in(line, PhPlace) != 1)
      fail($sformatf(
           "core 1's Atomic made %0d placement passes, expected 1", passes_in(line, PhPlace)));
    foreach (answered[p]) begin
      if (answered[p].line == line && answered[p].phase == PhPlace &&
          (answered[p].poison || !answered[p].wdata))
        fail($sformatf(
             "core 1's placement pass has poison %0d and line %0d, expected 0 and 1",
             answered[p].poison,
             answered[p].wdata
             ));
    end
    if (live_count != 0) fail($sformatf("%0d trackers live after core 1's Atomic", live_count));
    directed_end();
  endtask

  // ===========================================================================
  // Directed case: delayed CompAcks of reads that share one txn
  // ===========================================================================

  // Core 1 sends reads of lines 0 to N-1 with one txn. Each read has its pass
  // before the next arrives, so the CompAck of every older read is still held
  // on its way. A read of each line from another core waits behind it. The
  // CompAcks then arrive in the order of the reads, and each must end its own
  // read only, which lets exactly the waiting read of that line issue.
  task automatic compack_exact(int reads);
    localparam node_id_t Core = node_id_t'(1);
    localparam txn_id_t Txn = txn_id_t'(5);
    line_addr_t line  [$];
    bit         found;

    for (int k = 0; k < reads; k++) begin
      line_addr_t next;
      next           = line_addr_t'({$urandom, $urandom});
      next[SetW-1:0] = SetW'(2 * k + 1);
      line.push_back(next);
    end

    directed = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    pipe_on = 1'b1;

    // reads of one txn, each after the pass of the one before
    for (int k = 0; k < reads; k++) begin
      send_read(Core, Txn, line[k]);
      wait_passes(line[k], 1, 40, found);
      if (!found) fail($sformatf("read %0d of the txn was never issued", k));
      repeat (6) @(negedge clk);
    end

    // a read of every line from another core, queued behind core 1's read
    for (int k = 0; k < reads; k++) begin
      send_read(node_id_t'(2 + k), txn_id_t'(9), line[k]);
    end
    repeat (20) @(negedge clk);
    for (int k = 0; k < reads; k++) begin
      if (passes_of(line[k]) != 1)
        fail($sformatf("line %0d issued a second read before any CompAck", k));
    end

    // the CompAcks in the order of the reads
    for (int k = 0; k < reads; k++) begin
      send_ack(Core, Txn, line[k]);
      wait_passes(line[k], 2, 60, found);
      if (!found) fail($sformatf("CompAck %0d did not end the read of line %0d", k, k));
      for (int m = k + 1; m < reads; m++) begin
        if (passes_of(line[m]) != 1)
          fail($sformatf("CompAck %0d of the txn also ended the read of line %0d", k, m));
      end
      repeat (10) @(negedge clk);
    end

    for (int k = 0; k < reads; k++) send_ack(node_id_t'(2 + k), txn_id_t'(9), line[k]);
    repeat (40) @(negedge clk);
    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    if (ack_miss_seen != 0)
      fail($sformatf("%0d CompAcks of waiting reads flagged as matching none", ack_miss_seen));
    $display("TEST PASSED %s after %0d cycles", test, cyc);
    $finish;
  endtask

  // ===========================================================================
  // Directed case: transaction ID reuse against unsent completions
  // ===========================================================================

  // Core 1's read of line A waits for a pass that the pipe does not take, so
  // its CompData cannot have been sent. A read of line B with the same txn
  // breaks the requester rules and must be flagged. Once both have passed and
  // sent their completions, a read of line C with the txn is legal and must not
  // be flagged, because the CompAcks may still be on their way.
  int reuse_seen = 0;

  always @(posedge clk) begin
    if (rst_n && txn_reuse) reuse_seen++;
  end

  task automatic txn_reuse_open();
    localparam node_id_t Core = node_id_t'(1);
    localparam txn_id_t Txn = txn_id_t'(5);
    line_addr_t line  [3];
    bit         found;

    for (int k = 0; k < 3; k++) begin
      line[k]           = line_addr_t'({$urandom, $urandom});
      line[k][SetW-1:0] = SetW'(4 * k + 2);
    end

    directed = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // reuse ahead of the first read's pass
    pipe_on = 1'b0;
    send_read(Core, Txn, line[0]);
    repeat (4) @(negedge clk);
    if (reuse_seen != 0) fail("a first read of the txn was flagged as a reuse");
    send_read(Core, Txn, line[1]);
    if (reuse_seen != 1)
      fail($sformatf("a reuse ahead of the first read's pass was flagged %0d times", reuse_seen));

    // both completions sent, then a legal reuse
    pipe_on = 1'b1;
    wait_passes(line[0], 1, 60, found);
    if (!found) fail("the read of line A was never issued");
    wait_passes(line[1], 1, 60, found);
    if (!found) fail("the read of line B was never issued");
    repeat (6) @(negedge clk);
    send_read(Core, Txn, line[2]);
    wait_passes(line[2], 1, 60, found);
    if (!found) fail("the read of line C was never issued");
    if (reuse_seen != 1) fail("a reuse after the completions were sent was flagged");

    for (int k = 0; k < 3; k++) send_ack(Core, Txn, line[k]);
    repeat (40) @(negedge clk);
    if (live_count != 0) fail($sformatf("%0d trackers live at the end", live_count));
    $display("TEST PASSED %s after %0d cycles", test, cyc);
    $finish;
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit running = 1'b0;
  bit started = 1'b0;
  int quiet = 0;

  always @(posedge clk) begin
    if (directed) begin
      directed_drive();
      cyc++;
    end else
    if (!started) begin
    end else if (!rst_n) begin
      if (running) model_reset();
      drive_idle();
    end else if (running) begin
      check_cycle(cyc);
      drive_request(cyc + 1);
      drive_events(cyc + 1);
      drive_pipe(cyc + 1);
      drive_lock_probe();
      if (cyc - last_progress > 20000) fail("no request completed for 20000 cycles");
      if (cyc >= traffic_end && reqs.size() == 0 && retried.size() == 0 && resends.size() == 0 &&
          passes.size() == 0 && events.size() == 0 && victims.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (started) begin
      cyc++;
      if (cyc > MaxCycles) fail($sformatf("watchdog after %0d cycles", MaxCycles));
    end
  end

  task automatic final_checks();
    if (live_count != 0) fail($sformatf("%0d trackers live after the drain", live_count));
    if (rsp_valid || iss_valid || reserve != '0) fail("outputs active after the drain");
    if (rsv[0] != 0 || rsv[1] != 0) fail($sformatf("reservations left: %0d %0d", rsv[0], rsv[1]));
    if (n_done < min_done)
      fail($sformatf("only %0d requests completed, need %0d", n_done, min_done));
    if (n_rej_gen < min_rej_gen)
      fail($sformatf("only %0d general rejects, need %0d", n_rej_gen, min_rej_gen));
    if (n_rej_wb < min_rej_wb)
      fail($sformatf("only %0d writeback rejects, need %0d", n_rej_wb, min_rej_wb));
    if (n_grant < min_grant)
      fail($sformatf("only %0d granted requests, need %0d", n_grant, min_grant));
    if (n_spec < min_spec)
      fail($sformatf("only %0d speculative passes, need %0d", n_spec, min_spec));
    if (n_kill < min_kill) fail($sformatf("only %0d kills, need %0d", n_kill, min_kill));
    if (n_abort < min_abort) fail($sformatf("only %0d aborts, need %0d", n_abort, min_abort));
    if (n_moved < min_moved)
      fail($sformatf("only %0d CompAck-wait moves seen, need %0d", n_moved, min_moved));
    if (n_ackfull < min_ackfull)
      fail($sformatf("only %0d cycles with CompAck-wait full, need %0d", n_ackfull, min_ackfull));
    if (n_depth < min_depth)
      fail($sformatf("line queue depth reached %0d, need %0d", n_depth, min_depth));
    if (n_dbid < min_dbid) fail($sformatf("only %0d DBIDs, need %0d", n_dbid, min_dbid));
    if (n_lock < min_lock)
      fail($sformatf("only %0d cycles with a lock probed, need %0d", n_lock, min_lock));
    if (n_resets < num_resets) fail("reset under traffic did not run");
    if (n_vic < min_vic) fail($sformatf("only %0d victim passes, need %0d", n_vic, min_vic));
    if (n_rej_share < min_rej_share)
      fail($sformatf(
           "only %0d rejects by the share rule, need %0d", n_rej_share, min_rej_share));
    if (n_bypass < min_bypass)
      fail(
          $sformatf(
          "only %0d passes and responses while another port stalled, need %0d", n_bypass, min_bypass
          ));
  endtask

  initial begin
    int sets[$];
    string cfg_name;
    cyc = 0;
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "full";
    if (cfg_name != CfgName) begin
      wait (1'b0);
    end
    if (!$value$plusargs("test=%s", test)) test = "basic_mix";
    if (test inside {"compack_skip_disable", "compack_skip_control"}) begin
      compack_skip_disable();
      wait (1'b0);
    end
    if (test == "disabled_queued_read") begin
      disabled_queued_read();
      wait (1'b0);
    end
    if (test == "starved_hold") begin
      starved_hold();
      wait (1'b0);
    end
    if (test == "forward_lost") begin
      forward_lost();
      wait (1'b0);
    end
    if (test == "atomic_disabled_after_dbid") begin
      atomic_disabled_after_dbid();
      wait (1'b0);
    end
    if (test == "atomic_disabled_before_dbid") begin
      atomic_disabled_before_dbid();
      wait (1'b0);
    end
    if (test == "compack_exact_four") begin
      compack_exact(4);
      wait (1'b0);
    end
    if (test == "compack_exact_five") begin
      compack_exact(5);
      wait (1'b0);
    end
    if (test == "txn_reuse_open") begin
      txn_reuse_open();
      wait (1'b0);
    end
    if (test == "compack_unmatched") begin
      compack_unmatched();
      wait (1'b0);
    end
    if (test == "wdata_wait_dbid") begin
      wdata_wait_dbid();
      wait (1'b0);
    end
    if (test == "atomic_mbuf_wait") begin
      atomic_mbuf_wait();
      wait (1'b0);
    end
    if (test == "room_stall") begin
      room_stall();
      wait (1'b0);
    end
    if (test == "share_limit") begin
      share_limit();
      wait (1'b0);
    end
    if (test == "victim_parked") begin
      victim_parked();
      wait (1'b0);
    end
    if (test == "mnt_unlock_in_snoop") begin
      mnt_unlock_in_snoop();
      wait (1'b0);
    end
    set_profile();
    // Share of cycles in which the pipe has an egress line, and a response slot
    void'($value$plusargs("fit_pct=%d", fit_pct));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    for (int s = 0; s < num_sets; s++) sets.push_back($urandom_range(Cfg.LlcSets - 1));
    for (int l = 0; l < num_lines; l++) begin
      line_addr_t line;
      line           = line_addr_t'({$urandom, $urandom});
      line[SetW-1:0] = SetW'(sets[$urandom_range(num_sets-1)]);
      lines.push_back(line);
    end
    n_acc = 0;
    n_done = 0;
    n_rej_gen = 0;
    n_rej_wb = 0;
    n_grant = 0;
    n_spec = 0;
    n_kill = 0;
    n_abort = 0;
    n_moved = 0;
    n_ackfull = 0;
    n_hold_full = 0;
    n_depth = 0;
    n_dbid = 0;
    n_lock = 0;
    n_iss = 0;
    n_io = 0;
    n_resets = 0;
    n_vic = 0;
    n_rej_share = 0;
    n_bypass = 0;
    next_id = 0;
    model_reset();
    started     = 1'b1;
    traffic_end = 10 + traffic_cycles;
    for (int k = 0; k < num_resets; k++)
    reset_at.push_back((k + 1) * traffic_cycles / (num_resets + 1));
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    foreach (reset_at[k]) begin
      wait (cyc >= reset_at[k]);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      n_resets++;
    end
    wait (cyc >= traffic_end && quiet >= 20);
    @(negedge clk);
    $display("%s: accepted %0d completed %0d issued %0d spec %0d killed %0d aborted %0d", test,
             n_acc, n_done, n_iss, n_spec, n_kill, n_abort);
    $display("%s: rejects %0d/%0d granted %0d dbid %0d moves %0d", test, n_rej_gen, n_rej_wb,
             n_grant, n_dbid, n_moved);
    $display("%s: passes and responses past a stalled port %0d", test, n_bypass);
    $display("%s: rejects by the share rule with an entry free %0d", test, n_rej_share);
    $display("%s: ackw-full cycles %0d reads kept their tracker %0d depth %0d io %0d resets %0d",
             test, n_ackfull, n_hold_full, n_depth, n_io, n_resets);
    final_checks();
    $display("TEST PASSED %s after %0d cycles", test, cyc);
    $finish;
  end

endmodule
