// =============================================================================
// crw_pipe_pkg.sv : Home pipeline pass state
// =============================================================================

package crw_pipe_pkg;

  import crw_pkg::*;

  typedef enum logic [1:0] {
    PlaceEvict   = 2'd0,
    PlaceCopy    = 2'd1,
    PlaceBackInv = 2'd2
  } place_e;

  // Pass state carried from P1 to P4
  typedef struct packed {
    logic        valid;
    dbid_t       trk;
    req_op_e     op;
    node_id_t    src;
    txn_id_t     txn;
    addr_t       addr;
    llc_set_t    set;
    sf_set_t     sf_set;
    part_id_t    part;
    logic        spec;
    logic        killed;
    pass_phase_e phase;
    logic        victim;
    logic        as_read;
    moesi_e      grant;
    logic        poison;
    core_vec_t   targets;
    sf_own_e     vic_own;
    core_idx_t   vic_owner;
    logic        kind_read;
    logic        kind_place;
    logic        kind_evict;
    logic        kind_victim;
    logic        kind_other;
    logic        kind_own;
    logic        kind_fetch;
    logic        fetch_buf;
    logic        atom_dlv;
    place_e      place;
    logic        cancel;
    logic        rsp_rsv;
    logic        hit;
    llc_way_t    hit_way;
    logic        hit_locked;
    logic        ue_dirty;
    logic        egr_kept;
    // coherence decision, registered out of P3
    logic        read_now;
    logic        upgrade_now;
    logic        as_read_dec;
    moesi_e      grant_dec;
    logic        snp_valid;
    snp_req_t    snp;
    logic        sf_upd_valid;
    sf_upd_t     sf_upd;
    logic        need_victim;
    logic        keep_hint;
    logic        evict_ok;
    logic        sf_ue;
    mnt_pass_e   mnt;
    logic        hit_dirty;
    logic        line_vic;
  } pass_t;

  // P5 work decided in P4
  typedef struct packed {
    logic       slot_a;
    logic       write;
    llc_set_t   set;
    llc_way_t   way;
    dbid_t      trk;
    dat_use_e   use_kind;
    line_addr_t rd_line;
    logic       mem_wr;
    addr_t      addr;
    logic       poison;
    logic       rsp;
    rsp_op_e    rsp_op;
    resp_err_e  rsp_err;
    node_id_t   src;
    txn_id_t    txn;
  } p5_t;

endpackage
