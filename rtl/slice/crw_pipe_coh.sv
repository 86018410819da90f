// =============================================================================
// crw_pipe_coh.sv : Coherence decision from the filter entry
// =============================================================================

module crw_pipe_coh
  import crw_pkg::*;
(
    // pass in P3
    input  logic      decide_i,
    input  req_op_e   op_i,
    input  node_id_t  src_i,
    input  txn_id_t   txn_i,
    input  logic      alloc_fill_i,
    input  logic      victim_i,
    input  core_vec_t vic_targets_i,
    input  sf_own_e   vic_own_i,
    input  core_idx_t vic_owner_i,
    // filter entry of the line
    input  logic      sf_hit_i,
    input  sf_state_t sf_state_i,
    input  logic      sf_unknown_i,
    input  logic      sf_full_i,
    // decision
    output logic      read_now_o,
    output logic      upgrade_now_o,
    output logic      as_read_o,
    output moesi_e    grant_o,
    output logic      snp_valid_o,
    output snp_req_t  snp_o,
    output logic      upd_valid_o,
    output sf_upd_t   upd_o,
    output logic      need_victim_o,
    output logic      keep_hint_o,
    output logic      evict_ok_o
);

  logic      kind_rs;
  logic      kind_ru;
  logic      kind_cu;
  logic      kind_out;
  core_idx_t req_core;
  core_vec_t req_bit;
  core_vec_t present;
  core_vec_t others;
  core_vec_t owner_bit;
  logic      owner_other;
  logic      owner_self;
  logic      upgrade;
  logic      unique_read;
  sf_state_t after_out;

  assign kind_rs = decide_i && !victim_i && (op_i == ReqReadShared);
  assign kind_cu = decide_i && !victim_i && (op_i == ReqCleanUnique);
  assign kind_out = decide_i && !victim_i && ((op_i == ReqWriteBack) || (op_i == ReqEvictClean));

  assign req_core = core_idx_t'(src_i);
  assign req_bit = core_vec_t'(1) << req_core;
  assign present = sf_hit_i ? sf_state_i.presence : '0;
  assign others = present & ~req_bit;
  assign owner_bit = core_vec_t'(1) << sf_state_i.owner;

  // An owner recorded as the requester itself dropped a clean line
  assign owner_other = sf_hit_i && !sf_unknown_i &&
                       ((sf_state_i.own == SfOwnUnique) || (sf_state_i.own == SfOwnOwned)) &&
                       (sf_state_i.owner != req_core);
  assign owner_self  = sf_hit_i && !sf_unknown_i &&
                       ((sf_state_i.own == SfOwnUnique) || (sf_state_i.own == SfOwnOwned)) &&
                       (sf_state_i.owner == req_core);

  // CleanUnique from a present core with a trusted entry is an upgrade
  assign upgrade = kind_cu && sf_hit_i && !sf_unknown_i && present[req_core];
  assign kind_ru = decide_i && !victim_i && ((op_i == ReqReadUnique) || (kind_cu && !upgrade));
  assign unique_read = kind_ru || upgrade;
  assign as_read_o = kind_cu && !upgrade;

  // ===========================================================================
  // Snoop
  // ===========================================================================

  always_comb begin
    snp_valid_o = 1'b0;
    snp_o = '{
        op: SnpInvalidate,
        targets: '0,
        copy: 1'b0,
        fwd: 1'b0,
        fwd_tgt: src_i,
        fwd_txn: txn_i,
        owner_valid: owner_other,
        owner: sf_state_i.owner,
        unknown: sf_unknown_i
    };
    grant_o = StE;
    // Back-invalidation. Only the owner of the evicted entry can hold dirty
    // data, so only a silent owner, or any silent core of a safe-form entry,
    // poisons the line.
    if (victim_i && decide_i) begin
      snp_valid_o       = 1'b1;
      snp_o.targets     = vic_targets_i;
      snp_o.owner_valid = (vic_own_i == SfOwnUnique) || (vic_own_i == SfOwnOwned);
      snp_o.owner       = vic_owner_i;
      snp_o.unknown     = (vic_own_i == SfOwnUnknown);
    end else if (kind_rs) begin
      // A safe-form entry is made exact by invalidating every other core,
      // because the copies that SnpShared leaves are unknown to the pass
      if (sf_unknown_i) begin
        snp_valid_o   = 1'b1;
        snp_o.targets = ~req_bit;
      end else if (owner_other) begin
        snp_valid_o   = 1'b1;
        snp_o.op      = SnpShared;
        snp_o.targets = owner_bit;
        snp_o.copy    = alloc_fill_i;
        snp_o.fwd     = 1'b1;
        grant_o       = StS;
      end else if (others != '0) begin
        grant_o = StS;
      end
    end else if (kind_ru) begin
      if (sf_unknown_i) begin
        snp_valid_o   = 1'b1;
        snp_o.targets = ~req_bit;
      end else if (owner_other && (others == owner_bit)) begin
        snp_valid_o   = 1'b1;
        snp_o.op      = SnpUnique;
        snp_o.targets = owner_bit;
        snp_o.fwd     = 1'b1;
      end else if (others != '0) begin
        snp_valid_o   = 1'b1;
        snp_o.targets = others;
      end
    end else if (upgrade && (others != '0)) begin
      snp_valid_o   = 1'b1;
      snp_o.targets = others;
    end
  end

  assign read_now_o    = (kind_rs || kind_ru) && !snp_valid_o;
  assign upgrade_now_o = upgrade && !snp_valid_o;

  // ===========================================================================
  // Filter entry after the transaction
  // ===========================================================================

  // WriteBack and EvictClean remove the requester, and the last holder frees the entry
  always_comb begin
    after_out          = sf_state_i;
    after_out.presence = others;
    if (owner_self) begin
      after_out.own   = SfOwnNone;
      after_out.owner = '0;
    end
  end

  always_comb begin
    upd_valid_o = 1'b0;
    upd_o = '{op: SfWrite, sel: sf_hit_i ? SfSelHit : SfSelNew, state: '0};
    if (kind_rs) begin
      upd_valid_o = 1'b1;
      if (sf_unknown_i) begin
        upd_o.state = '{presence: req_bit, own: SfOwnUnique, owner: req_core};
      end else if (owner_other) begin
        upd_o.state = '{
            presence: present | req_bit,
            own: snp_o.copy ? SfOwnNone : SfOwnOwned,
            owner: snp_o.copy ? '0 : sf_state_i.owner
        };
      end else if (others != '0) begin
        upd_o.state = '{presence: others | req_bit, own: SfOwnNone, owner: '0};
      end else begin
        upd_o.state = '{presence: req_bit, own: SfOwnUnique, owner: req_core};
      end
    end else if (unique_read) begin
      upd_valid_o = 1'b1;
      upd_o.state = '{presence: req_bit, own: SfOwnUnique, owner: req_core};
    end else if (kind_out && sf_hit_i && !sf_unknown_i && present[req_core]) begin
      upd_valid_o = 1'b1;
      upd_o.sel   = SfSelHit;
      upd_o.state = after_out;
      if (others == '0) begin
        upd_o.op = SfClear;
      end
    end
  end

  assign need_victim_o = upd_valid_o && (upd_o.sel == SfSelNew) && sf_full_i;

  // The private-resident hint stays while any core remains present
  assign keep_hint_o   = !(victim_i && decide_i) &&
                         (!kind_out || sf_unknown_i || (others != '0));

  // EvictClean data is wanted only from a present core with no other owner
  assign evict_ok_o    = sf_hit_i && !sf_unknown_i && present[req_core] && !owner_other;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The module has no clock, so its invariants are immediate assertions. They
  // hold for every input, because a stage without a pass is decided as well.
  core_vec_t invalidated;
  core_vec_t written;
  core_vec_t released;

  assign invalidated = (snp_valid_o && (snp_o.op != SnpShared)) ? snp_o.targets : '0;
  assign written     = (upd_valid_o && (upd_o.op == SfWrite)) ? upd_o.state.presence : '0;
  assign released    = kind_out ? req_bit : '0;

  always_comb begin
    a_idle_without_decision :
    assert (decide_i || !(snp_valid_o || upd_valid_o || read_now_o || upgrade_now_o));
    a_requester_not_snooped : assert (victim_i || !snp_valid_o || !snp_o.targets[req_core]);
    a_forward_one_owner :
    assert (!(snp_valid_o && snp_o.fwd) || ($onehot(snp_o.targets) && (snp_o.fwd_tgt == src_i)));
    a_copy_on_shared : assert (!(snp_valid_o && snp_o.copy) || (snp_o.op == SnpShared));
    a_read_now_unsnooped : assert (!(read_now_o || upgrade_now_o) || !snp_valid_o);
    a_presence_kept :
    assert (!upd_valid_o || ((present & ~invalidated & ~released & ~written) == '0));
    a_reader_recorded :
    assert (!(upd_valid_o && (kind_rs || unique_read)) || upd_o.state.presence[req_core]);
    a_unique_alone :
    assert (!(upd_valid_o && (kind_rs || unique_read) && (grant_o == StE)) ||
            ((upd_o.state.presence == req_bit) && (upd_o.state.own == SfOwnUnique) &&
             (upd_o.state.owner == req_core)));
    a_victim_new_entry : assert (!need_victim_o || (upd_o.sel == SfSelNew));
  end

endmodule
