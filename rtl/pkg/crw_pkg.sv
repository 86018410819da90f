// =============================================================================
// crw_pkg.sv : Crewel-HN configuration, flits and bus types
// =============================================================================

package crw_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned NumCores;
    int unsigned NumIo;
    int unsigned NumSlices;
    int unsigned LlcSets;
    int unsigned LlcWays;
    int unsigned SfSets;
    int unsigned SfWays;
    int unsigned TrkWb;
    int unsigned TrkVic;
    int unsigned TrkIo;
    int unsigned TrkGen;
    int unsigned AckWait;
    int unsigned MemRd;
    int unsigned MemWr;
    int unsigned NumParts;
    int unsigned SnpTimeout;
    int unsigned XbarReqDepth;
    int unsigned XbarRspDepth;
    int unsigned XbarDatDepth;
    int unsigned XbarSnpDepth;
  } cfg_t;

  // Forwarded CompData beats per core port of the crossbar
  function automatic int unsigned xbar_fwd_depth(cfg_t cfg);
    return (cfg.XbarDatDepth > 4) ? cfg.XbarDatDepth / 2 : 2;
  endfunction

  // Slice link RSP and DAT buffers: entries of each port's own, then a shared part
  localparam int unsigned LinkRspOwn = 2;
  localparam int unsigned LinkDatOwn = 2;

  function automatic int unsigned link_rsp_depth(cfg_t cfg);
    return (cfg.NumCores + cfg.NumIo) * LinkRspOwn + cfg.XbarRspDepth;
  endfunction

  function automatic int unsigned link_dat_depth(cfg_t cfg);
    return (cfg.NumCores + cfg.NumIo) * LinkDatOwn + cfg.XbarDatDepth;
  endfunction

  // Most entries that one port may hold: its own and half the shared part
  function automatic int unsigned link_rsp_cap(cfg_t cfg);
    return LinkRspOwn + cfg.XbarRspDepth / 2;
  endfunction

  function automatic int unsigned link_dat_cap(cfg_t cfg);
    return LinkDatOwn + cfg.XbarDatDepth / 2;
  endfunction

  // Full-size build
  localparam cfg_t CrwCfgFull = '{
      NumCores     : 16,
      NumIo        : 2,
      NumSlices    : 8,
      LlcSets      : 2048,
      LlcWays      : 16,
      SfSets       : 4096,
      SfWays       : 16,
      TrkWb        : 8,
      TrkVic       : 4,
      TrkIo        : 4,
      TrkGen       : 32,
      AckWait      : 8,
      MemRd        : 32,
      MemWr        : 16,
      NumParts     : 8,
      SnpTimeout   : 4096,
      XbarReqDepth : 4,
      XbarRspDepth : 4,
      XbarDatDepth : 8,
      XbarSnpDepth : 4
  };

  // Formal and small simulation build
  localparam cfg_t CrwCfgSmall = '{
      NumCores     : 16,
      NumIo        : 2,
      NumSlices    : 8,
      LlcSets      : 16,
      LlcWays      : 4,
      SfSets       : 16,
      SfWays       : 4,
      TrkWb        : 2,
      TrkVic       : 1,
      TrkIo        : 4,
      TrkGen       : 4,
      AckWait      : 2,
      MemRd        : 4,
      MemWr        : 2,
      NumParts     : 8,
      SnpTimeout   : 64,
      XbarReqDepth : 2,
      XbarRspDepth : 2,
      XbarDatDepth : 4,
      XbarSnpDepth : 2
  };

  // Slice proofs
  localparam cfg_t CrwCfgFormal = '{
      NumCores     : 4,
      NumIo        : 2,
      NumSlices    : 8,
      LlcSets      : 8,
      LlcWays      : 2,
      SfSets       : 8,
      SfWays       : 1,
      TrkWb        : 1,
      TrkVic       : 1,
      TrkIo        : 2,
      TrkGen       : 2,
      AckWait      : 1,
      MemRd        : 2,
      MemWr        : 1,
      NumParts     : 8,
      SnpTimeout   : 64,
      XbarReqDepth : 2,
      XbarRspDepth : 2,
      XbarDatDepth : 2,
      XbarSnpDepth : 2
  };

  // Layout build of one slice
  localparam cfg_t CrwCfgLayout = '{
      NumCores     : 16,
      NumIo        : 2,
      NumSlices    : 8,
      LlcSets      : 256,
      LlcWays      : 16,
      SfSets       : 256,
      SfWays       : 16,
      TrkWb        : 8,
      TrkVic       : 4,
      TrkIo        : 4,
      TrkGen       : 32,
      AckWait      : 8,
      MemRd        : 32,
      MemWr        : 16,
      NumParts     : 8,
      SnpTimeout   : 4096,
      XbarReqDepth : 4,
      XbarRspDepth : 4,
      XbarDatDepth : 8,
      XbarSnpDepth : 4
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  localparam int unsigned AddrWidth     = 48;
  localparam int unsigned LineBytes     = 64;
  localparam int unsigned LineOffWidth  = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffWidth;
  localparam int unsigned BeatWidth     = 256;
  localparam int unsigned BeatBytes     = BeatWidth / 8;
  localparam int unsigned LineWidth     = 2 * BeatWidth;
  localparam int unsigned BeatsPerLine  = 2;
  localparam int unsigned WordWidth     = 64;
  localparam int unsigned WordsPerLine  = LineWidth / WordWidth;

  localparam int unsigned MaxCores      = 16;
  localparam int unsigned MaxIo         = 2;
  localparam int unsigned MaxPorts      = MaxCores + MaxIo;
  localparam int unsigned MaxSlices     = 8;
  localparam int unsigned NodeIdWidth   = 5;
  localparam int unsigned TxnIdWidth    = 8;
  localparam int unsigned DbidWidth     = 6;
  localparam int unsigned PartIdWidth   = 3;
  localparam int unsigned MaxLlcSetW    = 11;
  localparam int unsigned MaxLlcWayW    = 4;
  localparam int unsigned MaxLlcWays    = 16;
  localparam int unsigned MaxSfSetW     = 12;
  localparam int unsigned MaxSfWayW     = 4;

  // Node identifiers: cores 0..15, I/O bridges 16..17, slices 24..31
  localparam int unsigned NodeIoBase    = 16;
  localparam int unsigned NodeSliceBase = 24;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [NodeIdWidth-1:0] node_id_t;
  typedef logic [TxnIdWidth-1:0] txn_id_t;
  typedef logic [DbidWidth-1:0] dbid_t;
  typedef logic [PartIdWidth-1:0] part_id_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0] beat_be_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [2*BeatBytes-1:0] line_be_t;
  typedef logic [MaxCores-1:0] core_vec_t;
  typedef logic [MaxPorts-1:0] port_vec_t;
  typedef logic [MaxLlcSetW-1:0] llc_set_t;
  typedef logic [MaxLlcWayW-1:0] llc_way_t;
  typedef logic [MaxLlcWays-1:0] llc_way_vec_t;
  typedef logic [MaxSfSetW-1:0] sf_set_t;
  typedef logic [MaxSfWayW-1:0] sf_way_t;

  // ===========================================================================
  // Address mapping
  // ===========================================================================

  localparam int unsigned SliceIdWidth = 3;
  localparam int unsigned HashFields   = 14;

  // XOR fold of the fourteen 3-bit fields of addr[47:6]
  function automatic logic [SliceIdWidth-1:0] slice_hash(addr_t addr);
    logic [SliceIdWidth-1:0] fold;
    fold = '0;
    for (int field = 0; field < HashFields; field++) begin
      fold ^= addr[LineOffWidth+SliceIdWidth*field+:SliceIdWidth];
    end
    return fold;
  endfunction

  function automatic llc_set_t llc_set_of(addr_t addr);
    return addr[LineOffWidth+:MaxLlcSetW];
  endfunction

  function automatic sf_set_t sf_set_of(addr_t addr);
    return addr[LineOffWidth+:MaxSfSetW];
  endfunction

  function automatic node_id_t slice_node(logic [SliceIdWidth-1:0] slice);
    return node_id_t'(NodeSliceBase) + node_id_t'(slice);
  endfunction

  // ===========================================================================
  // Protocol enumerations
  // ===========================================================================

  typedef enum logic [3:0] {
    ReqReadShared      = 4'd0,
    ReqReadUnique      = 4'd1,
    ReqCleanUnique     = 4'd2,
    ReqWriteBack       = 4'd3,
    ReqEvictClean      = 4'd4,
    ReqAtomic          = 4'd5,
    ReqReadOnce        = 4'd6,
    ReqWriteUniqueFull = 4'd7,
    ReqWriteUniquePtl  = 4'd8
  } req_op_e;

  typedef enum logic [2:0] {
    SnpShared      = 3'd0,
    SnpUnique      = 3'd1,
    SnpOnce        = 3'd2,
    SnpInvalidate  = 3'd3,
    SnpMakeInvalid = 3'd4,
    SnpClean       = 3'd5
  } snp_op_e;

  typedef enum logic [2:0] {
    RspComp    = 3'd0,
    RspDbid    = 3'd1,
    RspRetry   = 3'd2,
    RspGrant   = 3'd3,
    RspSnpResp = 3'd4,
    RspCompAck = 3'd5
  } rsp_op_e;

  typedef enum logic [1:0] {
    DatCompData    = 2'd0,
    DatWriteData   = 2'd1,
    DatSnpRespData = 2'd2
  } dat_op_e;

  // MOESI state of a private cache line
  typedef enum logic [2:0] {
    StI = 3'd0,
    StS = 3'd1,
    StE = 3'd2,
    StO = 3'd3,
    StM = 3'd4
  } moesi_e;

  typedef enum logic [3:0] {
    AtomAdd  = 4'd0,
    AtomAnd  = 4'd1,
    AtomOr   = 4'd2,
    AtomXor  = 4'd3,
    AtomSwap = 4'd4,
    AtomCas  = 4'd5,
    AtomSmin = 4'd6,
    AtomSmax = 4'd7,
    AtomUmin = 4'd8,
    AtomUmax = 4'd9
  } atom_op_e;

  typedef enum logic [1:0] {
    RespOk     = 2'd0,
    RespErr    = 2'd1,
    RespPoison = 2'd2
  } resp_err_e;

  // Tracker pools, and the pools that Retry and Grant name
  typedef enum logic [1:0] {
    PoolGen = 2'd0,
    PoolWb  = 2'd1,
    PoolVic = 2'd2,
    PoolIo  = 2'd3
  } pool_e;

  localparam int unsigned NumRetryPools = 2;
  // Spare reservations given back per pool and cycle
  localparam int unsigned UnreserveMax = 4;
  localparam int unsigned UnreserveWidth = $clog2(UnreserveMax + 1);
  typedef logic [UnreserveWidth-1:0] unreserve_t;

  // ===========================================================================
  // Flits
  // ===========================================================================

  typedef struct packed {
    req_op_e  op;
    node_id_t src;
    txn_id_t  txn;
    addr_t    addr;
    logic     granted;
    part_id_t part;
    atom_op_e atom_op;
    logic     atom_dw;
  } req_flit_t;

  // One bit per tracker index that a DBID can name
  typedef logic [(1<<DbidWidth)-1:0] dbid_vec_t;

  function automatic dbid_vec_t dbid_onehot(dbid_t idx);
    dbid_vec_t vec;
    for (int i = 0; i < $bits(dbid_vec_t); i++) begin
      vec[i] = (idx == dbid_t'(i));
    end
    return vec;
  endfunction

  // Bit i is the OR of the bits below i, a prefix OR in log2 levels. Narrower
  // vectors are zero-extended, which leaves their bits unchanged.
  function automatic dbid_vec_t or_below(dbid_vec_t vec);
    dbid_vec_t below;
    below = vec << 1;
    for (int shift = 1; shift < $bits(dbid_vec_t); shift = shift << 1) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  // LLC set against the two busy sets that the pipe publishes
  function automatic logic hits_busy(llc_set_t set, logic [1:0] valid, llc_set_t busy0,
                                     llc_set_t busy1);
    return (valid[0] && (set == busy0)) || (valid[1] && (set == busy1));
  endfunction

  // Atomic operand address aligned to its width
  function automatic logic atom_aligned(req_flit_t req);
    return req.atom_dw ? (req.addr[2:0] == 3'd0) : (req.addr[1:0] == 2'd0);
  endfunction

  function automatic logic atom_op_known(req_flit_t req);
    return req.atom_op <= AtomUmax;
  endfunction

  // Atomic that is performed, rather than answered with an error Comp
  function automatic logic atom_ok(req_flit_t req);
    return (req.op == ReqAtomic) && atom_aligned(req) && atom_op_known(req);
  endfunction

  // Requests that gain the line for the home and write it
  function automatic logic home_write_op(req_flit_t req);
    return atom_ok(req) || (req.op == ReqWriteUniqueFull) || (req.op == ReqWriteUniquePtl);
  endfunction

  // Requests whose old line is merged with their WriteData
  function automatic logic merge_op(req_flit_t req);
    return atom_ok(req) || (req.op == ReqWriteUniquePtl);
  endfunction

  typedef struct packed {
    snp_op_e  op;
    node_id_t src;
    dbid_t    htid;
    addr_t    addr;
    logic     copy;
    logic     fwd;
    node_id_t fwd_tgt;
    txn_id_t  fwd_txn;
  } snp_flit_t;

  typedef struct packed {
    rsp_op_e   op;
    node_id_t  src;
    node_id_t  tgt;
    txn_id_t   txn;
    dbid_t     dbid;
    moesi_e    state;
    logic      fwded;
    logic      copy;
    pool_e     pool;
    resp_err_e err;
  } rsp_flit_t;

  typedef struct packed {
    dat_op_e   op;
    node_id_t  src;
    node_id_t  tgt;
    txn_id_t   txn;
    dbid_t     dbid;
    moesi_e    state;
    logic      beat;
    logic      last;
    logic      poison;
    logic      cancel;
    resp_err_e err;
    beat_be_t  be;
    beat_t     data;
  } dat_flit_t;

  // Snoop on a slice link, with its multicast target vector
  typedef struct packed {
    core_vec_t targets;
    snp_flit_t flit;
  } snp_link_t;

  // ===========================================================================
  // Ports
  // ===========================================================================

  // Requester (core or I/O bridge) to home node
  typedef struct packed {
    logic      req_valid;
    req_flit_t req;
    logic      rsp_valid;
    rsp_flit_t rsp;
    logic      dat_valid;
    dat_flit_t dat;
    logic      snp_credit;
    logic      rsp_credit;
    logic      dat_credit;
  } port_in_t;

  // Home node to requester
  typedef struct packed {
    logic      snp_valid;
    snp_flit_t snp;
    logic      rsp_valid;
    rsp_flit_t rsp;
    logic      dat_valid;
    dat_flit_t dat;
    logic      req_credit;
    logic      rsp_credit;
    logic      dat_credit;
    logic      fwd_credit;
  } port_out_t;

  // Retry manager report of a rejected request
  typedef struct packed {
    node_id_t src;
    txn_id_t  txn;
    pool_e    pool;
  } retry_rej_t;

  // Crossbar to slice
  typedef struct packed {
    logic                     req_valid;
    req_flit_t                req;
    logic                     rsp_valid;
    rsp_flit_t                rsp;
    logic                     dat_valid;
    dat_flit_t                dat;
    logic                     snp_credit;
    port_vec_t                rsp_credit;
    port_vec_t                dat_credit;
    logic [NumRetryPools-1:0] grant_pend;
    unreserve_t [NumRetryPools-1:0] unreserve;
  } slice_in_t;

  // Slice to crossbar
  typedef struct packed {
    logic                     snp_valid;
    snp_link_t                snp;
    logic                     rsp_valid;
    rsp_flit_t                rsp;
    logic                     dat_valid;
    dat_flit_t                dat;
    logic                     req_credit;
    logic                     rsp_credit;
    logic                     dat_credit;
    logic                     rej_valid;
    retry_rej_t               rej;
    logic [NumRetryPools-1:0] reserve;
    core_vec_t [NumRetryPools-1:0] share_held;
    logic                     init_done;
  } slice_out_t;

  // ===========================================================================
  // AXI4 and APB4
  // ===========================================================================

  localparam int unsigned AxiIdWidth   = 6;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiUserWidth = 1;

  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
    logic [AxiUserWidth-1:0] user;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e               resp;
    logic                    last;
    logic [AxiUserWidth-1:0] user;
  } axi_r_t;

  // Manager to subordinate
  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  // Subordinate to manager
  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbAddrWidth-1:0]   paddr;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0]                pprot;
  } apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } apb_rsp_t;

  // ===========================================================================
  // Error events
  // ===========================================================================

  typedef enum logic [2:0] {
    ErrSrcTag  = 3'd0,
    ErrSrcSf   = 3'd1,
    ErrSrcDat  = 3'd2,
    ErrSrcMem  = 3'd3,
    ErrSrcSnp  = 3'd4,
    ErrSrcProt = 3'd5
  } err_src_e;

  typedef enum logic [1:0] {
    SevCorrected   = 2'd0,
    SevContained   = 2'd1,
    SevUncontained = 2'd2
  } err_sev_e;

  // Wide enough for a filter set, and LLC sets use its low bits
  typedef logic [MaxSfSetW-1:0] err_set_t;

  typedef struct packed {
    err_src_e   src;
    err_sev_e   sev;
    logic       addr_valid;
    addr_t      addr;
    err_set_t   set;
    llc_way_t   way;
    logic [7:0] syndrome;
  } err_evt_t;

  localparam int unsigned NumErrSrc = 6;

  // One event lane per source, and two more for the protocol source, whose REQ, RSP and DAT
  // channels can each report an error in one cycle
  localparam int unsigned ErrLaneProtRsp = NumErrSrc;
  localparam int unsigned ErrLaneProtDat = NumErrSrc + 1;
  localparam int unsigned NumErrLanes = NumErrSrc + 2;

  function automatic err_src_e err_lane_src(int unsigned lane);
    return (lane >= NumErrSrc) ? ErrSrcProt : err_src_e'(lane);
  endfunction

  // Errors that found their source's error queue full, counted past the queue.
  // A tag pass holds at most three errors in each of 16 ways.
  localparam int unsigned ErrLostWidth = 6;

  typedef logic [ErrLostWidth-1:0] err_lost_count_t;

  typedef struct packed {
    err_lost_count_t ce;
    err_lost_count_t ue;
    logic            contained;
    logic            uncontained;
  } err_lost_t;

  // ===========================================================================
  // Partition configuration
  // ===========================================================================

  typedef enum logic [1:0] {
    AllocNone  = 2'd0,
    AllocFill  = 2'd1,
    AllocEvict = 2'd2,
    AllocBoth  = 2'd3
  } alloc_pol_e;

  localparam int unsigned NumPartsMax = 8;

  typedef struct packed {
    llc_way_vec_t way_mask;
    alloc_pol_e   alloc;
  } part_cfg_t;

  localparam part_cfg_t PartCfgReset = '{way_mask: '1, alloc: AllocBoth};

  // ===========================================================================
  // Register block and slices
  // ===========================================================================

  typedef enum logic [3:0] {
    MntNone           = 4'd0,
    MntCleanRange     = 4'd1,
    MntInvRange       = 4'd2,
    MntCleanInvRange  = 4'd3,
    MntCleanSetWay    = 4'd4,
    MntInvSetWay      = 4'd5,
    MntCleanInvSetWay = 4'd6,
    MntFlush          = 4'd7
  } mnt_op_e;

  localparam int unsigned ScrubIntervalWidth = 24;

  // Register block to every slice
  typedef struct packed {
    core_vec_t                     snp_disabled;
    logic                          scrub_enable;
    logic [ScrubIntervalWidth-1:0] scrub_interval;
    logic                          mnt_start;
    mnt_op_e                       mnt_op;
    line_addr_t                    mnt_first;
    line_addr_t                    mnt_last;
    logic [SliceIdWidth-1:0]       mnt_slice;
    llc_set_t                      mnt_set;
    llc_way_t                      mnt_way;
  } ras_ctl_t;

  // Slice to register block
  typedef struct packed {
    core_vec_t snp_disable_set;
    logic      mnt_busy;
    logic      mnt_done;
    logic      init_done;
  } slice_sts_t;

  // LLC tag update decided in P4 and applied by the P5 row write
  typedef enum logic [2:0] {
    TagNone           = 3'd0,
    TagTouch          = 3'd1,
    TagInstall        = 3'd2,
    TagSetDirty       = 3'd3,
    TagClean          = 3'd4,
    TagInvalidate     = 3'd5,
    TagClearHint      = 3'd6,
    TagSetDirtyNoHint = 3'd7
  } tag_upd_op_e;

  typedef struct packed {
    tag_upd_op_e op;
    llc_way_t    way;
    logic        dirty;
    logic        hint;
  } tag_upd_t;

  // CompData egress lines per slice. A read holds its line from P0 to its last
  // beat, about ten cycles, so hits alone need five; the sixth serves fills.
  localparam int unsigned EgrLines = 6;

  // Egress line: one CompData of one or two beats
  typedef struct packed {
    dat_flit_t hdr;
    logic      one_beat;
    logic      poison_lo;
    logic      poison_hi;
    line_t     data;
  } egr_line_t;

  // ===========================================================================
  // Slice internal: tracker and home pipeline
  // ===========================================================================

  // Snoop filter owner field
  typedef enum logic [1:0] {
    SfOwnNone    = 2'd0,
    SfOwnUnique  = 2'd1,
    SfOwnOwned   = 2'd2,
    SfOwnUnknown = 2'd3
  } sf_own_e;

  localparam int unsigned CoreIdxWidth = 4;

  typedef logic [CoreIdxWidth-1:0] core_idx_t;

  typedef struct packed {
    core_vec_t presence;
    sf_own_e   own;
    core_idx_t owner;
  } sf_state_t;

  // Filter update decided in P4 and applied by the P5 row write. SfSelNew
  // takes the lowest invalid way, or the fewest-sharers victim of a full set.
  typedef enum logic [1:0] {
    SfNone  = 2'd0,
    SfWrite = 2'd1,
    SfClear = 2'd2
  } sf_upd_op_e;

  typedef enum logic [0:0] {
    SfSelHit = 1'b0,
    SfSelNew = 1'b1
  } sf_sel_e;

  typedef struct packed {
    sf_upd_op_e op;
    sf_sel_e    sel;
    sf_state_t  state;
  } sf_upd_t;

  // Work of a victim-pool tracker. A plain back-invalidation is MntPassNone.
  // Range lines and flush victims are ordered in their line like victims;
  // the others act on a set or way and have no place in a line order.
  typedef enum logic [3:0] {
    MntPassNone        = 4'd0,
    MntPassClean       = 4'd1,
    MntPassInv         = 4'd2,
    MntPassCleanInv    = 4'd3,
    MntPassWayClean    = 4'd4,
    MntPassWayInv      = 4'd5,
    MntPassWayCleanInv = 4'd6,
    MntPassSfWalk      = 4'd7,
    MntPassLlcWalk     = 4'd8,
    MntPassFlushVic    = 4'd9,
    MntPassScrub       = 4'd10
  } mnt_pass_e;

  // Victim-pool tracker requested by the maintenance unit. A set/way, walk
  // or scrub pass carries its set in the set bits of the address.
  typedef struct packed {
    mnt_pass_e kind;
    addr_t     addr;
    llc_way_t  way;
  } mnt_req_t;

  // Passes of one transaction: the filter pass, the placement of data held in
  // the tracker's ingress line, and the read served after snoops
  typedef enum logic [1:0] {
    PhDecide = 2'd0,
    PhPlace  = 2'd1,
    PhRead   = 2'd2
  } pass_phase_e;

  // Snoop decided in P4, sent by the snoop engine
  typedef struct packed {
    snp_op_e   op;
    core_vec_t targets;
    logic      copy;
    logic      fwd;
    node_id_t  fwd_tgt;
    txn_id_t   fwd_txn;
    logic      owner_valid;
    core_idx_t owner;
    logic      unknown;
  } snp_req_t;

  // Pass offered by the tracker to P0
  typedef struct packed {
    dbid_t       trk;
    req_flit_t   req;
    logic        spec;
    logic        replay;
    logic        wdata_valid;
    logic        wdata_cancel;
    pass_phase_e phase;
    logic        victim;
    logic        as_read;
    moesi_e      grant;
    logic        poison;
    logic        src_gone;
    core_vec_t   targets;
    sf_own_e     vic_own;
    core_idx_t   vic_owner;
    mnt_pass_e   mnt;
    llc_way_t    mnt_way;
  } pass_req_t;

  // Kinds of a pass, decoded at P0. The tracker decodes the same kinds to
  // check that a pass fits the pipe's published resources before it offers it.
  typedef struct packed {
    logic read;
    logic place;
    logic evict;
    logic victim;
    logic other;
    logic own;
    logic fetch;
    logic fetch_buf;
    logic atom_dlv;
    logic egr;
    logic rsp;
  } pass_kind_t;

  function automatic pass_kind_t pass_kind_of(pass_req_t pass);
    pass_kind_t kind;
    logic       read_op;
    logic       decide;
    read_op = (pass.req.op == ReqReadShared) || (pass.req.op == ReqReadUnique) ||
              (pass.req.op == ReqCleanUnique) || (pass.req.op == ReqReadOnce);
    decide = (pass.phase == PhDecide);

    // A placement pass writes data held in the tracker's ingress line, the
    // WriteBack's own pass included. The read pass of an atomic or a partial
    // write fetches its old line, or takes snooped data from the ingress line.
    kind.fetch = !pass.victim && merge_op(pass.req) && (pass.phase == PhRead);
    kind.fetch_buf = kind.fetch && pass.wdata_valid && !pass.wdata_cancel;
    kind.read = !pass.victim && ((read_op && (decide || (pass.phase == PhRead))) ||
                                 (kind.fetch && !kind.fetch_buf));
    kind.place = (pass.phase == PhPlace) ||
                 (!pass.victim && decide && (pass.req.op == ReqWriteBack));
    kind.evict = !pass.victim && decide && (pass.req.op == ReqEvictClean);
    kind.victim = pass.victim && decide;
    kind.own = !pass.victim && decide && home_write_op(pass.req);
    kind.other = !pass.victim && decide && !read_op && (pass.req.op != ReqWriteBack) &&
                 (pass.req.op != ReqEvictClean) && !home_write_op(pass.req);

    // The placement pass of an atomic sends its CompData in P8, the slot that
    // a hit of the same pass would use, so it takes an egress line like a read.
    // A disabled requester gets none.
    kind.atom_dlv = !pass.victim && (pass.phase == PhPlace) && (pass.req.op == ReqAtomic) &&
        !pass.src_gone;
    kind.egr = kind.read || kind.atom_dlv;
    kind.rsp = kind.evict || kind.other;
    return kind;
  endfunction

  // A pass fits the pipe when it finds the egress line or response slot it takes
  function automatic logic pass_fits(pass_req_t pass, logic egr_ok, logic rsp_ok);
    pass_kind_t kind;
    kind = pass_kind_of(pass);
    return (!kind.egr || egr_ok) && (!kind.rsp || rsp_ok);
  endfunction

  // A link port that holds count entries takes need more when they fit in its
  // own part, or fit under its cap and shared_ok says the shared part takes
  // what goes past the own part
  function automatic logic link_entries_fit(int unsigned count, int unsigned need,
                                            int unsigned own, int unsigned cap, logic shared_ok);
    return (count + need <= own) || ((count + need <= cap) && shared_ok);
  endfunction

  typedef enum logic [1:0] {
    PassDone   = 2'd0,
    PassAbort  = 2'd1,
    PassKilled = 2'd2
  } pass_status_e;

  // Outcome of a pass, registered out of P4
  typedef struct packed {
    dbid_t        trk;
    pass_status_e status;
    logic         exp_dlv;
    logic         exp_fill;
    logic         exp_wdata;
    logic         exp_ack;
    logic         lock;
    llc_set_t     lock_set;
    llc_way_t     lock_way;
    logic         exp_snp;
    logic         place_wdata;
    logic         comp;
    logic         as_read;
    moesi_e       grant;
    logic         vic_alloc;
    dbid_t        vic_trk;
    logic         mnt_more;
  } pass_res_t;

  // Data array access, one per cycle
  typedef enum logic [1:0] {
    DatUseHit     = 2'd0,
    DatUseVictim  = 2'd1,
    DatUseWrite   = 2'd2,
    DatUseCorrect = 2'd3
  } dat_use_e;

  typedef struct packed {
    logic       write;
    llc_set_t   set;
    llc_way_t   way;
    dbid_t      trk;
    dat_use_e   use_kind;
    line_addr_t line;
    logic       poison;
    line_t      data;
  } dat_acc_t;

  typedef struct packed {
    llc_set_t set;
    llc_way_t way;
    dbid_t    trk;
    dat_use_e use_kind;
    logic     poison;
    logic     ce;
    logic     ue;
    line_t    data;
  } dat_rd_t;

endpackage
