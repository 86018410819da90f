// =============================================================================
// crw_ras.sv : APB4 register block, error records and interrupt
// =============================================================================

module crw_ras
  import crw_pkg::*;
  import crw_ras_pkg::*;
#(
    parameter cfg_t Cfg       = CrwCfgFull,
    parameter type  apb_req_t = crw_pkg::apb_req_t,
    parameter type  apb_rsp_t = crw_pkg::apb_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output logic                       irq_o,
    output part_cfg_t                  part_cfg_o [  NumPartsMax],
    output part_id_t                   io_part_o  [    Cfg.NumIo],
    output ras_ctl_t                   ras_ctl_o,
    input  slice_sts_t                 slice_sts_i[Cfg.NumSlices],
    input  logic       [NumErrLanes-1:0] err_valid_i[Cfg.NumSlices],
    input  err_evt_t                     err_evt_i  [Cfg.NumSlices][NumErrLanes],
    input  err_lost_t                    err_lost_i [Cfg.NumSlices][  NumErrSrc]
);

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumIo = Cfg.NumIo;
  localparam int unsigned IndexW = 3;

  localparam logic [31:0] HnCfgValue = {
    4'($clog2(Cfg.LlcWays)),
    4'($clog2(Cfg.SfSets)),
    4'($clog2(Cfg.LlcSets)),
    4'(Cfg.NumParts),
    4'(Cfg.NumIo),
    4'(Cfg.NumSlices),
    8'(Cfg.NumCores)
  };

  typedef logic [IrqWidth-1:0] irq_vec_t;
  typedef logic [IndexW-1:0] index_t;

  // ===========================================================================
  // APB front end
  // ===========================================================================

  logic                         acc_valid;
  logic                         acc_write;
  logic      [ApbAddrWidth-1:0] acc_addr;
  reg_data_t                    acc_wdata;
  logic      [             3:0] acc_strb;
  logic                         rsp_valid;
  reg_data_t                    rsp_rdata;
  logic                         rsp_err;

  crw_ras_apb #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .acc_valid_o(acc_valid),
      .acc_write_o(acc_write),
      .acc_addr_o (acc_addr),
      .acc_wdata_o(acc_wdata),
      .acc_strb_o (acc_strb),
      .rsp_valid_i(rsp_valid),
      .rsp_rdata_i(rsp_rdata),
      .rsp_err_i  (rsp_err)
  );

  // ===========================================================================
  // Address decode
  // ===========================================================================

  glob_reg_e                 dec_reg;
  index_t                    dec_index;
  err_reg_e                  dec_err_reg;
  logic      [NumSlices-1:0] dec_slice;

  always_comb begin
    logic [7:0] block_off;
    logic [3:0] block_num;

    dec_reg     = RegNone;
    dec_index   = '0;
    dec_err_reg = ErrRegNone;
    dec_slice   = '0;
    block_off   = acc_addr[7:0];
    block_num   = acc_addr[11:8];

    if (acc_addr[1:0] != 2'b00) begin
      dec_reg = RegNone;
    end else if (acc_addr[15:12] == OffErrBlock[15:12]) begin
      if (32'(block_num) < NumSlices) begin
        if (block_off == OffErrStatus) begin
          dec_err_reg = ErrRegStatus;
        end else if (block_off == OffErrAddrLo) begin
          dec_err_reg = ErrRegAddrLo;
        end else if (block_off == OffErrAddrHi) begin
          dec_err_reg = ErrRegAddrHi;
        end else if (block_off == OffErrLoc) begin
          dec_err_reg = ErrRegLoc;
        end else if (block_off == OffErrSynd) begin
          dec_err_reg = ErrRegSynd;
        end else if ((block_off >= OffErrCount) &&
                     (block_off < OffErrCount + 8'(4 * NumErrSrc))) begin
          dec_err_reg = err_reg_e'(ErrRegCount0 + 4'(block_off[4:2]));
        end
        if (dec_err_reg != ErrRegNone) begin
          dec_reg = RegErr;
          for (int slice = 0; slice < NumSlices; slice++) begin
            dec_slice[slice] = (32'(block_num) == slice);
          end
        end
      end
    end else if (acc_addr[15:12] == 4'h0) begin
      if (acc_addr == OffHnId) begin
        dec_reg = RegHnId;
      end else if (acc_addr == OffHnCfg) begin
        dec_reg = RegHnCfg;
      end else if (acc_addr == OffIrqStatus) begin
        dec_reg = RegIrqStatus;
      end else if (acc_addr == OffIrqEnable) begin
        dec_reg = RegIrqEnable;
      end else if (acc_addr == OffSnpDisable) begin
        dec_reg = RegSnpDisable;
      end else if ((acc_addr >= OffPartCfg) && (acc_addr < OffPartCfg + 16'(4 * NumPartsMax))) begin
        dec_reg   = RegPartCfg;
        dec_index = acc_addr[4:2];
      end else if (acc_addr == OffIoPart) begin
        dec_reg = RegIoPart;
      end else if (acc_addr == OffScrubCtrl) begin
        dec_reg = RegScrubCtrl;
      end else if (acc_addr == OffScrubInterval) begin
        dec_reg = RegScrubInterval;
      end else if (acc_addr == OffMntStartLo) begin
        dec_reg = RegMntStartLo;
      end else if (acc_addr == OffMntStartHi) begin
        dec_reg = RegMntStartHi;
      end else if (acc_addr == OffMntEndLo) begin
        dec_reg = RegMntEndLo;
      end else if (acc_addr == OffMntEndHi) begin
        dec_reg = RegMntEndHi;
      end else if (acc_addr == OffMntSetWay) begin
        dec_reg = RegMntSetWay;
      end else if (acc_addr == OffMntCmd) begin
        dec_reg = RegMntCmd;
      end else if (acc_addr == OffMntStatus) begin
        dec_reg = RegMntStatus;
      end else if ((acc_addr >= OffCeThresh) && (acc_addr < OffCeThresh + 16'(4 * NumErrSrc))) begin
        dec_reg   = RegCeThresh;
        dec_index = acc_addr[4:2];
      end
    end
  end

  // Decoded access, executed in the next cycle
  logic                      exe_valid_q;
  logic                      exe_write_q;
  glob_reg_e                 exe_reg_q;
  index_t                    exe_index_q;
  err_reg_e                  exe_err_reg_q;
  logic      [NumSlices-1:0] exe_slice_q;
  reg_data_t                 exe_wdata_q;
  reg_data_t                 exe_wmask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exe_valid_q   <= 1'b0;
      exe_write_q   <= 1'b0;
      exe_reg_q     <= RegNone;
      exe_index_q   <= '0;
      exe_err_reg_q <= ErrRegNone;
      exe_slice_q   <= '0;
      exe_wdata_q   <= '0;
      exe_wmask_q   <= '0;
    end else begin
      exe_valid_q <= acc_valid;
      if (acc_valid) begin
        exe_write_q   <= acc_write;
        exe_reg_q     <= dec_reg;
        exe_index_q   <= dec_index;
        exe_err_reg_q <= dec_err_reg;
        exe_slice_q   <= dec_slice;
        exe_wdata_q   <= acc_wdata;
        for (int lane = 0; lane < 4; lane++) begin
          exe_wmask_q[8*lane+:8] <= {8{acc_write && acc_strb[lane]}};
        end
      end
    end
  end

  logic exe_wr;
  logic exe_rd;
  assign exe_wr = exe_valid_q && exe_write_q;
  assign exe_rd = exe_valid_q && !exe_write_q;

  // ===========================================================================
  // Slice status inputs
  // ===========================================================================

  slice_sts_t                 sts_q        [NumSlices];
  logic       [NumSlices-1:0] mnt_done_in;
  logic       [NumSlices-1:0] init_done_in;
  core_vec_t                  snp_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        sts_q[slice] <= '0;
      end
    end else begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        sts_q[slice] <= slice_sts_i[slice];
      end
    end
  end

  always_comb begin
    snp_set = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      mnt_done_in[slice]  = sts_q[slice].mnt_done;
      init_done_in[slice] = sts_q[slice].init_done;
      snp_set |= sts_q[slice].snp_disable_set;
    end
  end

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  // A write takes the written byte lanes over the current value of the
  // register, read through the same mux as a read.
  reg_data_t glob_value;
  reg_data_t wr_value;

  assign wr_value = (glob_value & ~exe_wmask_q) | (exe_wdata_q & exe_wmask_q);

  irq_vec_t                            irq_status_q;
  irq_vec_t                            irq_enable_q;
  core_vec_t                           snp_disable_q;
  part_cfg_t                           part_cfg_q       [NumPartsMax];
  part_id_t                            io_part_q        [      NumIo];
  logic                                scrub_enable_q;
  logic      [ ScrubIntervalWidth-1:0] scrub_interval_q;
  count_t                              ce_thresh_q      [  NumErrSrc];
  logic      [RegWidth-1:MntAddrLoLsb] mnt_start_lo_q;
  logic      [     MntAddrHiWidth-1:0] mnt_start_hi_q;
  logic      [RegWidth-1:MntAddrLoLsb] mnt_end_lo_q;
  logic      [     MntAddrHiWidth-1:0] mnt_end_hi_q;
  logic      [       SliceIdWidth-1:0] mnt_slice_q;
  llc_way_t                            mnt_way_q;
  llc_set_t                            mnt_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q     <= IrqEnableReset;
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= ScrubIntervalReset;
      mnt_start_lo_q   <= '0;
      mnt_start_hi_q   <= '0;
      mnt_end_lo_q     <= '0;
      mnt_end_hi_q     <= '0;
      mnt_slice_q      <= '0;
      mnt_way_q        <= '0;
      mnt_set_q        <= '0;
      for (int part = 0; part < NumPartsMax; part++) begin
        part_cfg_q[part] <= PartCfgReset;
      end
      for (int io = 0; io < NumIo; io++) begin
        io_part_q[io] <= '0;
      end
      for (int src = 0; src < NumErrSrc; src++) begin
        ce_thresh_q[src] <= '0;
      end
    end else if (exe_wr) begin
      case (exe_reg_q)
        RegIrqEnable:     irq_enable_q <= wr_value[IrqWidth-1:0];
        RegPartCfg: begin
          part_cfg_q[exe_index_q] <= '{
              way_mask: wr_value[PartWayMaskLsb+:MaxLlcWays],
              alloc: alloc_pol_e'(wr_value[PartAllocLsb+:2])
          };
        end
        RegIoPart: begin
          for (int io = 0; io < NumIo; io++) begin
            io_part_q[io] <= wr_value[IoPartStride*io+:PartIdWidth];
          end
        end
        RegScrubCtrl:     scrub_enable_q <= wr_value[0];
        RegScrubInterval: scrub_interval_q <= wr_value[ScrubIntervalWidth-1:0];
        RegMntStartLo:    mnt_start_lo_q <= wr_value[RegWidth-1:MntAddrLoLsb];
        RegMntStartHi:    mnt_start_hi_q <= wr_value[MntAddrHiWidth-1:0];
        RegMntEndLo:      mnt_end_lo_q <= wr_value[RegWidth-1:MntAddrLoLsb];
        RegMntEndHi:      mnt_end_hi_q <= wr_value[MntAddrHiWidth-1:0];
        RegMntSetWay: begin
          mnt_slice_q <= wr_value[MntSetWaySliceLsb+:SliceIdWidth];
          mnt_way_q   <= wr_value[MntSetWayWayLsb+:MaxLlcWayW];
          mnt_set_q   <= wr_value[MntSetWaySetLsb+:MaxLlcSetW];
        end
        RegCeThresh: begin
          if (32'(exe_index_q) < NumErrSrc) begin
            ce_thresh_q[exe_index_q] <= wr_value[CountWidth-1:0];
          end
        end
        default:          ;
      endcase
    end
  end

  // ===========================================================================
  // Maintenance command
  // ===========================================================================

  logic                  mnt_busy_q;
  logic                  mnt_done_q;
  logic [MntOpWidth-1:0] mnt_op_q;
  logic [ NumSlices-1:0] mnt_finished_q;
  logic                  mnt_done_pulse_q;
  logic                  init_done_q;
  logic                  cmd_write;
  logic [MntOpWidth-1:0] cmd_op;
  logic                  cmd_reject;
  logic                  cmd_start;

  // OP is written only when PSTRB[0] is set, and OP 0 starts nothing
  assign cmd_write  = exe_wr && (exe_reg_q == RegMntCmd) && exe_wmask_q[0];
  assign cmd_op     = exe_wdata_q[MntOpWidth-1:0];
  assign cmd_reject = cmd_write && (cmd_op != '0) && (mnt_busy_q || (32'(cmd_op) > MntOpLast));
  assign cmd_start  = cmd_write && (cmd_op != '0) && !cmd_reject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_busy_q       <= 1'b0;
      mnt_done_q       <= 1'b0;
      mnt_op_q         <= '0;
      mnt_finished_q   <= '0;
      mnt_done_pulse_q <= 1'b0;
      init_done_q      <= 1'b0;
    end else begin
      init_done_q      <= &init_done_in;
      mnt_done_pulse_q <= 1'b0;
      if (cmd_start) begin
        mnt_busy_q     <= 1'b1;
        mnt_done_q     <= 1'b0;
        mnt_op_q       <= cmd_op;
        mnt_finished_q <= '0;
      end else if (mnt_busy_q) begin
        mnt_finished_q <= mnt_finished_q | mnt_done_in;
        if (&mnt_finished_q) begin
          mnt_busy_q       <= 1'b0;
          mnt_done_q       <= 1'b1;
          mnt_done_pulse_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Error records
  // ===========================================================================

  reg_data_t                 err_rdata[NumSlices];
  logic      [NumSlices-1:0] ce_hit;
  logic      [NumSlices-1:0] uncorr;
  logic      [NumSlices-1:0] uncont;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_err
    crw_ras_err u_err (
        .clk        (clk),
        .rst_n      (rst_n),
        .err_valid_i(err_valid_i[slice]),
        .err_evt_i  (err_evt_i[slice]),
        .err_lost_i (err_lost_i[slice]),
        .ce_thresh_i(ce_thresh_q),
        .acc_valid_i(exe_valid_q),
        .acc_sel_i  (exe_slice_q[slice]),
        .acc_reg_i  (exe_err_reg_q),
        .acc_write_i(exe_write_q),
        .acc_wdata_i(exe_wdata_q),
        .acc_wmask_i(exe_wmask_q),
        .rdata_o    (err_rdata[slice]),
        .ce_hit_o   (ce_hit[slice]),
        .uncorr_o   (uncorr[slice]),
        .uncont_o   (uncont[slice])
    );
  end

  // ===========================================================================
  // Interrupt and snoop-disabled cores
  // ===========================================================================

  irq_vec_t  irq_set;
  irq_vec_t  irq_clear;
  core_vec_t snp_write;

  always_comb begin
    irq_set                = '0;
    irq_set[IrqMntDoneBit] = mnt_done_pulse_q;
    for (int slice = 0; slice < NumSlices; slice++) begin
      irq_set[IrqCeLsb+slice]     = ce_hit[slice];
      irq_set[IrqUncorrLsb+slice] = uncorr[slice];
      irq_set[IrqUncontLsb+slice] = uncont[slice];
    end
    irq_clear = (exe_wr && (exe_reg_q == RegIrqStatus)) ? IrqWidth'(exe_wdata_q & exe_wmask_q) : '0;
    snp_write = (exe_wr && (exe_reg_q == RegSnpDisable)) ?
        core_vec_t'(exe_wdata_q & exe_wmask_q) : '0;
  end

  // A status set in the cycle of its clearing write wins. A snoop-disabled
  // core stays disabled until reset, because the home may still hold its
  // transactions and filter entries, and software can only add cores.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q  <= '0;
      snp_disable_q <= '0;
      irq_o         <= 1'b0;
    end else begin
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
      snp_disable_q <= snp_disable_q | ((snp_set | snp_write) & core_vec_t'((1 << NumCores) - 1));
      irq_o         <= |(irq_status_q & irq_enable_q);
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  reg_data_t glob_rdata_q;
  logic      rsp_valid_q;
  logic      rsp_err_q;

  always_comb begin
    glob_value = '0;
    case (exe_reg_q)
      RegHnId:          glob_value = HnIdValue;
      RegHnCfg:         glob_value = HnCfgValue;
      RegIrqStatus:     glob_value = reg_data_t'(irq_status_q);
      RegIrqEnable:     glob_value = reg_data_t'(irq_enable_q);
      RegSnpDisable:    glob_value = reg_data_t'(snp_disable_q);
      RegPartCfg: begin
        glob_value[PartWayMaskLsb+:MaxLlcWays] = part_cfg_q[exe_index_q].way_mask;
        glob_value[PartAllocLsb+:2]            = part_cfg_q[exe_index_q].alloc;
      end
      RegIoPart: begin
        for (int io = 0; io < NumIo; io++) begin
          glob_value[IoPartStride*io+:PartIdWidth] = io_part_q[io];
        end
      end
      RegScrubCtrl:     glob_value = reg_data_t'(scrub_enable_q);
      RegScrubInterval: glob_value = reg_data_t'(scrub_interval_q);
      RegMntStartLo:    glob_value = {mnt_start_lo_q, 6'b0};
      RegMntStartHi:    glob_value = reg_data_t'(mnt_start_hi_q);
      RegMntEndLo:      glob_value = {mnt_end_lo_q, 6'b0};
      RegMntEndHi:      glob_value = reg_data_t'(mnt_end_hi_q);
      RegMntSetWay: begin
        glob_value[MntSetWaySliceLsb+:SliceIdWidth] = mnt_slice_q;
        glob_value[MntSetWayWayLsb+:MaxLlcWayW]     = mnt_way_q;
        glob_value[MntSetWaySetLsb+:MaxLlcSetW]     = mnt_set_q;
      end
      RegMntCmd:        glob_value = reg_data_t'(mnt_op_q);
      RegMntStatus: begin
        glob_value[MntStatusBusyBit]     = mnt_busy_q;
        glob_value[MntStatusDoneBit]     = mnt_done_q;
        glob_value[MntStatusInitDoneBit] = init_done_q;
        for (int slice = 0; slice < NumSlices; slice++) begin
          glob_value[MntStatusSliceLsb+slice] = mnt_busy_q && !mnt_finished_q[slice];
        end
      end
      RegCeThresh: begin
        if (32'(exe_index_q) < NumErrSrc) begin
          glob_value = reg_data_t'(ce_thresh_q[exe_index_q]);
        end
      end
      default:          glob_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_rdata_q <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_err_q    <= 1'b0;
    end else begin
      glob_rdata_q <= exe_rd ? glob_value : '0;
      rsp_valid_q  <= exe_valid_q;
      rsp_err_q    <= exe_valid_q && ((exe_reg_q == RegNone) || cmd_reject);
    end
  end

  always_comb begin
    rsp_rdata = glob_rdata_q;
    for (int slice = 0; slice < NumSlices; slice++) begin
      rsp_rdata |= err_rdata[slice];
    end
    if (rsp_err_q) begin
      rsp_rdata = '0;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_err   = rsp_err_q;

  // ===========================================================================
  // Outputs to the slices
  // ===========================================================================

  // The range and set/way fields are the values sampled at the start, so the
  // registers can be rewritten while the command runs.
  localparam ras_ctl_t CtlReset = '{
      snp_disabled: '0,
      scrub_enable: 1'b0,
      scrub_interval: ScrubIntervalReset,
      mnt_start: 1'b0,
      mnt_op: MntNone,
      mnt_first: '0,
      mnt_last: '0,
      mnt_slice: '0,
      mnt_set: '0,
      mnt_way: '0
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_ctl_o <= CtlReset;
    end else begin
      ras_ctl_o.snp_disabled <= snp_disable_q;
      ras_ctl_o.scrub_enable <= scrub_enable_q;
      ras_ctl_o.scrub_interval <= (scrub_interval_q < ScrubIntervalWidth'(ScrubMinCycles)) ?
          ScrubIntervalWidth'(ScrubMinCycles) : scrub_interval_q;
      ras_ctl_o.mnt_start <= cmd_start;
      if (cmd_start) begin
        ras_ctl_o.mnt_op    <= mnt_op_e'(cmd_op);
        ras_ctl_o.mnt_first <= {mnt_start_hi_q, mnt_start_lo_q};
        ras_ctl_o.mnt_last  <= {mnt_end_hi_q, mnt_end_lo_q};
        ras_ctl_o.mnt_slice <= mnt_slice_q;
        ras_ctl_o.mnt_set   <= mnt_set_q;
        ras_ctl_o.mnt_way   <= mnt_way_q;
      end
    end
  end

  assign part_cfg_o = part_cfg_q;
  assign io_part_o  = io_part_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [NumSlices-1:0] sts_mnt_busy;

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      sts_mnt_busy[slice] = sts_q[slice].mnt_busy;
    end
  end

  a_mnt_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_done_in != '0 |-> mnt_busy_q);
  a_mnt_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_done_in & mnt_finished_q) == '0);
  a_slice_busy_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) sts_mnt_busy != '0 |-> mnt_busy_q);
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> !mnt_busy_q);
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |=> !acc_valid ##1 !acc_valid);
  a_decode_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) exe_valid_q |-> $onehot0(
      exe_slice_q
  ) && ((exe_reg_q == RegErr) == (exe_slice_q != '0)));
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == $past(
      |(irq_status_q & irq_enable_q)
  ));

endmodule
