// =============================================================================
// crw_pipe_coh_io.sv : Coherence decision for I/O requests and atomics
// =============================================================================

module crw_pipe_coh_io
  import crw_pkg::*;
(
    // pass in P3
    input  logic      decide_i,
    input  req_op_e   op_i,
    input  logic      atom_ok_i,
    input  node_id_t  src_i,
    input  txn_id_t   txn_i,
    // filter entry of the line
    input  logic      sf_hit_i,
    input  sf_state_t sf_state_i,
    input  logic      sf_unknown_i,
    // decision
    output logic      sel_o,
    output logic      read_now_o,
    output logic      snp_valid_o,
    output snp_req_t  snp_o,
    output logic      upd_valid_o,
    output sf_upd_t   upd_o
);

  logic      kind_ro;
  logic      kind_write;
  logic      owner_known;
  core_vec_t owner_bit;
  core_vec_t holders;

  assign kind_ro = decide_i && (op_i == ReqReadOnce);
  assign kind_write = decide_i && (((op_i == ReqAtomic) && atom_ok_i) ||
                                   (op_i == ReqWriteUniqueFull) || (op_i == ReqWriteUniquePtl));
  assign sel_o = kind_ro || kind_write;

  assign owner_known = sf_hit_i && !sf_unknown_i &&
                       ((sf_state_i.own == SfOwnUnique) || (sf_state_i.own == SfOwnOwned));
  assign owner_bit = core_vec_t'(1) << sf_state_i.owner;

  // The bridges are never recorded, so every present core is a holder
  assign holders = sf_unknown_i ? '1 : (sf_hit_i ? sf_state_i.presence : '0);

  // ===========================================================================
  // Snoop
  // ===========================================================================

  always_comb begin
    snp_valid_o = 1'b0;
    snp_o = '{
        op: SnpInvalidate,
        targets: holders,
        copy: 1'b0,
        fwd: 1'b0,
        fwd_tgt: src_i,
        fwd_txn: txn_i,
        owner_valid: owner_known,
        owner: sf_state_i.owner,
        unknown: sf_unknown_i
    };
    if (kind_ro) begin
      // The safe form is made exact by invalidating every core, because the
      // copies that SnpClean would leave are unknown to the pass
      if (sf_hit_i && sf_unknown_i) begin
        snp_valid_o = 1'b1;
      end else if (owner_known) begin
        snp_valid_o   = 1'b1;
        snp_o.op      = SnpOnce;
        snp_o.targets = owner_bit;
        snp_o.fwd     = 1'b1;
      end
    end else if (kind_write && (holders != '0)) begin
      snp_valid_o = 1'b1;
      if (op_i == ReqWriteUniqueFull) begin
        snp_o.op = SnpMakeInvalid;
      end
    end
  end

  assign read_now_o = kind_ro && !snp_valid_o;

  // ===========================================================================
  // Filter entry after the transaction
  // ===========================================================================

  always_comb begin
    upd_valid_o = 1'b0;
    upd_o = '{op: SfClear, sel: SfSelHit, state: '0};
    if ((kind_ro && sf_hit_i && sf_unknown_i) || (kind_write && sf_hit_i)) begin
      upd_valid_o = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Immediate checks, because the module has no clock. Each holds for any input.
  always_comb begin
    a_one_kind : assert (!(kind_ro && kind_write));
    a_snoop_selected : assert (!snp_valid_o || sel_o);
    a_update_selected : assert (!upd_valid_o || sel_o);
    a_snoop_targets : assert (!snp_valid_o || (snp_o.targets != '0));
    a_read_now_unsnooped : assert (!read_now_o || (kind_ro && !snp_valid_o));
    a_once_to_owner :
    assert (!(snp_valid_o && (snp_o.op == SnpOnce)) ||
            (kind_ro && owner_known && snp_o.fwd && (snp_o.targets == owner_bit)));
    a_forward_once : assert (!(snp_valid_o && snp_o.fwd) || (snp_o.op == SnpOnce));
    a_write_snoops_holders : assert (!kind_write || (snp_valid_o == (holders != '0)));
    a_write_snoop_kind :
    assert (!(kind_write && snp_valid_o) ||
            ((snp_o.targets == holders) && !snp_o.fwd &&
             (snp_o.op == ((op_i == ReqWriteUniqueFull) ? SnpMakeInvalid : SnpInvalidate))));
    a_write_clears_entry : assert (!kind_write || (upd_valid_o == sf_hit_i));
    a_write_update_clear : assert (!(kind_write && upd_valid_o) || (upd_o.op == SfClear));
    a_unknown_read_all :
    assert (!(kind_ro && sf_hit_i && sf_unknown_i) ||
            (snp_valid_o && (snp_o.op == SnpInvalidate) && (snp_o.targets == '1) && !snp_o.fwd &&
             upd_valid_o && (upd_o.op == SfClear)));
    a_known_read_keeps_entry : assert (!(kind_ro && !(sf_hit_i && sf_unknown_i)) || !upd_valid_o);
  end

endmodule
