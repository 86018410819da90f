// =============================================================================
// crw_sf_layout.sv : Snoop filter unit at layout array sizes
// =============================================================================

module crw_sf_layout
  import crw_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    input  logic                         init_valid_i,
    input  sf_set_t                      init_set_i,
    input  logic                         lkp_valid_i,
    input  addr_t                        lkp_addr_i,
    input  logic                         lkp_walk_i,
    output logic                         p3_hit_o,
    output sf_state_t                    p3_state_o,
    output logic                         p3_unknown_o,
    output logic                         p3_ue_o,
    output logic                         p3_full_o,
    output logic                         p4_par_other_o,
    output logic                         p4_par_own_o,
    output logic                         p4_more_o,
    input  logic                         handoff_i,
    input  logic                         handoff_own_i,
    input  logic                         upd_valid_i,
    input  sf_upd_t                      upd_i,
    output logic                         p5_vic_valid_o,
    output addr_t                        p5_vic_addr_o,
    output core_vec_t                    p5_vic_targets_o,
    output sf_own_e                      p5_vic_own_o,
    output core_idx_t                    p5_vic_owner_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    output err_lost_t                    err_lost_o
);

  crw_sf #(
      .Cfg(CrwCfgLayout)
  ) u_sf (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .init_valid_i    (init_valid_i),
      .init_set_i      (init_set_i),
      .lkp_valid_i     (lkp_valid_i),
      .lkp_addr_i      (lkp_addr_i),
      .lkp_walk_i      (lkp_walk_i),
      .p3_hit_o        (p3_hit_o),
      .p3_state_o      (p3_state_o),
      .p3_unknown_o    (p3_unknown_o),
      .p3_ue_o         (p3_ue_o),
      .p3_full_o       (p3_full_o),
      .p4_par_other_o  (p4_par_other_o),
      .p4_par_own_o    (p4_par_own_o),
      .p4_more_o       (p4_more_o),
      .handoff_i       (handoff_i),
      .handoff_own_i   (handoff_own_i),
      .upd_valid_i     (upd_valid_i),
      .upd_i           (upd_i),
      .p5_vic_valid_o  (p5_vic_valid_o),
      .p5_vic_addr_o   (p5_vic_addr_o),
      .p5_vic_targets_o(p5_vic_targets_o),
      .p5_vic_own_o    (p5_vic_own_o),
      .p5_vic_owner_o  (p5_vic_owner_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_lost_o      (err_lost_o)
  );

endmodule
