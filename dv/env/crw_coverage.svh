// =============================================================================
// crw_coverage.svh : Functional cover points of the test plan
// =============================================================================

// The covergroups are built only with CRW_COVERAGE defined, which the test
// builds of make test and make coverage set.
class crw_coverage;
  typedef enum int unsigned {
    HoldNone,
    HoldSharers,
    HoldOwner
  } others_e;

  typedef enum int unsigned {
    DataNone,
    DataHit,
    DataMiss,
    DataForward
  } source_e;

  typedef enum int unsigned {
    CrossNone,
    CrossBeforeDbid,
    CrossAfterDbid
  } crossing_e;

  typedef enum int unsigned {
    MntStarted,
    MntRefused,
    MntDone
  } mnt_event_e;

  // Memory reads per line, so that a completion can tell a hit from a miss
  longint unsigned       mem_reads      [line_addr_t];

  // ===========================================================================
  // Sampled values
  // ===========================================================================

  req_op_e               req_op;
  moesi_e                req_own;
  others_e               req_others;
  source_e               req_source;
  logic                  req_poison;

  snp_op_e               snp_op;
  moesi_e                snp_held;
  moesi_e                snp_after;
  bit                    snp_fwd;
  bit                    snp_copy;
  bit                    snp_data;
  crossing_e             snp_cross;

  rsp_op_e               flow_op;
  pool_e                 flow_pool;
  req_op_e               flow_req;
  int unsigned           flow_wait;

  atom_op_e              atom_op;
  logic                  atom_dw;
  bit                    atom_poison;
  bit                    atom_changed;

  err_src_e              err_src;
  err_sev_e              err_sev;
  bit                    err_addr_valid;
  bit                    err_overflow;

  mnt_op_e               mnt_op;
  mnt_event_e            mnt_event;

  bit                    axi_write;
  logic            [1:0] axi_burst;
  logic            [2:0] axi_size;
  int unsigned           axi_beats;
  bit                    axi_lock;
  bit                    axi_aligned;
  axi_resp_e             axi_resp;

`ifdef CRW_COVERAGE
  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_request;
    cp_op: coverpoint req_op {
      bins read_shared = {ReqReadShared};
      bins read_unique = {ReqReadUnique};
      bins clean_unique = {ReqCleanUnique};
      bins write_back = {ReqWriteBack};
      bins evict_clean = {ReqEvictClean};
      bins atomic = {ReqAtomic};
    }
    cp_own: coverpoint req_own {
      bins i = {StI};
      bins s = {StS};
      bins e = {StE};
      bins o = {StO};
      bins m = {StM};
    }
    cp_others: coverpoint req_others {
      bins none = {HoldNone};
      bins sharers = {HoldSharers};
      bins owner = {HoldOwner};
    }
    cp_source: coverpoint req_source {
      bins none = {DataNone};
      bins hit = {DataHit};
      bins miss = {DataMiss};
      bins forward = {DataForward};
    }
    cp_poison: coverpoint req_poison;
    x_op_others_source: cross cp_op, cp_others, cp_source;
    x_op_own: cross cp_op, cp_own;
  endgroup

  covergroup cg_snoop;
    cp_op: coverpoint snp_op {
      bins shared = {SnpShared};
      bins unique_ = {SnpUnique};
      bins once = {SnpOnce};
      bins invalidate = {SnpInvalidate};
      bins make_invalid = {SnpMakeInvalid};
      bins clean = {SnpClean};
    }
    cp_held: coverpoint snp_held {
      bins i = {StI};
      bins s = {StS};
      bins e = {StE};
      bins o = {StO};
      bins m = {StM};
    }
    cp_after: coverpoint snp_after {
      bins i = {StI};
      bins s = {StS};
      bins e = {StE};
      bins o = {StO};
      bins m = {StM};
    }
    cp_fwd: coverpoint snp_fwd;
    cp_copy: coverpoint snp_copy;
    cp_data: coverpoint snp_data;
    x_op_held: cross cp_op, cp_held;
    x_op_held_data: cross cp_op, cp_held, cp_data;
  endgroup

  // Rows of section 4.13: a snoop that finds the line in the writeback buffer
  covergroup cg_crossing;
    cp_op: coverpoint snp_op {
      bins shared = {SnpShared};
      bins unique_ = {SnpUnique};
      bins once = {SnpOnce};
      bins invalidate = {SnpInvalidate};
      bins make_invalid = {SnpMakeInvalid};
      bins clean = {SnpClean};
    }
    cp_cross: coverpoint snp_cross {
      bins before_dbid = {CrossBeforeDbid};
      bins after_dbid = {CrossAfterDbid};
    }
    cp_copy: coverpoint snp_copy;
    x_op_cross: cross cp_op, cp_cross;
    x_shared_copy: cross cp_op, cp_copy;
  endgroup

  covergroup cg_flow;
    cp_op: coverpoint flow_op {
      bins retry = {RspRetry};
      bins grant = {RspGrant};
    }
    cp_pool: coverpoint flow_pool {
      bins general = {PoolGen};
      bins writeback = {PoolWb};
    }
    cp_req: coverpoint flow_req {
      bins read_shared = {ReqReadShared};
      bins read_unique = {ReqReadUnique};
      bins clean_unique = {ReqCleanUnique};
      bins write_back = {ReqWriteBack};
      bins evict_clean = {ReqEvictClean};
      bins atomic = {ReqAtomic};
    }
    cp_wait: coverpoint flow_wait {
      bins first = {[0 : 1]};
      bins few = {[2 : 4]};
      bins many = {[5 : 16]};
      bins late = {[17 : $]};
    }
    x_op_pool: cross cp_op, cp_pool;
    x_op_req: cross cp_op, cp_req;
  endgroup

  covergroup cg_atomic;
    cp_op: coverpoint atom_op {
      bins add = {AtomAdd};
      bins and_ = {AtomAnd};
      bins or_ = {AtomOr};
      bins xor_ = {AtomXor};
      bins swap = {AtomSwap};
      bins cas = {AtomCas};
      bins smin = {AtomSmin};
      bins smax = {AtomSmax};
      bins umin = {AtomUmin};
      bins umax = {AtomUmax};
    }
    cp_dw: coverpoint atom_dw;
    cp_poison: coverpoint atom_poison;
    cp_changed: coverpoint atom_changed;
    cp_source: coverpoint req_source {
      bins hit = {DataHit};
      bins miss = {DataMiss};
    }
    x_op_dw: cross cp_op, cp_dw;
    x_op_changed: cross cp_op, cp_changed;
    x_op_source: cross cp_op, cp_source;
  endgroup

  covergroup cg_error;
    cp_src: coverpoint err_src {
      bins tag = {ErrSrcTag};
      bins filter = {ErrSrcSf};
      bins data = {ErrSrcDat};
      bins memory = {ErrSrcMem};
      bins snoop = {ErrSrcSnp};
      bins protocol = {ErrSrcProt};
    }
    cp_sev: coverpoint err_sev {
      bins corrected = {SevCorrected};
      bins contained = {SevContained};
      bins uncontained = {SevUncontained};
    }
    cp_addr_valid: coverpoint err_addr_valid;
    cp_overflow: coverpoint err_overflow;
    x_src_sev: cross cp_src, cp_sev;
  endgroup

  covergroup cg_mnt;
    cp_op: coverpoint mnt_op {
      bins clean_range = {MntCleanRange};
      bins inv_range = {MntInvRange};
      bins clean_inv_range = {MntCleanInvRange};
      bins clean_setway = {MntCleanSetWay};
      bins inv_setway = {MntInvSetWay};
      bins clean_inv_setway = {MntCleanInvSetWay};
      bins flush = {MntFlush};
    }
    cp_event: coverpoint mnt_event {
      bins started = {MntStarted};
      bins refused = {MntRefused};
      bins done = {MntDone};
    }
    x_op_event: cross cp_op, cp_event;
  endgroup

  covergroup cg_axi;
    cp_write: coverpoint axi_write;
    cp_burst: coverpoint axi_burst {
      bins fixed = {2'b00};
      bins incr = {2'b01};
      bins wrap = {2'b10};
      bins reserved = {2'b11};
    }
    cp_size: coverpoint axi_size {
      bins bytes_1 = {3'd0};
      bins bytes_2 = {3'd1};
      bins bytes_4 = {3'd2};
      bins bytes_8 = {3'd3};
      bins bytes_16 = {3'd4};
      bins bytes_32 = {3'd5};
      bins too_wide = {[3'd6 : 3'd7]};
    }
    cp_beats: coverpoint axi_beats {
      bins one = {1};
      bins two = {2};
      bins four = {[3 : 4]};
      bins up_to_16 = {[5 : 16]};
      bins up_to_255 = {[17 : 255]};
      bins full = {256};
    }
    cp_lock: coverpoint axi_lock;
    cp_aligned: coverpoint axi_aligned;
    x_burst_size: cross cp_write, cp_burst, cp_size;
    x_burst_beats: cross cp_write, cp_burst, cp_beats;
  endgroup

  covergroup cg_axi_resp;
    cp_write: coverpoint axi_write;
    cp_resp: coverpoint axi_resp {
      bins okay = {AxiRespOkay};
      bins slverr = {AxiRespSlvErr};
    }
    x_write_resp: cross cp_write, cp_resp;
  endgroup

  function new();
    cg_request  = new();
    cg_snoop    = new();
    cg_crossing = new();
    cg_flow     = new();
    cg_atomic   = new();
    cg_error    = new();
    cg_mnt      = new();
    cg_axi      = new();
    cg_axi_resp = new();
  endfunction
`else
  function new();
  endfunction
`endif

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function void note_mem_read(line_addr_t line);
    if (mem_reads.exists(line)) mem_reads[line]++;
    else mem_reads[line] = 1;
  endfunction

  function longint unsigned mem_reads_of(line_addr_t line);
    return mem_reads.exists(line) ? mem_reads[line] : 0;
  endfunction

  static function others_e others_of(core_vec_t held, int unsigned requester,
                                     crw_ref_model ref_model, line_addr_t line);
    others_e kind;
    kind = HoldNone;
    for (int core = 0; core < MaxCores; core++) begin
      if (core == requester || !held[core]) continue;
      if (crw_is_owner(ref_model.state_of(core, line))) return HoldOwner;
      kind = HoldSharers;
    end
    return kind;
  endfunction

  function void request(req_op_e op, moesi_e own, others_e others, source_e source, logic poison);
    req_op     = op;
    req_own    = own;
    req_others = others;
    req_source = source;
    req_poison = poison;
`ifdef CRW_COVERAGE
    cg_request.sample();
`endif
  endfunction

  function void snoop(snp_op_e op, moesi_e held, moesi_e after, bit fwd, bit copy, bit data,
                      crossing_e crossing);
    snp_op    = op;
    snp_held  = held;
    snp_after = after;
    snp_fwd   = fwd;
    snp_copy  = copy;
    snp_data  = data;
    snp_cross = crossing;
`ifdef CRW_COVERAGE
    cg_snoop.sample();
    if (crossing != CrossNone) cg_crossing.sample();
`endif
  endfunction

  function void flow (rsp_op_e op, pool_e pool, req_op_e req, int unsigned waited);
    flow_op   = op;
    flow_pool = pool;
    flow_req  = req;
    flow_wait = waited;
`ifdef CRW_COVERAGE
    cg_flow.sample();
`endif
  endfunction

  function void atomic(atom_op_e op, logic dw, bit poison, bit changed, source_e source);
    atom_op      = op;
    atom_dw      = dw;
    atom_poison  = poison;
    atom_changed = changed;
    req_source   = source;
`ifdef CRW_COVERAGE
    cg_atomic.sample();
`endif
  endfunction

  function void error_record(logic [31:0] status);
    if (!status[0]) return;
    err_src        = err_src_e'(status[6:4]);
    err_sev        = err_sev_e'(status[3:2]);
    err_overflow   = status[1];
    err_addr_valid = status[7];
`ifdef CRW_COVERAGE
    cg_error.sample();
`endif
  endfunction

  function void maintenance(mnt_op_e op, mnt_event_e kind);
    mnt_op    = op;
    mnt_event = kind;
`ifdef CRW_COVERAGE
    cg_mnt.sample();
`endif
  endfunction

  function void axi_burst_seen(bit write, axi_ax_t ax);
    axi_write   = write;
    axi_burst   = ax.burst;
    axi_size    = ax.size;
    axi_beats   = int'(ax.len) + 1;
    axi_lock    = ax.lock;
    axi_aligned = (ax.size > 3'd5) || (ax.addr % (longint'(1) << ax.size) == 0);
`ifdef CRW_COVERAGE
    cg_axi.sample();
`endif
  endfunction

  function void axi_response(bit write, axi_resp_e resp);
    axi_write = write;
    axi_resp  = resp;
`ifdef CRW_COVERAGE
    cg_axi_resp.sample();
`endif
  endfunction
endclass
