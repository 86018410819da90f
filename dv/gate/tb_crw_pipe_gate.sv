// =============================================================================
// tb_crw_pipe_gate.sv : reset from X on the crw_pipe_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_pipe_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Passes = 4;
  localparam int WaitCycles = 32;
  localparam int DrainCycles = 16;

  localparam int NumParts = 8;
  localparam int Ways = 16;
  localparam int PartCfgWidth = Ways + 2;
  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int LineAddrWidth = 42;
  localparam int LlcSetWidth = 11;
  localparam int WayWidth = 4;
  localparam int DbidWidth = 6;
  localparam int Trackers = 64;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int ReqWidth = 74;
  localparam int PassWidth = 123;
  localparam int ResWidth = 43;
  localparam int TagUpdWidth = 9;
  localparam int SfStateWidth = 22;
  localparam int SfUpdWidth = 25;
  localparam int SnpReqWidth = 40;
  localparam int DatAccWidth = 579;
  localparam int DatRdWidth = 538;
  localparam int LineWidth = 512;
  localparam int LineBytes = 64;
  localparam int EgrLineWidth = 838;
  localparam int RspWidth = 36;
  localparam int AllocBoth = 3;
  localparam int EgrLines = 6;
  localparam int MemWrites = 16;

  localparam logic [3:0] ReqReadShared = 4'd0;

  // =========================================================================
  // Ports
  // =========================================================================

  reg clk;
  reg rst_n;
  reg [2:0] slice_id_i;
  reg init_done_i;
  reg [NumParts*PartCfgWidth-1:0] part_cfg_i;
  reg iss_valid_i;
  reg [PassWidth-1:0] iss_i;
  wire iss_ready_o;
  wire iss_egr_ok_o;
  wire iss_rsp_ok_o;
  wire [1:0] busy_valid_o;
  wire [2*LlcSetWidth-1:0] busy_set_o;
  reg kill_valid_i;
  reg [DbidWidth-1:0] kill_trk_i;
  wire [LlcSetWidth-1:0] lk_set_o;
  wire res_valid_o;
  wire [ResWidth-1:0] res_o;
  wire [1:0] unlock_valid_o;
  wire [2*DbidWidth-1:0] unlock_trk_o;
  wire tag_lkp_valid_o;
  wire [AddrWidth-1:0] tag_lkp_addr_o;
  wire [2:0] tag_lkp_part_o;
  wire tag_lkp_way_valid_o;
  wire [WayWidth-1:0] tag_lkp_way_o;
  wire tag_lkp_flush_o;
  reg tag_p3_hit_i;
  reg [WayWidth-1:0] tag_p3_hit_way_i;
  reg tag_p3_hit_dirty_i;
  reg tag_p3_hit_locked_i;
  reg tag_p3_ue_i;
  reg tag_p3_ue_dirty_i;
  reg tag_p4_vic_valid_i;
  reg [WayWidth-1:0] tag_p4_vic_way_i;
  reg tag_p4_vic_line_valid_i;
  reg tag_p4_vic_dirty_i;
  reg [AddrWidth-1:0] tag_p4_vic_addr_i;
  reg tag_p4_more_i;
  wire tag_upd_valid_o;
  wire [TagUpdWidth-1:0] tag_upd_o;
  reg sf_p3_hit_i;
  reg [SfStateWidth-1:0] sf_p3_state_i;
  reg sf_p3_unknown_i;
  reg sf_p3_ue_i;
  reg sf_p3_full_i;
  reg sf_p4_par_other_i;
  reg sf_p4_par_own_i;
  reg sf_p4_more_i;
  wire sf_lkp_walk_o;
  wire sf_handoff_o;
  wire sf_handoff_own_o;
  wire sf_upd_valid_o;
  wire [SfUpdWidth-1:0] sf_upd_o;
  reg vic_free_i;
  reg [Trackers-1:0] trk_free_i;
  reg hold_set_i;
  reg [DbidWidth-1:0] hold_trk_i;
  reg [DbidWidth-1:0] hold_dbid_i;
  reg [Trackers-1:0] trk_line_vic_i;
  reg [DbidWidth-1:0] vic_trk_i;
  reg snp_ok_i;
  wire snp_push_o;
  wire [DbidWidth-1:0] snp_push_trk_o;
  wire [AddrWidth-1:0] snp_push_addr_o;
  wire [SnpReqWidth-1:0] snp_push_req_o;
  wire dat_acc_valid_o;
  wire [DatAccWidth-1:0] dat_acc_o;
  reg dat_rd_valid_i;
  reg [DatRdWidth-1:0] dat_rd_i;
  reg dat_corr_req_i;
  wire dat_corr_gnt_o;
  reg dat_corr_done_i;
  reg [DbidWidth-1:0] dat_corr_done_trk_i;
  wire ibuf_rd_valid_o;
  wire [DbidWidth-1:0] ibuf_rd_idx_o;
  reg ibuf_rd_valid_i;
  reg [LineWidth-1:0] ibuf_rd_data_i;
  reg [LineBytes-1:0] ibuf_rd_be_i;
  reg ibuf_rd_poison_i;
  wire egr_push_o;
  wire [EgrLineWidth-1:0] egr_line_o;
  reg [3:0] egr_free_i;
  wire atom_dlv_o;
  wire [DbidWidth-1:0] atom_dlv_trk_o;
  reg [EgrLineWidth-1:0] atom_line_i;
  wire fetch_poison_o;
  wire mem_rd_valid_o;
  reg mem_rd_ready_i;
  wire [AddrWidth-1:0] mem_rd_addr_o;
  wire [DbidWidth-1:0] mem_rd_trk_o;
  reg mem_fill_valid_i;
  wire mem_fill_ready_o;
  reg [4:0] mem_fill_slot_i;
  reg [DbidWidth-1:0] mem_fill_trk_i;
  reg mem_fill_poison_i;
  reg mem_fill_direct_i;
  reg [LineWidth-1:0] mem_fill_line_i;
  wire rbuf_rd_valid_o;
  wire [4:0] rbuf_rd_slot_o;
  reg rbuf_rd_valid_i;
  reg [LineWidth-1:0] rbuf_rd_data_i;
  reg [1:0] rbuf_rd_poison_i;
  wire rbuf_free_o;
  wire [4:0] rbuf_free_slot_o;
  reg [4:0] mem_wr_avail_i;
  wire mem_wr_rsv_o;
  wire mem_wr_valid_o;
  wire [AddrWidth-1:0] mem_wr_addr_o;
  wire [LineWidth-1:0] mem_wr_data_o;
  wire mem_wr_poison_o;
  wire rsp_rsv_o;
  wire rsp_cancel_o;
  reg rsp_rsv_ok_i;
  wire rsp_valid_o;
  wire [RspWidth-1:0] rsp_o;

  crw_pipe_layout u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .slice_id_i(slice_id_i),
      .init_done_i(init_done_i),
      .part_cfg_i(part_cfg_i),
      .iss_valid_i(iss_valid_i),
      .iss_i(iss_i),
      .iss_ready_o(iss_ready_o),
      .iss_egr_ok_o(iss_egr_ok_o),
      .iss_rsp_ok_o(iss_rsp_ok_o),
      .busy_valid_o(busy_valid_o),
      .busy_set_o(busy_set_o),
      .kill_valid_i(kill_valid_i),
      .kill_trk_i(kill_trk_i),
      .lk_set_o(lk_set_o),
      .res_valid_o(res_valid_o),
      .res_o(res_o),
      .unlock_valid_o(unlock_valid_o),
      .unlock_trk_o(unlock_trk_o),
      .tag_lkp_valid_o(tag_lkp_valid_o),
      .tag_lkp_addr_o(tag_lkp_addr_o),
      .tag_lkp_part_o(tag_lkp_part_o),
      .tag_lkp_way_valid_o(tag_lkp_way_valid_o),
      .tag_lkp_way_o(tag_lkp_way_o),
      .tag_lkp_flush_o(tag_lkp_flush_o),
      .tag_p3_hit_i(tag_p3_hit_i),
      .tag_p3_hit_way_i(tag_p3_hit_way_i),
      .tag_p3_hit_dirty_i(tag_p3_hit_dirty_i),
      .tag_p3_hit_locked_i(tag_p3_hit_locked_i),
      .tag_p3_ue_i(tag_p3_ue_i),
      .tag_p3_ue_dirty_i(tag_p3_ue_dirty_i),
      .tag_p4_vic_valid_i(tag_p4_vic_valid_i),
      .tag_p4_vic_way_i(tag_p4_vic_way_i),
      .tag_p4_vic_line_valid_i(tag_p4_vic_line_valid_i),
      .tag_p4_vic_dirty_i(tag_p4_vic_dirty_i),
      .tag_p4_vic_addr_i(tag_p4_vic_addr_i),
      .tag_p4_more_i(tag_p4_more_i),
      .tag_upd_valid_o(tag_upd_valid_o),
      .tag_upd_o(tag_upd_o),
      .sf_p3_hit_i(sf_p3_hit_i),
      .sf_p3_state_i(sf_p3_state_i),
      .sf_p3_unknown_i(sf_p3_unknown_i),
      .sf_p3_ue_i(sf_p3_ue_i),
      .sf_p3_full_i(sf_p3_full_i),
      .sf_p4_par_other_i(sf_p4_par_other_i),
      .sf_p4_par_own_i(sf_p4_par_own_i),
      .sf_p4_more_i(sf_p4_more_i),
      .sf_lkp_walk_o(sf_lkp_walk_o),
      .sf_handoff_o(sf_handoff_o),
      .sf_handoff_own_o(sf_handoff_own_o),
      .sf_upd_valid_o(sf_upd_valid_o),
      .sf_upd_o(sf_upd_o),
      .vic_free_i(vic_free_i),
      .trk_free_i(trk_free_i),
      .hold_set_i(hold_set_i),
      .hold_trk_i(hold_trk_i),
      .hold_dbid_i(hold_dbid_i),
      .trk_line_vic_i(trk_line_vic_i),
      .vic_trk_i(vic_trk_i),
      .snp_ok_i(snp_ok_i),
      .snp_push_o(snp_push_o),
      .snp_push_trk_o(snp_push_trk_o),
      .snp_push_addr_o(snp_push_addr_o),
      .snp_push_req_o(snp_push_req_o),
      .dat_acc_valid_o(dat_acc_valid_o),
      .dat_acc_o(dat_acc_o),
      .dat_rd_valid_i(dat_rd_valid_i),
      .dat_rd_i(dat_rd_i),
      .dat_corr_req_i(dat_corr_req_i),
      .dat_corr_gnt_o(dat_corr_gnt_o),
      .dat_corr_done_i(dat_corr_done_i),
      .dat_corr_done_trk_i(dat_corr_done_trk_i),
      .ibuf_rd_valid_o(ibuf_rd_valid_o),
      .ibuf_rd_idx_o(ibuf_rd_idx_o),
      .ibuf_rd_valid_i(ibuf_rd_valid_i),
      .ibuf_rd_data_i(ibuf_rd_data_i),
      .ibuf_rd_be_i(ibuf_rd_be_i),
      .ibuf_rd_poison_i(ibuf_rd_poison_i),
      .egr_push_o(egr_push_o),
      .egr_line_o(egr_line_o),
      .egr_free_i(egr_free_i),
      .atom_dlv_o(atom_dlv_o),
      .atom_dlv_trk_o(atom_dlv_trk_o),
      .atom_line_i(atom_line_i),
      .fetch_poison_o(fetch_poison_o),
      .mem_rd_valid_o(mem_rd_valid_o),
      .mem_rd_ready_i(mem_rd_ready_i),
      .mem_rd_addr_o(mem_rd_addr_o),
      .mem_rd_trk_o(mem_rd_trk_o),
      .mem_fill_valid_i(mem_fill_valid_i),
      .mem_fill_ready_o(mem_fill_ready_o),
      .mem_fill_slot_i(mem_fill_slot_i),
      .mem_fill_trk_i(mem_fill_trk_i),
      .mem_fill_poison_i(mem_fill_poison_i),
      .mem_fill_direct_i(mem_fill_direct_i),
      .mem_fill_line_i(mem_fill_line_i),
      .rbuf_rd_valid_o(rbuf_rd_valid_o),
      .rbuf_rd_slot_o(rbuf_rd_slot_o),
      .rbuf_rd_valid_i(rbuf_rd_valid_i),
      .rbuf_rd_data_i(rbuf_rd_data_i),
      .rbuf_rd_poison_i(rbuf_rd_poison_i),
      .rbuf_free_o(rbuf_free_o),
      .rbuf_free_slot_o(rbuf_free_slot_o),
      .mem_wr_avail_i(mem_wr_avail_i),
      .mem_wr_rsv_o(mem_wr_rsv_o),
      .mem_wr_valid_o(mem_wr_valid_o),
      .mem_wr_addr_o(mem_wr_addr_o),
      .mem_wr_data_o(mem_wr_data_o),
      .mem_wr_poison_o(mem_wr_poison_o),
      .rsp_rsv_o(rsp_rsv_o),
      .rsp_cancel_o(rsp_cancel_o),
      .rsp_rsv_ok_i(rsp_rsv_ok_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o)
  );


  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Outputs that must be known on every falling edge after reset
  wire [27:0] control = {
    iss_ready_o,
    iss_egr_ok_o,
    iss_rsp_ok_o,
    busy_valid_o,
    res_valid_o,
    unlock_valid_o,
    tag_lkp_valid_o,
    tag_upd_valid_o,
    sf_handoff_o,
    sf_handoff_own_o,
    sf_upd_valid_o,
    snp_push_o,
    dat_acc_valid_o,
    dat_corr_gnt_o,
    ibuf_rd_valid_o,
    egr_push_o,
    atom_dlv_o,
    mem_rd_valid_o,
    mem_fill_ready_o,
    rbuf_rd_valid_o,
    rbuf_free_o,
    mem_wr_rsv_o,
    mem_wr_valid_o,
    rsp_rsv_o,
    rsp_cancel_o,
    rsp_valid_o
  };

  // Fields read only with their valids. Element 0 of busy_set_o and
  // unlock_trk_o is the upper slice, as for every unpacked port array.
  wire [2*LlcSetWidth+ResWidth+2*DbidWidth+AddrWidth+3+WayWidth+3+TagUpdWidth+SfUpdWidth+DbidWidth+
        AddrWidth+SnpReqWidth+DatAccWidth+DbidWidth+1+EgrLineWidth+DbidWidth+AddrWidth+DbidWidth+5+
        5+AddrWidth+LineWidth+1+RspWidth-1:0]
      qualified = {
    busy_valid_o[0] ? busy_set_o[LlcSetWidth+:LlcSetWidth] : {LlcSetWidth{1'b0}},
    busy_valid_o[1] ? busy_set_o[0+:LlcSetWidth] : {LlcSetWidth{1'b0}},
    res_valid_o ? res_o : {ResWidth{1'b0}},
    unlock_valid_o[0] ? unlock_trk_o[DbidWidth+:DbidWidth] : {DbidWidth{1'b0}},
    unlock_valid_o[1] ? unlock_trk_o[0+:DbidWidth] : {DbidWidth{1'b0}},
    tag_lkp_valid_o ? {tag_lkp_addr_o, tag_lkp_part_o, tag_lkp_way_valid_o, tag_lkp_way_o,
                       tag_lkp_flush_o, sf_lkp_walk_o} : {(AddrWidth + 3 + 1 + WayWidth + 2) {1'b0}},
    tag_upd_valid_o ? tag_upd_o : {TagUpdWidth{1'b0}},
    sf_upd_valid_o ? sf_upd_o : {SfUpdWidth{1'b0}},
    snp_push_o ? {snp_push_trk_o, snp_push_addr_o, snp_push_req_o} :
                 {(DbidWidth + AddrWidth + SnpReqWidth) {1'b0}},
    dat_acc_valid_o ? dat_acc_o : {DatAccWidth{1'b0}},
    ibuf_rd_valid_o ? {ibuf_rd_idx_o, fetch_poison_o} : {(DbidWidth + 1) {1'b0}},
    egr_push_o ? egr_line_o : {EgrLineWidth{1'b0}},
    atom_dlv_o ? atom_dlv_trk_o : {DbidWidth{1'b0}},
    mem_rd_valid_o ? {mem_rd_addr_o, mem_rd_trk_o} : {(AddrWidth + DbidWidth) {1'b0}},
    rbuf_rd_valid_o ? rbuf_rd_slot_o : 5'd0,
    rbuf_free_o ? rbuf_free_slot_o : 5'd0,
    mem_wr_valid_o ? {mem_wr_addr_o, mem_wr_data_o, mem_wr_poison_o} :
                     {(AddrWidth + LineWidth + 1) {1'b0}},
    rsp_valid_o ? rsp_o : {RspWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer results;
  integer reads;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    results        = 0;
    reads          = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      if (^{control, qualified} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display("ERROR cycle %0d: unknown outputs, control %b", cycle, control);
      end
      if (res_valid_o === 1'b1) results = results + 1;
      if (mem_rd_valid_o === 1'b1 && mem_rd_ready_i === 1'b1) reads = reads + 1;
    end
  end

  // =========================================================================
  // Stimulus
  // =========================================================================

  // Inputs change shortly after the rising edge, as flop outputs would
  task automatic next_cycle;
    begin
      @(posedge clk);
      #(InputDelay);
    end
  endtask

  task automatic unknown_inputs;
    begin
      slice_id_i              = 'x;
      init_done_i             = 1'bx;
      part_cfg_i              = 'x;
      iss_valid_i             = 1'bx;
      iss_i                   = 'x;
      kill_valid_i            = 1'bx;
      kill_trk_i              = 'x;
      tag_p3_hit_i            = 1'bx;
      tag_p3_hit_way_i        = 'x;
      tag_p3_hit_dirty_i      = 1'bx;
      tag_p3_hit_locked_i     = 1'bx;
      tag_p3_ue_i             = 1'bx;
      tag_p3_ue_dirty_i       = 1'bx;
      tag_p4_vic_valid_i      = 1'bx;
      tag_p4_vic_way_i        = 'x;
      tag_p4_vic_line_valid_i = 1'bx;
      tag_p4_vic_dirty_i      = 1'bx;
      tag_p4_vic_addr_i       = 'x;
      tag_p4_more_i           = 1'bx;
      sf_p3_hit_i             = 1'bx;
      sf_p3_state_i           = 'x;
      sf_p3_unknown_i         = 1'bx;
      sf_p3_ue_i              = 1'bx;
      sf_p3_full_i            = 1'bx;
      sf_p4_par_other_i       = 1'bx;
      sf_p4_par_own_i         = 1'bx;
      sf_p4_more_i            = 1'bx;
      vic_free_i              = 1'bx;
      trk_free_i              = 'x;
      hold_set_i              = 1'bx;
      hold_trk_i              = 'x;
      hold_dbid_i             = 'x;
      trk_line_vic_i          = 'x;
      vic_trk_i               = 'x;
      snp_ok_i                = 1'bx;
      dat_rd_valid_i          = 1'bx;
      dat_rd_i                = 'x;
      dat_corr_req_i          = 1'bx;
      dat_corr_done_i         = 1'bx;
      dat_corr_done_trk_i     = 'x;
      ibuf_rd_valid_i         = 1'bx;
      ibuf_rd_data_i          = 'x;
      ibuf_rd_be_i            = 'x;
      ibuf_rd_poison_i        = 1'bx;
      egr_free_i              = 'x;
      atom_line_i             = 'x;
      mem_rd_ready_i          = 1'bx;
      mem_fill_valid_i        = 1'bx;
      mem_fill_slot_i         = 'x;
      mem_fill_trk_i          = 'x;
      mem_fill_poison_i       = 1'bx;
      mem_fill_direct_i       = 1'bx;
      mem_fill_line_i         = 'x;
      rbuf_rd_valid_i         = 1'bx;
      rbuf_rd_data_i          = 'x;
      rbuf_rd_poison_i        = 'x;
      mem_wr_avail_i          = 'x;
      rsp_rsv_ok_i            = 1'bx;
    end
  endtask

  // No pass offered and nothing returned to the pipe. The tag and filter
  // answer every lookup with a miss and an invalid LLC victim way, every
  // tracker is free and every resource of the pipe has room.
  task automatic idle;
    begin
      iss_valid_i             = 1'b0;
      iss_i                   = 'x;
      kill_valid_i            = 1'b0;
      kill_trk_i              = 'x;
      tag_p3_hit_i            = 1'b0;
      tag_p3_hit_way_i        = 'x;
      tag_p3_hit_dirty_i      = 1'b0;
      tag_p3_hit_locked_i     = 1'b0;
      tag_p3_ue_i             = 1'b0;
      tag_p3_ue_dirty_i       = 1'b0;
      tag_p4_vic_valid_i      = 1'b1;
      tag_p4_vic_way_i        = '0;
      tag_p4_vic_line_valid_i = 1'b0;
      tag_p4_vic_dirty_i      = 1'b0;
      tag_p4_vic_addr_i       = 'x;
      tag_p4_more_i           = 1'b0;
      sf_p3_hit_i             = 1'b0;
      sf_p3_state_i           = '0;
      sf_p3_unknown_i         = 1'b0;
      sf_p3_ue_i              = 1'b0;
      sf_p3_full_i            = 1'b0;
      sf_p4_par_other_i       = 1'b0;
      sf_p4_par_own_i         = 1'b0;
      sf_p4_more_i            = 1'b0;
      vic_free_i              = 1'b1;
      trk_free_i              = '1;
      hold_set_i              = 1'b0;
      hold_trk_i              = 'x;
      hold_dbid_i             = 'x;
      trk_line_vic_i          = '0;
      vic_trk_i               = DbidWidth'(44);
      snp_ok_i                = 1'b1;
      dat_rd_valid_i          = 1'b0;
      dat_rd_i                = 'x;
      dat_corr_req_i          = 1'b0;
      dat_corr_done_i         = 1'b0;
      dat_corr_done_trk_i     = 'x;
      ibuf_rd_valid_i         = 1'b0;
      ibuf_rd_data_i          = 'x;
      ibuf_rd_be_i            = 'x;
      ibuf_rd_poison_i        = 1'bx;
      egr_free_i              = 4'(EgrLines);
      atom_line_i             = 'x;
      mem_rd_ready_i          = 1'b1;
      mem_fill_valid_i        = 1'b0;
      mem_fill_slot_i         = 'x;
      mem_fill_trk_i          = 'x;
      mem_fill_poison_i       = 1'bx;
      mem_fill_direct_i       = 1'bx;
      mem_fill_line_i         = 'x;
      rbuf_rd_valid_i         = 1'b0;
      rbuf_rd_data_i          = 'x;
      rbuf_rd_poison_i        = 'x;
      mem_wr_avail_i          = 5'(MemWrites);
      rsp_rsv_ok_i            = 1'b1;
    end
  endtask

  integer pass;
  integer wait_cycle;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n       = 1'b1;
    slice_id_i  = 3'd0;
    init_done_i = 1'b0;
    part_cfg_i  = {NumParts{{Ways{1'b1}}, 2'(AllocBoth)}};
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();
    init_done_i = 1'b1;
    repeat (IdleCycles) next_cycle();

    // ReadShared decision passes of distinct trackers and lines, each taken
    // when the pipe is ready, all of which miss
    for (pass = 0; pass < Passes; pass = pass + 1) begin
      wait_cycle = 0;
      @(negedge clk);
      while (iss_ready_o !== 1'b1 && wait_cycle < WaitCycles) begin
        next_cycle();
        @(negedge clk);
        wait_cycle = wait_cycle + 1;
      end
      next_cycle();
      iss_valid_i = 1'b1;
      iss_i = {
        DbidWidth'(pass),
        ReqReadShared,
        NodeWidth'(pass),
        TxnWidth'(pass + 1),
        LineAddrWidth'({$urandom, $urandom}),
        {LineOffWidth{1'b0}},
        1'b0,
        3'd0,
        4'd0,
        1'b0,
        {(PassWidth - DbidWidth - ReqWidth) {1'b0}}
      };
      next_cycle();
      idle();
      repeat (WaitCycles) next_cycle();
    end
    repeat (DrainCycles) next_cycle();
    if (results < Passes || reads < Passes) begin
      errors = errors + 1;
      $display("ERROR %0d pass results and %0d memory reads for %0d passes", results, reads,
               Passes);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_pipe_gate: PASS");
    else $display("tb_crw_pipe_gate: FAIL");
    $finish;
  end

endmodule
