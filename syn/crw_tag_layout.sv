// =============================================================================
// crw_tag_layout.sv : LLC tag unit at layout array sizes
// =============================================================================

module crw_tag_layout
  import crw_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         init_valid_i,
    input  llc_set_t     init_set_i,
    input  logic         lkp_valid_i,
    input  addr_t        lkp_addr_i,
    input  part_id_t     lkp_part_i,
    input  part_cfg_t    part_cfg_i         [NumPartsMax],
    input  logic         lkp_way_valid_i,
    input  llc_way_t     lkp_way_i,
    input  logic         lkp_flush_i,
    input  llc_way_vec_t lk_mask_i,
    output logic         p3_hit_o,
    output llc_way_t     p3_hit_way_o,
    output logic         p3_hit_dirty_o,
    output logic         p3_hit_locked_o,
    output logic         p3_ue_o,
    output logic         p3_ue_dirty_o,
    output logic         p4_vic_valid_o,
    output llc_way_t     p4_vic_way_o,
    output logic         p4_vic_line_valid_o,
    output logic         p4_vic_dirty_o,
    output addr_t        p4_vic_addr_o,
    output logic         p4_more_o,
    input  logic         upd_valid_i,
    input  tag_upd_t     upd_i,
    output logic         err_valid_o,
    output err_evt_t     err_o,
    output err_lost_t    err_lost_o
);

  crw_tag #(
      .Cfg(CrwCfgLayout)
  ) u_tag (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid_i       (init_valid_i),
      .init_set_i         (init_set_i),
      .lkp_valid_i        (lkp_valid_i),
      .lkp_addr_i         (lkp_addr_i),
      .lkp_part_i         (lkp_part_i),
      .part_cfg_i         (part_cfg_i),
      .lkp_way_valid_i    (lkp_way_valid_i),
      .lkp_way_i          (lkp_way_i),
      .lkp_flush_i        (lkp_flush_i),
      .lk_mask_i          (lk_mask_i),
      .p3_hit_o           (p3_hit_o),
      .p3_hit_way_o       (p3_hit_way_o),
      .p3_hit_dirty_o     (p3_hit_dirty_o),
      .p3_hit_locked_o    (p3_hit_locked_o),
      .p3_ue_o            (p3_ue_o),
      .p3_ue_dirty_o      (p3_ue_dirty_o),
      .p4_vic_valid_o     (p4_vic_valid_o),
      .p4_vic_way_o       (p4_vic_way_o),
      .p4_vic_line_valid_o(p4_vic_line_valid_o),
      .p4_vic_dirty_o     (p4_vic_dirty_o),
      .p4_vic_addr_o      (p4_vic_addr_o),
      .p4_more_o          (p4_more_o),
      .upd_valid_i        (upd_valid_i),
      .upd_i              (upd_i),
      .err_valid_o        (err_valid_o),
      .err_o              (err_o),
      .err_lost_o         (err_lost_o)
  );

endmodule
