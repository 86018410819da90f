// =============================================================================
// tb_pipe.sv : Home pipeline unit testbench
// =============================================================================

module tb_pipe;
  import crw_pkg::*;
  import tb_pipe_pkg::*;

  localparam int unsigned RspDepth = 4;
  localparam logic [SliceIdWidth-1:0] SliceId = 3'd5;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  string  test = "none";
  longint now = 0;
  longint max_cycles = 200000;
  int     errors = 0;

  always #5 clk = ~clk;

  int egr_lines = int'(crw_pkg::EgrLines);
  int egr_ready_pm = 1000;
  int rsp_drain_pm = 1000;
  int iss_pm = 1000;
  int spec_pm = 0;
  int ce_pm = 0;
  int ue_pm = 0;
  int mem_latency = 48;
  int mem_jitter = 0;
  int mem_rd_ready_pm = 1000;
  int mem_err_pm = 0;
  int mem_line_pm = 0;
  longint late_fill_time = -10;
  int mem_wr_entries = TbCfg.MemWr;
  int mem_wr_latency = 20;
  int init_cycles = 20;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s (cycle %0d): %s", test, now, message);
    $error("%s", message);
  endtask

  // ===========================================================================
  // Design under test and models
  // ===========================================================================

  part_cfg_t          part_cfg              [NumPartsMax];
  logic               init_done;
  logic               offer_valid;
  logic               iss_valid;
  pass_req_t          iss;
  logic               iss_ack;
  logic               iss_ready;
  logic               iss_egr_ok;
  logic               iss_rsp_ok;
  logic         [1:0] busy_valid;
  llc_set_t           busy_set              [          2];
  logic               kill_valid;
  dbid_t              kill_trk;
  llc_set_t           lk_set;
  llc_way_vec_t       lk_mask;
  logic               res_valid;
  pass_res_t          res;
  logic         [1:0] unlock_valid;
  dbid_t              unlock_trk            [          2];
  logic               wdata_valid;
  dbid_t              wdata_trk;
  logic               wdata_cancel;

  logic               inj_ue;
  logic               inj_ue_hit;
  logic               inj_ue_dirty;
  logic               inj_locked;
  logic               tag_lkp_valid;
  addr_t              tag_lkp_addr;
  part_id_t           tag_lkp_part;
  logic               tag_p3_hit;
  llc_way_t           tag_p3_hit_way;
  logic               tag_p3_hit_dirty;
  logic               tag_p3_hit_locked;
  logic               tag_p3_ue;
  logic               tag_p3_ue_dirty;
  logic               tag_p4_vic_valid;
  llc_way_t           tag_p4_vic_way;
  logic               tag_p4_vic_line_valid;
  logic               tag_p4_vic_dirty;
  addr_t              tag_p4_vic_addr;
  logic               tag_upd_valid;
  tag_upd_t           tag_upd;
  logic               tag_ue_applied;
  int                 tag_lookups;

  logic               dat_acc_valid;
  dat_acc_t           dat_acc;
  logic               dat_rd_valid;
  dat_rd_t            dat_rd;
  logic               dat_corr_req;
  logic               dat_corr_gnt;
  logic               dat_corr_done;
  dbid_t              dat_corr_done_trk;
  logic               ibuf_wr_valid;
  dbid_t              ibuf_wr_idx;
  line_t              ibuf_wr_data;
  logic               ibuf_wr_poison;
  logic               ibuf_rd_valid;
  dbid_t              ibuf_rd_idx;
  logic               ibuf_rd_data_valid;
  line_t              ibuf_rd_data;
  line_be_t           ibuf_rd_be;
  logic               ibuf_rd_poison;
  int                 dat_reads;
  int                 dat_corrections;
  int                 dat_slot_b_writes;
  logic               corr_pending          [    NumSets] [NumWays];

  logic               egr_push;
  egr_line_t          egr_line;
  logic         [3:0] egr_free;
  dbid_vec_t          trk_free;

  logic               mem_rd_valid;
  logic               mem_rd_ready;
  addr_t              mem_rd_addr;
  dbid_t              mem_rd_trk;
  logic         [4:0] mem_rd_slot;
  logic               mem_fill_valid;
  logic               mem_fill_ready;
  logic         [4:0] mem_fill_slot;
  dbid_t              mem_fill_trk;
  logic               mem_fill_poison;
  logic               mem_fill_direct;
  line_t              mem_fill_line;
  logic               rbuf_rd_valid;
  logic         [4:0] rbuf_rd_slot;
  logic               rbuf_rd_data_valid;
  line_t              rbuf_rd_data;
  logic         [1:0] rbuf_rd_poison;
  logic               rbuf_free;
  logic         [4:0] rbuf_free_slot;
  logic         [4:0] mem_wr_avail;
  logic               mem_wr_rsv;
  logic               mem_wr_valid;
  addr_t              mem_wr_addr;
  line_t              mem_wr_data;
  logic               mem_wr_poison;
  int                 mem_reads_live;
  int                 mem_reads_live_max;
  int                 mem_writes;

  logic               rsp_rsv;
  logic               rsp_cancel;
  logic               rsp_rsv_ok;
  logic               rsp_valid;
  rsp_flit_t          rsp;

  // Filter stub: WriteBack and EvictClean find the requester alone present,
  // and every read finds no entry in a set with room, so reads are served at
  // once as RS1, RU1 and CleanUnique as ReadUnique
  logic               sf_p3_hit;
  sf_state_t          sf_p3_state;
  logic               sf_upd_valid;
  sf_upd_t            sf_upd;
  logic               snp_push;
  dbid_t              snp_push_trk;
  addr_t              snp_push_addr;
  snp_req_t           snp_push_req;
  logic         [2:0] sf_stage_q;
  sf_state_t          sf_state_q            [          3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_stage_q <= '0;
      for (int stage = 0; stage < 3; stage++) begin
        sf_state_q[stage] <= '0;
      end
    end else begin
      sf_stage_q[0] <= iss_ack && ((iss.req.op == ReqWriteBack) || (iss.req.op == ReqEvictClean));
      sf_state_q[0] <= '{
          presence: core_vec_t'(1) << iss.req.src[CoreIdxWidth-1:0],
          own: SfOwnNone,
          owner: '0
      };
      sf_stage_q[2:1] <= sf_stage_q[1:0];
      sf_state_q[1] <= sf_state_q[0];
      sf_state_q[2] <= sf_state_q[1];
    end
  end

  assign sf_p3_hit   = sf_stage_q[2];
  assign sf_p3_state = sf_state_q[2];

  crw_pipe #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_id_i             (SliceId),
      .init_done_i            (init_done),
      .part_cfg_i             (part_cfg),
      .iss_valid_i            (iss_valid),
      .iss_i                  (iss),
      .iss_ready_o            (iss_ready),
      .iss_egr_ok_o           (iss_egr_ok),
      .iss_rsp_ok_o           (iss_rsp_ok),
      .busy_valid_o           (busy_valid),
      .busy_set_o             (busy_set),
      .kill_valid_i           (kill_valid),
      .kill_trk_i             (kill_trk),
      .lk_set_o               (lk_set),
      .res_valid_o            (res_valid),
      .res_o                  (res),
      .unlock_valid_o         (unlock_valid),
      .unlock_trk_o           (unlock_trk),
      .tag_lkp_valid_o        (tag_lkp_valid),
      .tag_lkp_addr_o         (tag_lkp_addr),
      .tag_lkp_part_o         (tag_lkp_part),
      .tag_lkp_way_valid_o    (),
      .tag_lkp_way_o          (),
      .tag_lkp_flush_o        (),
      .tag_p3_hit_i           (tag_p3_hit),
      .tag_p3_hit_way_i       (tag_p3_hit_way),
      .tag_p3_hit_dirty_i     (tag_p3_hit_dirty),
      .tag_p3_hit_locked_i    (tag_p3_hit_locked),
      .tag_p3_ue_i            (tag_p3_ue),
      .tag_p3_ue_dirty_i      (tag_p3_ue_dirty),
      .tag_p4_vic_valid_i     (tag_p4_vic_valid),
      .tag_p4_vic_way_i       (tag_p4_vic_way),
      .tag_p4_vic_line_valid_i(tag_p4_vic_line_valid),
      .tag_p4_vic_dirty_i     (tag_p4_vic_dirty),
      .tag_p4_vic_addr_i      (tag_p4_vic_addr),
      .tag_p4_more_i          (1'b0),
      .tag_upd_valid_o        (tag_upd_valid),
      .tag_upd_o              (tag_upd),
      .sf_p3_hit_i            (sf_p3_hit),
      .sf_p3_state_i          (sf_p3_state),
      .sf_p3_unknown_i        (1'b0),
      .sf_p3_ue_i             (1'b0),
      .sf_p3_full_i           (1'b0),
      .sf_p4_par_other_i      (1'b0),
      .sf_p4_par_own_i        (1'b0),
      .sf_p4_more_i           (1'b0),
      .sf_lkp_walk_o          (),
      .sf_handoff_o           (),
      .sf_handoff_own_o       (),
      .sf_upd_valid_o         (sf_upd_valid),
      .sf_upd_o               (sf_upd),
      .vic_free_i             (1'b1),
      .trk_free_i             (trk_free),
      .hold_set_i             (1'b0),
      .hold_trk_i             ('0),
      .hold_dbid_i            ('0),
      .trk_line_vic_i         ('0),
      .vic_trk_i              (dbid_t'(NumTrk - 1)),
      .snp_ok_i               (1'b1),
      .snp_push_o             (snp_push),
      .snp_push_trk_o         (snp_push_trk),
      .snp_push_addr_o        (snp_push_addr),
      .snp_push_req_o         (snp_push_req),
      .dat_acc_valid_o        (dat_acc_valid),
      .dat_acc_o              (dat_acc),
      .dat_rd_valid_i         (dat_rd_valid),
      .dat_rd_i               (dat_rd),
      .dat_corr_req_i         (dat_corr_req),
      .dat_corr_gnt_o         (dat_corr_gnt),
      .dat_corr_done_i        (dat_corr_done),
      .dat_corr_done_trk_i    (dat_corr_done_trk),
      .ibuf_rd_valid_o        (ibuf_rd_valid),
      .ibuf_rd_idx_o          (ibuf_rd_idx),
      .ibuf_rd_valid_i        (ibuf_rd_data_valid),
      .ibuf_rd_data_i         (ibuf_rd_data),
      .ibuf_rd_be_i           (ibuf_rd_be),
      .ibuf_rd_poison_i       (ibuf_rd_poison),
      .egr_push_o             (egr_push),
      .egr_line_o             (egr_line),
      .egr_free_i             (egr_free),
      .atom_dlv_o             (),
      .atom_dlv_trk_o         (),
      .atom_line_i            ('0),
      .fetch_poison_o         (),
      .mem_rd_valid_o         (mem_rd_valid),
      .mem_rd_ready_i         (mem_rd_ready),
      .mem_rd_addr_o          (mem_rd_addr),
      .mem_rd_trk_o           (mem_rd_trk),
      .mem_fill_valid_i       (mem_fill_valid),
      .mem_fill_ready_o       (mem_fill_ready),
      .mem_fill_slot_i        (mem_fill_slot),
      .mem_fill_trk_i         (mem_fill_trk),
      .mem_fill_poison_i      (mem_fill_poison),
      .mem_fill_direct_i      (mem_fill_direct),
      .mem_fill_line_i        (mem_fill_line),
      .rbuf_rd_valid_o        (rbuf_rd_valid),
      .rbuf_rd_slot_o         (rbuf_rd_slot),
      .rbuf_rd_valid_i        (rbuf_rd_data_valid),
      .rbuf_rd_data_i         (rbuf_rd_data),
      .rbuf_rd_poison_i       (rbuf_rd_poison),
      .rbuf_free_o            (rbuf_free),
      .rbuf_free_slot_o       (rbuf_free_slot),
      .mem_wr_avail_i         (mem_wr_avail),
      .mem_wr_rsv_o           (mem_wr_rsv),
      .mem_wr_valid_o         (mem_wr_valid),
      .mem_wr_addr_o          (mem_wr_addr),
      .mem_wr_data_o          (mem_wr_data),
      .mem_wr_poison_o        (mem_wr_poison),
      .rsp_rsv_o              (rsp_rsv),
      .rsp_cancel_o           (rsp_cancel),
      .rsp_rsv_ok_i           (rsp_rsv_ok),
      .rsp_valid_o            (rsp_valid),
      .rsp_o                  (rsp)
  );

  tb_pipe_tag u_tag (
      .clk                (clk),
      .rst_n              (rst_n),
      .lkp_valid_i        (tag_lkp_valid),
      .lkp_addr_i         (tag_lkp_addr),
      .lkp_part_i         (tag_lkp_part),
      .part_cfg_i         (part_cfg),
      .inj_ue_i           (inj_ue),
      .inj_ue_hit_i       (inj_ue_hit),
      .inj_ue_dirty_i     (inj_ue_dirty),
      .inj_locked_i       (inj_locked),
      .lk_mask_i          (lk_mask),
      .p3_hit_o           (tag_p3_hit),
      .p3_hit_way_o       (tag_p3_hit_way),
      .p3_hit_dirty_o     (tag_p3_hit_dirty),
      .p3_hit_locked_o    (tag_p3_hit_locked),
      .p3_ue_o            (tag_p3_ue),
      .p3_ue_dirty_o      (tag_p3_ue_dirty),
      .p4_vic_valid_o     (tag_p4_vic_valid),
      .p4_vic_way_o       (tag_p4_vic_way),
      .p4_vic_line_valid_o(tag_p4_vic_line_valid),
      .p4_vic_dirty_o     (tag_p4_vic_dirty),
      .p4_vic_addr_o      (tag_p4_vic_addr),
      .upd_valid_i        (tag_upd_valid),
      .upd_i              (tag_upd),
      .ue_applied_o       (tag_ue_applied),
      .lookups_o          (tag_lookups)
  );

  tb_pipe_dat u_dat (
      .clk             (clk),
      .rst_n           (rst_n),
      .ce_pm_i         (ce_pm),
      .ue_pm_i         (ue_pm),
      .acc_valid_i     (dat_acc_valid),
      .acc_i           (dat_acc),
      .rd_valid_o      (dat_rd_valid),
      .rd_o            (dat_rd),
      .corr_req_o      (dat_corr_req),
      .corr_gnt_i      (dat_corr_gnt),
      .corr_done_o     (dat_corr_done),
      .corr_done_trk_o (dat_corr_done_trk),
      .ibuf_wr_valid_i (ibuf_wr_valid),
      .ibuf_wr_idx_i   (ibuf_wr_idx),
      .ibuf_wr_data_i  (ibuf_wr_data),
      .ibuf_wr_poison_i(ibuf_wr_poison),
      .ibuf_rd_valid_i (ibuf_rd_valid),
      .ibuf_rd_idx_i   (ibuf_rd_idx),
      .ibuf_rd_valid_o (ibuf_rd_data_valid),
      .ibuf_rd_data_o  (ibuf_rd_data),
      .ibuf_rd_be_o    (ibuf_rd_be),
      .ibuf_rd_poison_o(ibuf_rd_poison),
      .reads_o         (dat_reads),
      .corrections_o   (dat_corrections),
      .slot_b_writes_o (dat_slot_b_writes),
      .corr_pending_o  (corr_pending)
  );

  tb_pipe_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .latency_i       (mem_latency),
      .jitter_i        (mem_jitter),
      .rd_ready_pm_i   (mem_rd_ready_pm),
      .err_pm_i        (mem_err_pm),
      .wr_entries_i    (mem_wr_entries),
      .wr_latency_i    (mem_wr_latency),
      .line_pm_i       (mem_line_pm),
      .rd_valid_i      (mem_rd_valid),
      .rd_ready_o      (mem_rd_ready),
      .rd_addr_i       (mem_rd_addr),
      .rd_trk_i        (mem_rd_trk),
      .rd_slot_o       (mem_rd_slot),
      .fill_valid_o    (mem_fill_valid),
      .fill_ready_i    (mem_fill_ready),
      .fill_slot_o     (mem_fill_slot),
      .fill_trk_o      (mem_fill_trk),
      .fill_poison_o   (mem_fill_poison),
      .fill_direct_o   (mem_fill_direct),
      .fill_line_o     (mem_fill_line),
      .rbuf_rd_valid_i (rbuf_rd_valid),
      .rbuf_rd_slot_i  (rbuf_rd_slot),
      .rbuf_rd_valid_o (rbuf_rd_data_valid),
      .rbuf_rd_data_o  (rbuf_rd_data),
      .rbuf_rd_poison_o(rbuf_rd_poison),
      .rbuf_free_i     (rbuf_free),
      .rbuf_free_slot_i(rbuf_free_slot),
      .wr_avail_o      (mem_wr_avail),
      .wr_rsv_i        (mem_wr_rsv),
      .wr_valid_i      (mem_wr_valid),
      .wr_addr_i       (mem_wr_addr),
      .wr_data_i       (mem_wr_data),
      .wr_poison_i     (mem_wr_poison),
      .reads_live_o    (mem_reads_live),
      .reads_live_max_o(mem_reads_live_max),
      .writes_o        (mem_writes)
  );

  // Partition classes: both, fill only, eviction only, none, no ways, two ways
  always_comb begin
    for (int part = 0; part < NumPartsMax; part++) begin
      part_cfg[part] = '{way_mask: '1, alloc: AllocBoth};
    end
    part_cfg[1] = '{way_mask: '1, alloc: AllocFill};
    part_cfg[2] = '{way_mask: '1, alloc: AllocEvict};
    part_cfg[3] = '{way_mask: '1, alloc: AllocNone};
    part_cfg[4] = '{way_mask: '0, alloc: AllocBoth};
    part_cfg[5] = '{way_mask: 16'h0003, alloc: AllocBoth};
  end

  // ===========================================================================
  // Requests and tracker model
  // ===========================================================================

  typedef struct {
    req_op_e    op;
    line_addr_t line;
    part_id_t   part;
    node_id_t   src;
    txn_id_t    txn;
    line_t      wdata;
    logic       wpoison;
    logic       cancel;
    logic       inj_ue;
    logic       inj_ue_hit;
    logic       inj_ue_dirty;
    logic       inj_locked;
    logic       kill;
    logic       measure;
    logic       barrier;
  } rq_t;

  // Expected outcome of one pass, derived from the decision rules alone
  typedef struct {
    pass_status_e status;
    logic         upd_valid;
    tag_upd_t     upd;
    logic         slot_a;
    logic         slot_a_write;
    llc_way_t     slot_a_way;
    dat_use_e     slot_a_use;
    logic         mem_rd;
    logic         wr_rsv;
    logic         wr_now;
    logic         vic_rd;
    line_addr_t   vic_line;
    logic         dw;
    logic         rsp;
    rsp_op_e      rsp_op;
    resp_err_e    rsp_err;
    logic         hit_dlv;
    logic         miss_dlv;
    logic         lock;
    llc_way_t     lock_way;
    logic         exp_wdata;
    logic         forced;
  } exp_t;

  typedef enum {
    TkFree,
    TkQueued,
    TkReady,
    TkPass,
    TkPost
  } tk_state_e;

  typedef struct {
    tk_state_e state;
    rq_t       rq;
    longint    seq;
    logic      first;
    logic      owed;
    exp_t      x;
    logic      pushed;
    logic      dlv;
    logic      unlocked;
    logic      fill_taken;
    logic      fill_err;
    logic      fill_line;
    longint    fill_time;
    logic      fill_poison;
    logic      hit_read;
    logic      hit_corr;
    logic      vic_read;
    logic      vic_corr;
    logic      corr_done;
    logic      dw_done;
    logic      place;
    logic      wdata_sent;
    longint    wdata_due;
    longint    issue_time;
  } tk_t;

  typedef struct {
    int       trk;
    longint   t;
    logic     killed;
    llc_set_t set;
    logic     hit;
    llc_way_t hit_way;
    logic     hit_locked;
    logic     ue_dirty;
    exp_t     x;
  } pass_t;

  typedef struct {
    line_addr_t line;
    int         trk;
  } mrd_t;

  typedef struct {
    int trk;
    int beats;
  } egr_t;

  rq_t        script            [          $];
  tk_t        tk                [     NumTrk];
  pass_t      passes            [          $];
  mrd_t       exp_reads         [          $];
  line_addr_t exp_victims       [          $];
  egr_t       egr_fifo          [          $];
  line_t      ref_data          [line_addr_t];
  longint     measured          [          $];
  longint     seq_count = 0;
  int         rsp_count = 0;
  int         rsp_rsv_count = 0;
  int         tb_egr_rsv = 0;
  int         tb_egr_took = 0;
  bit         tb_room_pass = 0;
  int         tb_rd_cnt = 0;
  int         tb_rdq = 0;
  logic       lock_valid        [     NumTrk];
  llc_set_t   lock_set          [     NumTrk];
  llc_way_t   lock_way          [     NumTrk];
  bit         started = 0;
  bit         finished = 0;

  // Counts that tell a test what it exercised
  int         n_done = 0;
  int         n_abort = 0;
  int         n_killed = 0;
  int         n_refused_set = 0;
  int         n_owed = 0;
  int         n_victims = 0;
  int         n_deferred = 0;
  int         n_hits = 0;
  int         n_misses = 0;
  int         n_fills = 0;

  function automatic line_t ref_of(line_addr_t line);
    if (ref_data.exists(line)) begin
      return ref_data[line];
    end
    return init_line(line);
  endfunction

  function automatic bit is_read(req_op_e op);
    return op == ReqReadShared || op == ReqReadUnique || op == ReqCleanUnique;
  endfunction

  function automatic int pool_base(req_op_e op);
    if (is_read(op)) return 0;
    if (op == ReqWriteBack || op == ReqEvictClean) return TbCfg.TrkGen;
    return TbCfg.TrkGen + TbCfg.TrkWb;
  endfunction

  function automatic int pool_size(req_op_e op);
    if (is_read(op)) return TbCfg.TrkGen;
    if (op == ReqWriteBack || op == ReqEvictClean) return TbCfg.TrkWb;
    return TbCfg.TrkIo;
  endfunction

  // Lock mask of the set in P3, from the locks the results reported
  always_comb begin
    lk_mask = '0;
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (lock_valid[trk] && lock_set[trk] == lk_set) begin
        lk_mask[lock_way[trk]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Decision rules
  // ===========================================================================

  function automatic exp_t decide(pass_t p, tk_t e, logic rd_ok, logic wr_ok);
    exp_t       x;
    alloc_pol_e pol;
    logic       fill_alloc;
    logic       evict_alloc;
    logic       vic_dirty;
    x = '{
        status: PassDone,
        upd: '{op: TagNone, way: '0, dirty: 1'b0, hint: 1'b0},
        slot_a_use: DatUseHit,
        rsp_op: RspComp,
        rsp_err: RespOk,
        default: '0
    };
    pol = part_cfg[e.rq.part].alloc;
    fill_alloc = (pol == AllocFill) || (pol == AllocBoth);
    evict_alloc = (pol == AllocEvict) || (pol == AllocBoth);
    vic_dirty = tag_p4_vic_valid && tag_p4_vic_line_valid && tag_p4_vic_dirty;
    x.vic_line = tag_p4_vic_addr[AddrWidth-1:LineOffWidth];
    if (p.killed) begin
      x.status = PassKilled;
      return x;
    end
    x.forced = is_read(e.rq.op) && (p.ue_dirty || e.owed);

    case (e.rq.op)
      ReqReadShared, ReqReadUnique, ReqCleanUnique: begin
        if (p.hit) begin
          if (p.hit_locked) begin
            x.status = PassAbort;
          end else begin
            x.upd_valid  = 1'b1;
            x.upd        = '{op: TagTouch, way: p.hit_way, dirty: 1'b0, hint: 1'b1};
            x.slot_a     = 1'b1;
            x.slot_a_way = p.hit_way;
            x.slot_a_use = DatUseHit;
            x.hit_dlv    = 1'b1;
            x.lock       = 1'b1;
            x.lock_way   = p.hit_way;
          end
        end else if (!rd_ok || (fill_alloc && tag_p4_vic_valid && vic_dirty && !wr_ok)) begin
          x.status = PassAbort;
        end else begin
          x.mem_rd   = 1'b1;
          x.miss_dlv = 1'b1;
          if (fill_alloc && tag_p4_vic_valid) begin
            x.upd_valid = 1'b1;
            x.upd       = '{op: TagInstall, way: tag_p4_vic_way, dirty: 1'b0, hint: 1'b1};
            x.lock      = 1'b1;
            x.lock_way  = tag_p4_vic_way;
            x.dw        = 1'b1;
            if (vic_dirty) begin
              x.vic_rd     = 1'b1;
              x.wr_rsv     = 1'b1;
              x.slot_a     = 1'b1;
              x.slot_a_way = tag_p4_vic_way;
              x.slot_a_use = DatUseVictim;
            end
          end
        end
      end

      ReqWriteBack: begin
        if (e.rq.cancel) begin
          // Nothing to write, and the requester was the entry's last holder
          if (p.hit) begin
            x.upd_valid = 1'b1;
            x.upd       = '{op: TagClearHint, way: p.hit_way, dirty: 1'b0, hint: 1'b0};
          end
        end else if (p.hit) begin
          if (p.hit_locked) begin
            x.status = PassAbort;
          end else begin
            x.upd_valid    = 1'b1;
            x.upd          = '{op: TagSetDirtyNoHint, way: p.hit_way, dirty: 1'b1, hint: 1'b0};
            x.slot_a       = 1'b1;
            x.slot_a_write = 1'b1;
            x.slot_a_way   = p.hit_way;
            x.slot_a_use   = DatUseWrite;
          end
        end else if (evict_alloc && tag_p4_vic_valid) begin
          if (vic_dirty && !wr_ok) begin
            x.status = PassAbort;
          end else begin
            x.upd_valid  = 1'b1;
            x.upd        = '{op: TagInstall, way: tag_p4_vic_way, dirty: 1'b1, hint: 1'b0};
            x.slot_a     = 1'b1;
            x.slot_a_way = tag_p4_vic_way;
            if (vic_dirty) begin
              x.vic_rd     = 1'b1;
              x.wr_rsv     = 1'b1;
              x.slot_a_use = DatUseVictim;
              x.lock       = 1'b1;
              x.lock_way   = tag_p4_vic_way;
              x.dw         = 1'b1;
            end else begin
              x.slot_a_write = 1'b1;
              x.slot_a_use   = DatUseWrite;
            end
          end
        end else if (!wr_ok) begin
          x.status = PassAbort;
        end else begin
          x.wr_rsv = 1'b1;
          x.wr_now = 1'b1;
        end
      end

      // The EvictClean pass answers DBID or Comp, and the clean data is placed
      // by a second pass after it arrives, dropped when it finds no room
      ReqEvictClean: begin
        if (!e.place) begin
          x.rsp = 1'b1;
          if (p.hit) begin
            x.upd_valid = 1'b1;
            x.upd       = '{op: TagClearHint, way: p.hit_way, dirty: 1'b0, hint: 1'b0};
          end else if (evict_alloc && tag_p4_vic_valid && (!vic_dirty || wr_ok)) begin
            x.rsp_op    = RspDbid;
            x.exp_wdata = 1'b1;
          end
        end else if (p.hit) begin
          if (p.hit_locked) begin
            x.status = PassAbort;
          end else begin
            x.upd_valid    = 1'b1;
            x.upd          = '{op: TagClearHint, way: p.hit_way, dirty: 1'b0, hint: 1'b0};
            x.slot_a       = 1'b1;
            x.slot_a_write = 1'b1;
            x.slot_a_way   = p.hit_way;
            x.slot_a_use   = DatUseWrite;
          end
        end else if (evict_alloc && tag_p4_vic_valid && (!vic_dirty || wr_ok)) begin
          x.upd_valid  = 1'b1;
          x.upd        = '{op: TagInstall, way: tag_p4_vic_way, dirty: 1'b0, hint: 1'b0};
          x.slot_a     = 1'b1;
          x.slot_a_way = tag_p4_vic_way;
          if (vic_dirty) begin
            x.vic_rd     = 1'b1;
            x.wr_rsv     = 1'b1;
            x.slot_a_use = DatUseVictim;
            x.lock       = 1'b1;
            x.lock_way   = tag_p4_vic_way;
            x.dw         = 1'b1;
          end else begin
            x.slot_a_write = 1'b1;
            x.slot_a_use   = DatUseWrite;
          end
        end
      end

      default: begin
        x.rsp     = 1'b1;
        x.rsp_err = RespErr;
      end
    endcase
    return x;
  endfunction

  // ===========================================================================
  // Cycle model
  // ===========================================================================

  // Tracker side of the handshake. The offer is held back when it meets a
  // busy set or does not fit the published resources, so every pass put on
  // iss_valid is taken, and check_issue compares that against the model.
  function automatic bit busy_met(pass_req_t pass, logic [1:0] valid, llc_set_t sets[2]);
    llc_set_t set;
    set = set_of_line(pass.req.addr[AddrWidth-1:LineOffWidth]);
    return (valid[0] && (sets[0] == set)) || (valid[1] && (sets[1] == set));
  endfunction

  assign iss_valid = offer_valid && iss_ready && pass_fits(iss, iss_egr_ok, iss_rsp_ok) &&
                     !busy_met(iss, busy_valid, busy_set);
  assign iss_ack = iss_valid;

  function automatic bit busy_conflict(llc_set_t set);
    foreach (passes[index]) begin
      if (now - passes[index].t >= 1 && now - passes[index].t <= 4 && passes[index].set == set) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int pass_at(int age);
    foreach (passes[index]) begin
      if (now - passes[index].t == age) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic check_issue();
    tk_t    e;
    logic   expected;
    logic   resources;
    llc_set_t set;
    if (!offer_valid) begin
      if (iss_ack) fail("pass taken without an offer");
      return;
    end
    e   = tk[iss.trk];
    set = set_of_line(iss.req.addr[AddrWidth-1:LineOffWidth]);
    if (is_read(iss.req.op)) begin
      resources = tb_room_pass;
    end else if (iss.req.op == ReqWriteBack || e.place) begin
      resources = 1'b1;
    end else begin
      resources = rsp_rsv_ok;
    end
    expected = init_done && (now % 2 == 0) && !busy_conflict(set) && resources;
    if (init_done && (now % 2 == 0) && resources && busy_conflict(set)) begin
      n_refused_set++;
    end
    if (iss_ack != expected) begin
      fail($sformatf(
           "issue of trk %0d: ack %0d, expected %0d (conflict %0d, resources %0d)",
           iss.trk,
           iss_ack,
           expected,
           busy_conflict(
               set
           ),
           resources
           ));
    end
    if (rsp_rsv != (iss_ack && !is_read(
            iss.req.op
        ) && iss.req.op != ReqWriteBack && !e.place)) begin
      fail("completion reservation does not follow the issue");
    end
    if (tag_lkp_valid != iss_ack ||
        (iss_ack && (tag_lkp_addr != iss.req.addr || tag_lkp_part != iss.req.part))) begin
      fail("tag lookup does not follow the issue");
    end
    if (iss_ack) begin
      pass_t p;
      p = '{
          trk: int'(iss.trk),
          t: now,
          killed: e.first && e.rq.kill,
          set: set,
          x: '{
              status: PassDone,
              upd: '0,
              slot_a_use: DatUseHit,
              rsp_op: RspComp,
              rsp_err: RespOk,
              default: '0
          },
          default: '0
      };
      passes.push_back(p);
      tk[iss.trk].state      = TkPass;
      tk[iss.trk].first      = 1'b0;
      tk[iss.trk].issue_time = now;
      if (is_read(iss.req.op)) begin
        tb_egr_rsv++;
        tb_egr_took++;
      end
      if (e.rq.measure) begin
        measured.push_back(now);
      end
      if (p.killed) begin
        kill_valid <= 1'b1;
        kill_trk   <= iss.trk;
      end
    end
  endtask

  task automatic check_busy();
    logic valid0, valid1;
    llc_set_t set0, set1;
    valid0 = 1'b0;
    valid1 = 1'b0;
    set0   = '0;
    set1   = '0;
    foreach (passes[index]) begin
      if (now - passes[index].t == 1 || now - passes[index].t == 2) begin
        valid0 = 1'b1;
        set0   = passes[index].set;
      end
      if (now - passes[index].t == 3 || now - passes[index].t == 4) begin
        valid1 = 1'b1;
        set1   = passes[index].set;
      end
    end
    if (busy_valid[0] != valid0 || (valid0 && busy_set[0] != set0) ||
        busy_valid[1] != valid1 || (valid1 && busy_set[1] != set1)) begin
      fail("busy sets differ from the passes in flight");
    end
  endtask

  // P3 capture and P4 decision
  task automatic stage_p3_p4();
    int index;
    index = pass_at(3);
    if (index >= 0) begin
      passes[index].hit        = tag_p3_hit;
      passes[index].hit_way    = tag_p3_hit_way;
      passes[index].hit_locked = tag_p3_hit_locked;
      passes[index].ue_dirty   = tag_p3_ue && tag_p3_ue_dirty;
      if (lk_set != passes[index].set) fail("lock mask asked for another set than the pass in P3");
      // Egress line given back unless the pass can deliver a hit in P8
      if (is_read(
              tk[passes[index].trk].rq.op
          ) && !(tag_p3_hit && !tag_p3_hit_locked && !passes[index].killed)) begin
        tb_egr_rsv--;
      end
    end

    index = pass_at(4);
    if (index < 0) begin
      if (tag_upd_valid) fail("tag update without a pass in P4");
      if (mem_wr_rsv) fail("write-buffer reservation without a pass in P4");
      return;
    end
    begin
      pass_t p;
      tk_t   e;
      exp_t  x;
      logic  rd_ok;
      p               = passes[index];
      e               = tk[p.trk];
      rd_ok           = (tb_rd_cnt < TbCfg.MemRd) && (tb_rdq < PipeRdqDepth);
      x               = decide(p, e, rd_ok, mem_wr_avail != '0);
      passes[index].x = x;
      if (tag_upd_valid != x.upd_valid ||
          (x.upd_valid && (tag_upd.op != x.upd.op || tag_upd.way != x.upd.way ||
                           tag_upd.dirty != x.upd.dirty || tag_upd.hint != x.upd.hint))) begin
        fail($sformatf(
             "trk %0d tag update %0d/%s way %0d, expected %0d/%s way %0d",
             p.trk,
             tag_upd_valid,
             tag_upd.op.name(),
             tag_upd.way,
             x.upd_valid,
             x.upd.op.name(),
             x.upd.way
             ));
      end
      if (mem_wr_rsv != x.wr_rsv)
        fail($sformatf("trk %0d write reservation %0d, expected %0d", p.trk, mem_wr_rsv, x.wr_rsv));

      // Resource mirrors
      if (x.mem_rd) begin
        tb_rd_cnt++;
        tb_rdq++;
        exp_reads.push_back('{line: e.rq.line, trk: p.trk});
      end
      if (x.vic_rd) begin
        exp_victims.push_back(x.vic_line);
      end

      // Poison owed to a request whose possibly dirty tag error was found by a pass that did not finish
      if (is_read(e.rq.op)) begin
        if (x.status == PassDone) begin
          if (e.owed) n_owed++;
          tk[p.trk].owed = 1'b0;
        end else if (p.ue_dirty) begin
          tk[p.trk].owed = 1'b1;
        end
      end
      if (e.rq.op == ReqWriteBack && x.status == PassDone && !e.rq.cancel) begin
        ref_data[e.rq.line] = e.rq.wdata;
      end
    end
  endtask

  // P5 result, slot A, memory write and completion
  task automatic stage_p5();
    int    index;
    pass_t p;
    exp_t  x;
    tk_t   e;
    index = pass_at(5);
    if (index < 0) begin
      if (res_valid) fail("result without a pass");
      if (rsp_valid) fail("completion without a pass");
      if ((now % 2 == 1) && dat_acc_valid) fail("slot-A access without a pass in P5");
      if ((now % 2 == 1) && mem_wr_valid) fail("odd-cycle memory write without a pass in P5");
      return;
    end
    p = passes[index];
    x = p.x;
    e = tk[p.trk];
    passes.delete(index);

    if (!res_valid || int'(res.trk) != p.trk || res.status != x.status) begin
      fail($sformatf(
           "trk %0d result %0d/%0d/%s, expected %s",
           p.trk,
           res_valid,
           res.trk,
           res.status.name(),
           x.status.name()
           ));
    end else if (x.status == PassDone) begin
      if (res.exp_dlv != is_read(
              e.rq.op
          ) || res.exp_ack != is_read(
              e.rq.op
          ) || res.exp_fill != x.miss_dlv || res.exp_wdata || res.place_wdata != x.exp_wdata ||
              res.lock != x.lock ||
              (x.lock && (res.lock_set != p.set || res.lock_way != x.lock_way))) begin
        fail($sformatf("trk %0d result expectations differ", p.trk));
      end
    end

    if (dat_acc_valid != x.slot_a) begin
      fail($sformatf("trk %0d slot A %0d, expected %0d", p.trk, dat_acc_valid, x.slot_a));
    end else if (x.slot_a) begin
      if (dat_acc.write != x.slot_a_write || dat_acc.set != p.set || dat_acc.way != x.slot_a_way ||
          int'(dat_acc.trk) != p.trk || dat_acc.use_kind != x.slot_a_use) begin
        fail($sformatf("trk %0d slot A access differs", p.trk));
      end
      if (x.slot_a_write && e.rq.op == ReqEvictClean && (dat_acc.data != ref_of(
              e.rq.line
          ) || dat_acc.poison)) begin
        fail($sformatf("trk %0d slot A EvictClean data differs", p.trk));
      end
      if (x.slot_a_write && e.rq.op != ReqEvictClean &&
          (dat_acc.data != e.rq.wdata || dat_acc.poison != e.rq.wpoison)) begin
        fail($sformatf("trk %0d slot A write data differs", p.trk));
      end
    end

    if (mem_wr_valid != x.wr_now) begin
      fail($sformatf("trk %0d memory write %0d, expected %0d", p.trk, mem_wr_valid, x.wr_now));
    end else if (x.wr_now) begin
      if (mem_wr_addr != {e.rq.line, LineOffWidth'(0)} || mem_wr_data != e.rq.wdata ||
          mem_wr_poison != e.rq.wpoison) begin
        fail($sformatf("trk %0d memory write content differs", p.trk));
      end
    end

    if (rsp_valid != x.rsp) begin
      fail($sformatf("trk %0d completion %0d, expected %0d", p.trk, rsp_valid, x.rsp));
    end else if (x.rsp) begin
      if (rsp.op != x.rsp_op || rsp.err != x.rsp_err || rsp.tgt != e.rq.src ||
          rsp.txn != e.rq.txn || int'(rsp.dbid) != p.trk || rsp.src != slice_node(
              SliceId
          )) begin
        fail($sformatf("trk %0d completion fields differ", p.trk));
      end
    end

    case (x.status)
      PassDone: begin
        n_done++;
        tk[p.trk].state = TkPost;
        tk[p.trk].x     = x;
        if (x.hit_dlv) n_hits++;
        if (x.miss_dlv) n_misses++;
        if (x.lock) begin
          lock_valid[p.trk] <= 1'b1;
          lock_set[p.trk]   <= p.set;
          lock_way[p.trk]   <= x.lock_way;
        end
        if (x.exp_wdata) begin
          tk[p.trk].wdata_due = now + 2 + $urandom_range(12);
        end
      end
      PassAbort: begin
        n_abort++;
        tk[p.trk].state = TkReady;
      end
      default: begin
        n_killed++;
        tk[p.trk].state = TkReady;
      end
    endcase
  endtask

  task automatic data_events();
    int trk;

    // Memory read requests in decision order
    if (mem_rd_valid && mem_rd_ready) begin
      if (exp_reads.size() == 0) begin
        fail("memory read nobody decided");
      end else begin
        if (mem_rd_addr != {exp_reads[0].line, LineOffWidth'(0)} ||
            int'(mem_rd_trk) != exp_reads[0].trk) begin
          fail("memory read differs from the decided one");
        end
        void'(exp_reads.pop_front());
        tb_rdq--;
      end
    end

    // Fill taken
    if (mem_fill_valid && mem_fill_ready) begin
      trk = int'(mem_fill_trk);
      if (now % 2 == 0) fail("fill taken in an even cycle");
      if (tk[trk].state != TkPost || !tk[trk].x.miss_dlv || tk[trk].fill_taken) begin
        fail($sformatf("fill for trk %0d that expects none", trk));
      end
      if (tk[trk].x.vic_rd && !(tk[trk].vic_read && (!tk[trk].vic_corr || tk[trk].corr_done))) begin
        fail($sformatf("trk %0d fill taken before its victim was read", trk));
      end
      tk[trk].fill_taken = 1'b1;
      tk[trk].fill_err   = mem_fill_poison;
      tk[trk].fill_line  = mem_fill_direct && (late_fill_time != now - 2);
      if (!tk[trk].fill_line) late_fill_time = now;
      tk[trk].fill_time = now;
      tb_egr_rsv++;
      tb_egr_took++;
      n_fills++;
    end
    if (rbuf_free) begin
      tb_rd_cnt--;
    end

    // Data array results
    if (dat_rd_valid) begin
      trk = int'(dat_rd.trk);
      if (dat_rd.use_kind == DatUseHit) begin
        tk[trk].hit_read = 1'b1;
        tk[trk].hit_corr = dat_rd.ce || dat_rd.ue;
      end else begin
        tk[trk].vic_read = 1'b1;
        tk[trk].vic_corr = dat_rd.ce || dat_rd.ue;
        n_victims++;
        if (exp_victims.size() == 0) begin
          fail("victim read nobody decided");
        end else begin
          if (!mem_wr_valid || mem_wr_addr != {exp_victims[0], LineOffWidth'(0)} ||
              mem_wr_data != dat_rd.data || mem_wr_poison != dat_rd.poison) begin
            fail($sformatf("trk %0d victim not written to memory as read", trk));
          end
          if (dat_rd.data != ref_of(exp_victims[0])) begin
            fail($sformatf("victim line %h holds stale data", exp_victims[0]));
          end
          void'(exp_victims.pop_front());
        end
      end
    end else if ((now % 2 == 0) && mem_wr_valid) begin
      fail("even-cycle memory write without a victim read");
    end
    if (dat_corr_done) begin
      tk[dat_corr_done_trk].corr_done = 1'b1;
    end

    // Slot-B writes
    if ((now % 2 == 0) && dat_acc_valid) begin
      trk = int'(dat_acc.trk);
      n_deferred++;
      if (tk[trk].state != TkPost || !tk[trk].x.dw || tk[trk].dw_done) begin
        fail($sformatf("slot-B write for trk %0d that expects none", trk));
      end else begin
        tk_t e;
        e = tk[trk];
        if (dat_acc.set != set_of_line(e.rq.line) || dat_acc.way != e.x.lock_way) begin
          fail($sformatf("trk %0d slot-B write to another way than it locked", trk));
        end
        if (e.x.vic_rd && !(e.vic_read && (!e.vic_corr || e.corr_done))) begin
          fail($sformatf("trk %0d slot-B write before its victim was read", trk));
        end
        if (e.x.miss_dlv) begin
          if (!e.fill_taken || now != e.fill_time + 3)
            fail($sformatf("trk %0d fill write timing", trk));
          if (dat_acc.data != ref_of(e.rq.line) || dat_acc.poison != e.fill_poison) begin
            fail($sformatf("trk %0d fill write content differs", trk));
          end
        end else if (e.rq.op == ReqWriteBack) begin
          if (dat_acc.data != e.rq.wdata || dat_acc.poison != e.rq.wpoison) begin
            fail($sformatf("trk %0d WriteBack second access content differs", trk));
          end
        end else begin
          if (!e.wdata_sent) fail($sformatf("trk %0d EvictClean written before its data", trk));
          if (dat_acc.data != ref_of(e.rq.line) || dat_acc.poison) begin
            fail($sformatf("trk %0d EvictClean write content differs", trk));
          end
        end
        tk[trk].dw_done = 1'b1;
      end
    end

    // CompData into the egress
    if (egr_push) begin
      trk = int'(egr_line.hdr.dbid);
      if (egr_free == '0) fail("egress push with no free line");
      if (tk[trk].state != TkPost || !(tk[trk].x.hit_dlv || tk[trk].x.miss_dlv) || tk[trk].pushed) begin
        fail($sformatf("CompData for trk %0d that expects none", trk));
      end else begin
        tk_t  e;
        logic lo;
        logic hi;
        e = tk[trk];
        if (e.x.hit_dlv) begin
          if (now != e.issue_time + 8)
            fail($sformatf(
                 "hit of trk %0d delivered %0d cycles after issue", trk, now - e.issue_time));
          if (!dat_rd_valid || int'(dat_rd.trk) != trk) fail("hit delivered without its read");
          lo = dat_rd.poison || e.x.forced;
          hi = lo;
        end else begin
          // A fill offered with its line goes into the egress in the cycle it is taken,
          // unless the push slot belongs to a fill taken two cycles earlier
          if (e.fill_line) begin
            if (now != e.fill_time)
              fail($sformatf("fill of trk %0d offered with its line delivered late", trk));
            lo = e.fill_err || e.x.forced;
            hi = lo;
          end else begin
            if (now != e.fill_time + 2) fail($sformatf("fill of trk %0d delivered late", trk));
            lo = rbuf_rd_poison[0] || e.fill_err || e.x.forced;
            hi = rbuf_rd_poison[1] || e.fill_err || e.x.forced;
          end
          tk[trk].fill_poison = lo || hi;
        end
        if (egr_line.hdr.op != DatCompData || egr_line.hdr.tgt != e.rq.src ||
            egr_line.hdr.txn != e.rq.txn || egr_line.hdr.state != StE ||
            egr_line.hdr.src != slice_node(
                SliceId
            ) || egr_line.hdr.err != RespOk || egr_line.one_beat) begin
          fail($sformatf("trk %0d CompData header differs", trk));
        end
        if (egr_line.data != ref_of(e.rq.line)) begin
          fail($sformatf("trk %0d line %h delivered with wrong data", trk, e.rq.line));
        end
        if (egr_line.poison_lo != lo || egr_line.poison_hi != hi) begin
          fail($sformatf(
               "trk %0d poison %0d%0d, expected %0d%0d",
               trk,
               egr_line.poison_hi,
               egr_line.poison_lo,
               hi,
               lo
               ));
        end
        tk[trk].pushed = 1'b1;
        egr_fifo.push_back('{trk: trk, beats: 0});
        tb_egr_rsv--;
      end
    end

    // Lock releases
    for (int port = 0; port < 2; port++) begin
      if (unlock_valid[port]) begin
        tk_t e;
        trk = int'(unlock_trk[port]);
        e   = tk[trk];
        if (e.state != TkPost || !e.x.lock || e.unlocked) begin
          fail($sformatf(
               "unlock port %0d of trk %0d that holds no lock (state %s lock %0d unlocked %0d hit %0d miss %0d op %s)",
               port,
               trk,
               e.state.name(),
               e.x.lock,
               e.unlocked,
               e.x.hit_dlv,
               e.x.miss_dlv,
               e.rq.op.name()
               ));
        end else begin
          if (e.x.hit_dlv && !(e.hit_read && (!e.hit_corr || e.corr_done))) begin
            fail($sformatf("trk %0d unlocked before its read was done", trk));
          end
          if (e.x.dw && !e.dw_done) begin
            fail($sformatf("trk %0d unlocked before its deferred write", trk));
          end
          if (corr_pending[set_of_line(e.rq.line)][e.x.lock_way]) begin
            fail($sformatf("trk %0d unlocked with a correction pending", trk));
          end
          tk[trk].unlocked = 1'b1;
          lock_valid[trk] <= 1'b0;
        end
      end
    end
    if (unlock_valid[0] && unlock_valid[1] && unlock_trk[0] == unlock_trk[1]) begin
      fail("one lock released twice");
    end

    // Completion queue
    if (rsp_rsv) rsp_rsv_count++;
    if (rsp_cancel) rsp_rsv_count--;
    if (rsp_valid) begin
      rsp_rsv_count--;
      rsp_count++;
    end
    if (rsp_rsv_count < 0) fail("completion reservations went negative");
    if (rsp_count > 0 && $urandom_range(999) < rsp_drain_pm) rsp_count--;
  endtask

  // Egress drain, one beat per cycle; the second beat ends the delivery
  task automatic egress_drain();
    if (egr_fifo.size() != 0 && $urandom_range(999) < egr_ready_pm) begin
      egr_fifo[0].beats++;
      if (egr_fifo[0].beats == 2) begin
        tk[egr_fifo[0].trk].dlv = 1'b1;
        void'(egr_fifo.pop_front());
      end
    end
  endtask

  task automatic complete_trackers();
    for (int trk = 0; trk < NumTrk; trk++) begin
      tk_t e;
      e = tk[trk];
      if (e.state == TkPost &&
          (!(e.x.hit_dlv || e.x.miss_dlv) || e.dlv) &&
          (!e.x.lock || e.unlocked) &&
          (!e.x.dw || e.dw_done) &&
          (!e.x.exp_wdata || e.wdata_sent)) begin
        longint best_seq;
        int     best;
        if (e.x.exp_wdata) begin
          tk[trk].state = TkReady;
          tk[trk].place = 1'b1;
          tk[trk].x = '{
              status: PassDone,
              upd: '0,
              slot_a_use: DatUseHit,
              rsp_op: RspComp,
              rsp_err: RespOk,
              default: '0
          };
          continue;
        end
        tk[trk].state = TkFree;
        trk_free[trk] <= 1'b1;
        best_seq      = -1;
        best          = -1;
        for (int other = 0; other < NumTrk; other++) begin
          if (tk[other].state == TkQueued && tk[other].rq.line == e.rq.line &&
              (best < 0 || tk[other].seq < best_seq)) begin
            best     = other;
            best_seq = tk[other].seq;
          end
        end
        if (best >= 0) begin
          tk[best].state = TkReady;
        end
      end
    end
  endtask

  task automatic allocate_and_offer();
    logic ibuf_used;
    int   pick;

    // EvictClean data after its DBID, one line per cycle through the ingress buffer
    ibuf_used = 1'b0;
    wdata_valid   <= 1'b0;
    ibuf_wr_valid <= 1'b0;
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (!ibuf_used && tk[trk].state == TkPost && tk[trk].x.exp_wdata && !tk[trk].wdata_sent &&
          tk[trk].wdata_due <= now) begin
        ibuf_used = 1'b1;
        tk[trk].wdata_sent = 1'b1;
        ibuf_wr_valid  <= 1'b1;
        ibuf_wr_idx    <= dbid_t'(trk);
        ibuf_wr_data   <= ref_of(tk[trk].rq.line);
        ibuf_wr_poison <= 1'b0;
        wdata_valid    <= 1'b1;
        wdata_trk      <= dbid_t'(trk);
        wdata_cancel   <= 1'b0;
      end
    end

    // Allocation in script order; a barrier waits for every tracker to finish
    if (script.size() != 0 && script[0].barrier) begin
      bit idle;
      idle = 1'b1;
      foreach (tk[trk]) begin
        if (tk[trk].state != TkFree) idle = 1'b0;
      end
      if (idle) void'(script.pop_front());
    end else if (script.size() != 0 && init_done) begin
      rq_t rq;
      int  slot;
      rq   = script[0];
      slot = -1;
      for (int trk = pool_base(rq.op) + pool_size(rq.op) - 1; trk >= pool_base(rq.op); trk--) begin
        if (tk[trk].state == TkFree) slot = trk;
      end
      if (slot >= 0 && !(rq.op == ReqWriteBack && ibuf_used)) begin
        bit queued;
        queued = 1'b0;
        foreach (tk[trk]) begin
          if (tk[trk].state != TkFree && tk[trk].rq.line == rq.line) queued = 1'b1;
        end
        tk[slot] = '{
            state: queued ? TkQueued : TkReady,
            rq: rq,
            seq: seq_count,
            first: 1'b1,
            x: '{
                status: PassDone,
                upd: '0,
                slot_a_use: DatUseHit,
                rsp_op: RspComp,
                rsp_err: RespOk,
                default: '0
            },
            default: '0
        };
        seq_count++;
        void'(script.pop_front());
        if (rq.op == ReqWriteBack) begin
          ibuf_wr_valid  <= 1'b1;
          ibuf_wr_idx    <= dbid_t'(slot);
          ibuf_wr_data   <= rq.wdata;
          ibuf_wr_poison <= rq.wpoison;
        end
      end
    end

    // Offer the oldest ready tracker; the offer never looks at the busy sets
    pick = -1;
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (tk[trk].state == TkReady && (pick < 0 || tk[trk].seq < tk[pick].seq)) pick = trk;
    end
    offer_valid <= 1'b0;
    inj_ue <= 1'b0;
    inj_ue_hit <= 1'b0;
    inj_ue_dirty <= 1'b0;
    inj_locked <= 1'b0;
    if (pick >= 0 && $urandom_range(999) < iss_pm) begin
      pass_req_t offer;
      rq_t       rq;
      rq                 = tk[pick].rq;
      offer              = '0;
      offer.trk          = dbid_t'(pick);
      offer.req.op       = rq.op;
      offer.req.src      = rq.src;
      offer.req.txn      = rq.txn;
      offer.req.addr     = {rq.line, LineOffWidth'(0)};
      offer.req.part     = rq.part;
      offer.spec         = (tk[pick].first && rq.kill) || ($urandom_range(999) < spec_pm);
      offer.replay       = !tk[pick].first;
      offer.wdata_valid  = (rq.op == ReqWriteBack) || tk[pick].place;
      offer.phase        = tk[pick].place ? PhPlace : PhDecide;
      offer.wdata_cancel = rq.cancel;
      offer_valid <= 1'b1;
      iss         <= offer;
      if (tk[pick].first) begin
        inj_ue       <= rq.inj_ue;
        inj_ue_hit   <= rq.inj_ue_hit;
        inj_ue_dirty <= rq.inj_ue_dirty;
        inj_locked   <= rq.inj_locked;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      offer_valid <= 1'b0;
      kill_valid <= 1'b0;
      trk_free <= '0;
      wdata_valid <= 1'b0;
      ibuf_wr_valid <= 1'b0;
      init_done <= 1'b0;
      egr_free <= 4'(egr_lines);
      rsp_rsv_ok <= 1'b1;
      for (int trk = 0; trk < NumTrk; trk++) begin
        lock_valid[trk] <= 1'b0;
        lock_set[trk]   <= '0;
        lock_way[trk]   <= '0;
      end
    end else begin
      kill_valid <= 1'b0;
      trk_free   <= '0;
      tb_egr_took = tb_egr_rsv;
      check_issue();
      check_busy();
      stage_p3_p4();
      stage_p5();
      data_events();
      egress_drain();
      complete_trackers();
      allocate_and_offer();

      // The published room is registered from this cycle's free count and
      // takers, before the lines given back or pushed in this cycle
      tb_room_pass = int'(egr_free) > tb_egr_took + int'(mem_fill_valid);
      init_done  <= (now + 1 >= init_cycles);
      egr_free   <= 4'(egr_lines - egr_fifo.size());
      rsp_rsv_ok <= (rsp_count + rsp_rsv_count < RspDepth);
      if (now >= max_cycles) begin
        fail($sformatf("watchdog after %0d cycles, %0d requests left", now, script.size()));
        $fatal(1, "watchdog");
      end
      now++;
    end
  end

  // ===========================================================================
  // Request scripts
  // ===========================================================================

  function automatic line_addr_t line_at(int set, int tag);
    return line_addr_t'((longint'(tag) << SetWidth) | longint'(set));
  endfunction

  function automatic rq_t make(req_op_e op, line_addr_t line, int part);
    rq_t rq;
    rq       = '{op: op, line: line, part: part_id_t'(part), default: '0};
    rq.src   = node_id_t'($urandom_range(15));
    rq.txn   = txn_id_t'($urandom());
    rq.wdata = random_line();
    return rq;
  endfunction

  function automatic rq_t barrier();
    rq_t rq;
    rq         = '{op: ReqReadShared, default: '0};
    rq.barrier = 1'b1;
    return rq;
  endfunction

  function automatic req_op_e random_op(int read_pm, int wb_pm, int evict_pm);
    int roll;
    roll = $urandom_range(999);
    if (roll < read_pm) begin
      case ($urandom_range(
          2
      ))
        0: return ReqReadShared;
        1: return ReqReadUnique;
        default: return ReqCleanUnique;
      endcase
    end
    if (roll < read_pm + wb_pm) return ReqWriteBack;
    if (roll < read_pm + wb_pm + evict_pm) return ReqEvictClean;
    // An undefined opcode takes the error-completion path of the model
    return req_op_e'(4'd9);
  endfunction

  task automatic random_traffic(int count, int sets, int tags, int read_pm, int wb_pm, int evict_pm,
                                int cancel_pm, int err_pm, int kill_pm);
    int parts[6] = '{0, 1, 2, 3, 4, 5};
    for (int index = 0; index < count; index++) begin
      rq_t rq;
      rq = make(
          random_op(
              read_pm, wb_pm, evict_pm
          ),
          line_at(
              $urandom_range(sets - 1), 1 + $urandom_range(tags - 1)
          ),
          parts[$urandom_range(
              5)]
      );
      rq.cancel = (rq.op == ReqWriteBack) && ($urandom_range(999) < cancel_pm);
      rq.wpoison = (rq.op == ReqWriteBack) && ($urandom_range(999) < err_pm);
      rq.inj_ue = ($urandom_range(999) < err_pm);
      rq.inj_ue_hit = rq.inj_ue && $urandom_range(1);
      rq.inj_ue_dirty = rq.inj_ue && $urandom_range(1);
      rq.inj_locked = ($urandom_range(999) < err_pm);
      rq.kill = ($urandom_range(999) < kill_pm);
      script.push_back(rq);
    end
  endtask

  task automatic build_script();
    case (test)
      // Hits to 32 sets back to back after a warm-up that installs them
      "hit_stream", "hit_stream_egr4": begin
        for (int set = 0; set < 32; set++)
        script.push_back(make(ReqReadShared, line_at(set, 1), 0));
        script.push_back(barrier());
        for (int round = 0; round < 2; round++) begin
          for (int set = 0; set < 32; set++) begin
            rq_t rq;
            rq = make(round ? ReqReadUnique : ReqReadShared, line_at(set, 1), 0);
            rq.measure = 1'b1;
            script.push_back(rq);
          end
        end
      end

      // Distinct lines, every one a miss, with memory at its nominal latency
      "miss_stream", "miss_stream_egr4": begin
        for (int index = 0; index < 320; index++) begin
          rq_t rq;
          rq = make(ReqReadShared, line_at(index % NumSets, 1 + index / NumSets), 0);
          rq.measure = 1'b1;
          script.push_back(rq);
        end
      end

      // Three sets, so most offers meet an older pass to the same set
      "interlock": begin
        for (int index = 0; index < 400; index++) begin
          rq_t rq;
          rq = make(random_op(600, 250, 100),
                    line_at(3 + 4 * $urandom_range(2), 1 + $urandom_range(5)), 0);
          rq.cancel = (rq.op == ReqWriteBack) && ($urandom_range(9) == 0);
          script.push_back(rq);
        end
      end

      // Corrections, fills and second accesses competing for slot B
      "slot_sched": begin
        random_traffic(500, 8, 8, 600, 350, 50, 0, 0, 0);
      end

      // Resources short in P4, locked hits and tag errors on passes that abort
      "abort_replay": begin
        for (int set = 0; set < 16; set++)
        script.push_back(make(ReqReadShared, line_at(set, 1), 0));
        script.push_back(barrier());
        for (int set = 0; set < 16; set++) begin
          rq_t rq;
          rq              = make(ReqReadShared, line_at(set, 1), 0);
          rq.inj_locked   = 1'b1;
          rq.inj_ue       = 1'b1;
          rq.inj_ue_dirty = (set % 2 == 0);
          script.push_back(rq);
        end
        random_traffic(300, 8, 8, 550, 400, 50, 50, 80, 0);
      end

      // Speculative passes killed in P1, some of them finding a possibly dirty tag error
      "kill_spec": begin
        for (int set = 0; set < 16; set++)
        script.push_back(make(ReqReadShared, line_at(set, 1), 0));
        script.push_back(barrier());
        for (int index = 0; index < 200; index++) begin
          rq_t rq;
          rq = make(random_op(700, 200, 50), line_at($urandom_range(15), 1 + $urandom_range(2)), 0);
          rq.kill = ($urandom_range(2) == 0);
          if (rq.kill && $urandom_range(1)) begin
            rq.inj_ue       = 1'b1;
            rq.inj_ue_dirty = 1'b1;
          end
          script.push_back(rq);
        end
      end

      // WriteBack and EvictClean under every allocation class, then reads of the same lines
      "writeback": begin
        random_traffic(500, 6, 6, 450, 400, 150, 100, 0, 0);
      end

      // Everything at once with backpressure and errors
      "random_mix": begin
        random_traffic(2500, 16, 10, 550, 300, 100, 50, 30, 50);
      end

      // Decision modules alone, after the pipeline has stayed idle
      "coh_rows": ;

      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================

  task automatic final_checks();
    if (tb_egr_rsv != 0 || rsp_rsv_count != 0 || tb_rd_cnt != 0 || tb_rdq != 0) begin
      fail($sformatf(
           "reservations left: egress %0d completion %0d reads %0d queue %0d",
           tb_egr_rsv,
           rsp_rsv_count,
           tb_rd_cnt,
           tb_rdq
           ));
    end
    if (exp_reads.size() != 0 || exp_victims.size() != 0)
      fail("decided memory traffic never happened");

    case (test)
      "hit_stream", "hit_stream_egr4": begin
        for (int index = 1; index < measured.size(); index++) begin
          if (measured[index] - measured[index-1] != 2) begin
            fail($sformatf(
                 "hit %0d issued %0d cycles after the previous one",
                 index,
                 measured[index] - measured[index-1]
                 ));
            break;
          end
        end
        if (n_hits != 64) fail($sformatf("%0d hits, expected 64", n_hits));
      end
      "miss_stream", "miss_stream_egr4": begin
        for (int index = 1; index < measured.size(); index++) begin
          if (measured[index] - measured[index-1] != 2) begin
            fail($sformatf(
                 "miss %0d issued %0d cycles after the previous one",
                 index,
                 measured[index] - measured[index-1]
                 ));
            break;
          end
        end
        if (mem_reads_live_max < 24)
          fail($sformatf("only %0d reads in flight", mem_reads_live_max));
      end
      "interlock": if (n_refused_set == 0) fail("no offer met a busy set");
      "slot_sched": begin
        if (dat_corrections == 0 || n_victims == 0 || n_deferred == 0)
          fail("slot B was not contended");
      end
      "abort_replay": if (n_abort == 0 || n_owed == 0) fail("no abort owed poison to its replay");
      "kill_spec": if (n_killed == 0 || n_owed == 0) fail("no killed pass owed poison");
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Coherence decision rows
  // ===========================================================================

  // The decision modules are driven directly with filter entries that the
  // pass-level model never produces, and the outputs are compared with the
  // flow tables of the interface specification.
  logic      coh_decide;
  req_op_e   coh_op;
  node_id_t  coh_src;
  logic      coh_sf_hit;
  sf_state_t coh_sf_state;
  logic      coh_sf_unknown;
  logic      coh_read_now;
  moesi_e    coh_grant;
  logic      coh_snp_valid;
  snp_req_t  coh_snp;
  logic      coh_upd_valid;
  sf_upd_t   coh_upd;
  logic      coh_io_snp_valid;
  snp_req_t  coh_io_snp;
  logic      coh_io_upd_valid;
  sf_upd_t   coh_io_upd;
  int        coh_rows_checked = 0;

  initial begin
    coh_decide     = 1'b0;
    coh_op         = ReqReadShared;
    coh_src        = '0;
    coh_sf_hit     = 1'b0;
    coh_sf_state   = '0;
    coh_sf_unknown = 1'b0;
  end

  crw_pipe_coh u_coh_rows (
      .decide_i     (coh_decide),
      .op_i         (coh_op),
      .src_i        (coh_src),
      .txn_i        (txn_id_t'(5)),
      .alloc_fill_i (1'b0),
      .victim_i     (1'b0),
      .vic_targets_i('0),
      .vic_own_i    (SfOwnNone),
      .vic_owner_i  ('0),
      .sf_hit_i     (coh_sf_hit),
      .sf_state_i   (coh_sf_state),
      .sf_unknown_i (coh_sf_unknown),
      .sf_full_i    (1'b0),
      .read_now_o   (coh_read_now),
      .upgrade_now_o(),
      .as_read_o    (),
      .grant_o      (coh_grant),
      .snp_valid_o  (coh_snp_valid),
      .snp_o        (coh_snp),
      .upd_valid_o  (coh_upd_valid),
      .upd_o        (coh_upd),
      .need_victim_o(),
      .keep_hint_o  (),
      .evict_ok_o   ()
  );

  crw_pipe_coh_io u_coh_io_rows (
      .decide_i    (coh_decide),
      .op_i        (coh_op),
      .atom_ok_i   (1'b0),
      .src_i       (coh_src),
      .txn_i       (txn_id_t'(5)),
      .sf_hit_i    (coh_sf_hit),
      .sf_state_i  (coh_sf_state),
      .sf_unknown_i(coh_sf_unknown),
      .sel_o       (),
      .read_now_o  (),
      .snp_valid_o (coh_io_snp_valid),
      .snp_o       (coh_io_snp),
      .upd_valid_o (coh_io_upd_valid),
      .upd_o       (coh_io_upd)
  );

  function automatic core_vec_t cores(int first, int second = -1);
    core_vec_t vec;
    vec = core_vec_t'(1) << first;
    if (second >= 0) vec |= core_vec_t'(1) << second;
    return vec;
  endfunction

  task automatic coh_apply(req_op_e op, int src, bit hit, core_vec_t presence, sf_own_e own,
                           int owner, bit unknown);
    coh_decide     = 1'b1;
    coh_op         = op;
    coh_src        = node_id_t'(src);
    coh_sf_hit     = hit;
    coh_sf_state   = '{presence: presence, own: own, owner: core_idx_t'(owner)};
    coh_sf_unknown = unknown;
    #1;
    coh_rows_checked++;
  endtask

  task automatic coh_expect_entry(string row, sf_upd_t upd, core_vec_t presence, sf_own_e own,
                                  int owner);
    if (upd.op != SfWrite || upd.state.presence != presence || upd.state.own != own ||
        (own inside {SfOwnUnique, SfOwnOwned} && upd.state.owner != core_idx_t'(owner))) begin
      fail($sformatf("%s: filter after %s %h %s %0d, expected %h %s %0d", row, upd.op.name(),
                     upd.state.presence, upd.state.own.name(), upd.state.owner, presence,
                     own.name(), owner));
    end
  endtask

  task automatic coh_expect_snoop(string row, bit valid, snp_req_t snp, snp_op_e op,
                                  core_vec_t targets);
    if (!valid || snp.op != op || snp.targets != targets) begin
      fail($sformatf("%s: snoop %0d %s to %h, expected %s to %h", row, valid, snp.op.name(),
                     snp.targets, op.name(), targets));
    end
  endtask

  task automatic run_coh_rows();
    // RS1 on a miss, with a stale entry on the filter outputs
    coh_apply(ReqReadShared, 1, 1'b0, cores(3, 7), SfOwnOwned, 3, 1'b0);
    if (coh_snp_valid || !coh_read_now || coh_grant != StE) begin
      fail($sformatf("RS1 miss: snoop %0d, read %0d, grant %s", coh_snp_valid, coh_read_now,
                     coh_grant.name()));
    end
    if (!coh_upd_valid || coh_upd.sel != SfSelNew) fail("RS1 miss: no new filter entry");
    coh_expect_entry("RS1 miss", coh_upd, cores(1), SfOwnUnique, 1);

    // RS2
    coh_apply(ReqReadShared, 1, 1'b1, cores(2, 4), SfOwnNone, 0, 1'b0);
    if (coh_snp_valid || !coh_read_now || coh_grant != StS) fail("RS2: snoop or grant");
    coh_expect_entry("RS2", coh_upd, cores(2, 4) | cores(1), SfOwnNone, 0);

    // RU3
    coh_apply(ReqReadUnique, 1, 1'b1, cores(3, 9), SfOwnNone, 0, 1'b0);
    coh_expect_snoop("RU3", coh_snp_valid, coh_snp, SnpInvalidate, cores(3, 9));
    coh_expect_entry("RU3", coh_upd, cores(1), SfOwnUnique, 1);

    // WB1 with another sharer left
    coh_apply(ReqWriteBack, 2, 1'b1, cores(2, 5), SfOwnNone, 0, 1'b0);
    if (coh_snp_valid || !coh_upd_valid || coh_upd.sel != SfSelHit) fail("WB1 shared: update");
    coh_expect_entry("WB1 shared", coh_upd, cores(5), SfOwnNone, 0);

    // WB1 from the owner with an S copy left
    coh_apply(ReqWriteBack, 6, 1'b1, cores(6, 11), SfOwnOwned, 6, 1'b0);
    coh_expect_entry("WB1 owner", coh_upd, cores(11), SfOwnNone, 0);

    // EvictClean beside another owner
    coh_apply(ReqEvictClean, 2, 1'b1, cores(2, 6), SfOwnOwned, 6, 1'b0);
    coh_expect_entry("EvictClean", coh_upd, cores(6), SfOwnOwned, 6);

    // WB1 from the last holder leaves no core present
    coh_apply(ReqWriteBack, 2, 1'b1, cores(2), SfOwnUnique, 2, 1'b0);
    if (!coh_upd_valid || !(coh_upd.op == SfClear ||
                            (coh_upd.op == SfWrite && coh_upd.state.presence == '0))) begin
      fail($sformatf("WB1 last: filter after %s %h", coh_upd.op.name(),
                     coh_upd.state.presence));
    end

    // ReadOnce on an unknown entry
    coh_apply(ReqReadOnce, NodeIoBase, 1'b1, cores(4), SfOwnUnknown, 4, 1'b1);
    coh_expect_snoop("ReadOnce unknown", coh_io_snp_valid, coh_io_snp, SnpInvalidate, '1);
    if (!coh_io_upd_valid || coh_io_upd.op != SfClear) fail("ReadOnce unknown: entry kept");

    // ReadOnce with an owner
    coh_apply(ReqReadOnce, NodeIoBase + 1, 1'b1, cores(5, 8), SfOwnOwned, 5, 1'b0);
    coh_expect_snoop("ReadOnce owner", coh_io_snp_valid, coh_io_snp, SnpOnce, cores(5));

    // WriteUniqueFull on an unknown entry, and WriteUniquePtl on a trusted one
    coh_apply(ReqWriteUniqueFull, NodeIoBase, 1'b1, cores(4), SfOwnUnknown, 4, 1'b1);
    coh_expect_snoop("WriteUniqueFull unknown", coh_io_snp_valid, coh_io_snp, SnpMakeInvalid,
                     '1);
    if (!coh_io_upd_valid || coh_io_upd.op != SfClear) fail("WriteUniqueFull: entry kept");
    coh_apply(ReqWriteUniquePtl, NodeIoBase, 1'b1, cores(4, 8), SfOwnNone, 0, 1'b0);
    coh_expect_snoop("WriteUniquePtl", coh_io_snp_valid, coh_io_snp, SnpInvalidate, cores(4, 8));
    if (!coh_io_upd_valid || coh_io_upd.op != SfClear) fail("WriteUniquePtl: entry kept");

    coh_decide = 1'b0;
    $display("%s: %0d decision rows checked", test, coh_rows_checked);
  endtask

  initial begin
    int seed_value;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("egr_lines=%d", egr_lines));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("mem_line_pm=%d", mem_line_pm));
    case (test)
      "hit_stream_egr4", "miss_stream_egr4": egr_lines = 4;
      "interlock": begin
        egr_lines    = 15;
        egr_ready_pm = 900;
        spec_pm      = 300;
      end
      "slot_sched": begin
        ce_pm       = 250;
        ue_pm       = 40;
        mem_latency = 1;
        mem_jitter  = 8;
      end
      "abort_replay": begin
        mem_wr_entries  = 1;
        mem_wr_latency  = 80;
        mem_latency     = 150;
        mem_rd_ready_pm = 300;
        ce_pm           = 30;
      end
      "kill_spec":                           mem_latency = 30;
      "writeback": begin
        mem_latency  = 30;
        mem_jitter   = 20;
        egr_ready_pm = 700;
      end
      "random_mix": begin
        ce_pm           = 20;
        ue_pm           = 5;
        mem_latency     = 48;
        mem_jitter      = 40;
        mem_rd_ready_pm = 700;
        mem_err_pm      = 20;
        mem_wr_entries  = 4;
        egr_ready_pm    = 600;
        rsp_drain_pm    = 500;
        iss_pm          = 900;
        spec_pm         = 100;
        egr_lines       = 4;
      end
      default:                               ;
    endcase
    for (int trk = 0; trk < NumTrk; trk++) begin
      tk[trk] = '{
          state: TkFree,
          x: '{
              status: PassDone,
              upd: '0,
              slot_a_use: DatUseHit,
              rsp_op: RspComp,
              rsp_err: RespOk,
              default: '0
          },
          rq: '{op: ReqReadShared, default: '0},
          default: '0
      };
    end
    build_script();

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (script.size() == 0);
    forever begin
      bit idle;
      @(posedge clk);
      idle = 1'b1;
      foreach (tk[trk]) begin
        if (tk[trk].state != TkFree) idle = 1'b0;
      end
      if (idle && passes.size() == 0 && egr_fifo.size() == 0) break;
    end
    repeat (8) @(posedge clk);
    if (test == "coh_rows") run_coh_rows();
    if (measured.size() > 1) begin
      $display("%s: %0d measured passes issued over %0d cycles with %0d egress lines", test,
               measured.size(), measured[measured.size()-1] - measured[0] + 2, egr_lines);
    end
    final_checks();
    $display("%s: %0d passes done, %0d aborted, %0d killed, %0d hits, %0d misses, %0d victims,",
             test, n_done, n_abort, n_killed, n_hits, n_misses, n_victims);
    $display(
        "%s: %0d slot-B writes, %0d corrections, %0d owed poison, %0d set refusals, %0d reads in flight at most",
        test, n_deferred, dat_corrections, n_owed, n_refused_set, mem_reads_live_max);
    if (errors == 0) begin
      $display("TEST PASSED %s", test);
    end else begin
      $display("TEST FAILED %s: %0d errors", test, errors);
    end
    $finish;
  end

endmodule
