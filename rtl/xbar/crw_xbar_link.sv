// =============================================================================
// crw_xbar_link.sv : Crossbar stages of one slice link
// =============================================================================

module crw_xbar_link
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg         = CrwCfgFull,
    parameter  type         slice_in_t  = crw_pkg::slice_in_t,
    parameter  type         slice_out_t = crw_pkg::slice_out_t,
    parameter  int unsigned CreditWidth = 5,
    localparam int unsigned NumPorts    = Cfg.NumCores + Cfg.NumIo,
    localparam int unsigned NumCores    = Cfg.NumCores
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SliceIdWidth-1:0] slice_id_i,
    output slice_in_t                     link_o,
    input  slice_out_t                    link_i,
    output logic                          init_done_o,
    // cores that the slice treats as snoop-disabled
    input  logic       [    NumCores-1:0] disabled_i,
    // SNP toward the cores
    output logic       [    NumCores-1:0] snp_req_o,
    output snp_flit_t                     snp_data_o,
    input  logic       [    NumCores-1:0] snp_allow_i,
    input  logic       [    NumCores-1:0] snp_gnt_i,
    // RSP toward the ports
    output logic       [    NumPorts-1:0] rsp_req_o,
    output rsp_flit_t                     rsp_data_o,
    input  logic       [    NumPorts-1:0] rsp_allow_i,
    input  logic                          rsp_gnt_i,
    // Retry and Grant toward the cores, and a second Grant
    output logic       [    NumPorts-1:0] ret_req_o,
    output rsp_flit_t                     ret_data_o,
    input  logic       [    NumPorts-1:0] ret_allow_i,
    input  logic                          ret_gnt_i,
    output logic       [    NumPorts-1:0] ret2_req_o,
    output rsp_flit_t                     ret2_data_o,
    input  logic       [    NumPorts-1:0] ret2_allow_i,
    input  logic                          ret2_gnt_i,
    // DAT toward the ports
    output logic       [    NumPorts-1:0] dat_req_o,
    output dat_flit_t                     dat_data_o,
    output logic                          dat_last_o,
    input  logic                          dat_gnt_i,
    output logic       [    NumPorts-1:0] dat_req2_o,
    output dat_flit_t                     dat_data2_o,
    output logic                          dat_last2_o,
    input  logic                          dat_gnt2_i,
    input  logic       [    NumPorts-1:0] dat_allow_i,
    input  logic       [    NumPorts-1:0] dat_busy_i,
    // REQ output, one source per port
    input  logic       [    NumPorts-1:0] req_src_req_i,
    input  req_flit_t                     req_src_data_i [NumPorts],
    output logic       [    NumPorts-1:0] req_src_allow_o,
    output logic       [    NumPorts-1:0] req_src_gnt_o,
    // RSP output, one source per port
    input  logic       [    NumPorts-1:0] rsp_src_req_i,
    input  rsp_flit_t                     rsp_src_data_i [NumPorts],
    output logic       [    NumPorts-1:0] rsp_src_allow_o,
    output logic       [    NumPorts-1:0] rsp_src_gnt_o,
    // DAT output, one source per port
    input  logic       [    NumPorts-1:0] dat_src_req_i,
    input  dat_flit_t                     dat_src_data_i [NumPorts],
    input  logic       [    NumPorts-1:0] dat_src_last_i,
    output logic       [    NumPorts-1:0] dat_src_allow_o,
    output logic       [    NumPorts-1:0] dat_src_busy_o,
    output logic       [    NumPorts-1:0] dat_src_gnt_o,
    // ports whose started message will get no further beat
    input  logic       [    NumPorts-1:0] dat_src_cut_i
);

  localparam int unsigned CoreWidth = $clog2(NumCores);
  // One snoop slot per tracker of the slice, because a tracker has at most one snoop out
  localparam int unsigned SnpSlots = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkVic + Cfg.TrkIo;
  localparam int unsigned RspDepth = link_rsp_depth(Cfg);
  localparam int unsigned DatDepth = link_dat_depth(Cfg);
  localparam int unsigned RspCap = link_rsp_cap(Cfg);
  localparam int unsigned DatCap = link_dat_cap(Cfg);

  // ===========================================================================
  // Slice link register
  // ===========================================================================

  logic                           snp_valid_q;
  snp_link_t                      snp_q;
  logic                           rsp_valid_q;
  rsp_flit_t                      rsp_q;
  logic       [     NumPorts-1:0] rsp_dest_q;
  logic                           dat_valid_q;
  dat_flit_t                      dat_q;
  logic       [     NumPorts-1:0] dat_dest_q;
  logic                           req_credit_q;
  logic                           rsp_credit_q;
  logic                           dat_credit_q;
  logic                           rej_valid_q;
  retry_rej_t                     rej_q;
  logic       [NumRetryPools-1:0] reserve_q;
  core_vec_t  [NumRetryPools-1:0] share_held_q;
  logic                           init_done_q;

  // A target that is no port goes to the core of its low bits, which flags it
  function automatic logic [NumPorts-1:0] port_dest(node_id_t tgt);
    logic [NumPorts-1:0] dest;
    dest = '0;
    if (int'(tgt) < NumPorts) begin
      dest[tgt] = 1'b1;
    end else begin
      dest[int'(tgt[CoreWidth-1:0])] = 1'b1;
    end
    return dest;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid_q  <= 1'b0;
      rsp_valid_q  <= 1'b0;
      rsp_dest_q   <= '0;
      dat_valid_q  <= 1'b0;
      dat_dest_q   <= '0;
      req_credit_q <= 1'b0;
      rsp_credit_q <= 1'b0;
      dat_credit_q <= 1'b0;
      rej_valid_q  <= 1'b0;
      rej_q        <= '0;
      reserve_q    <= '0;
      share_held_q <= '0;
      init_done_q  <= 1'b0;
    end else begin
      snp_valid_q  <= link_i.snp_valid;
      rsp_valid_q  <= link_i.rsp_valid;
      rsp_dest_q   <= port_dest(link_i.rsp.tgt);
      dat_valid_q  <= link_i.dat_valid;
      dat_dest_q   <= port_dest(link_i.dat.tgt);
      req_credit_q <= link_i.req_credit;
      rsp_credit_q <= link_i.rsp_credit;
      dat_credit_q <= link_i.dat_credit;
      rej_valid_q  <= link_i.rej_valid;
      rej_q        <= link_i.rej;
      reserve_q    <= link_i.reserve;
      share_held_q <= link_i.share_held;
      init_done_q  <= link_i.init_done;
    end
  end

  always_ff @(posedge clk) begin
    snp_q <= link_i.snp;
    rsp_q <= link_i.rsp;
    dat_q <= link_i.dat;
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Egress buffers and credit returns
  // ===========================================================================

  logic      [NumCores-1:0] snp_drop_q;
  logic                     snp_credit;
  logic      [NumPorts-1:0] rsp_left;
  logic      [NumPorts-1:0] dat_left;
  port_vec_t                rsp_return_q;
  port_vec_t                dat_return_q;
  logic      [         1:0] rsp_consumed_unused;
  logic      [         1:0] dat_consumed_unused;
  logic                     rsp_last_unused;
  logic      [NumPorts-1:0] rsp_req2_unused;
  rsp_flit_t                rsp_data2_unused;
  logic                     rsp_last2_unused;
  logic      [NumPorts-1:0] rsp_cut_unused;
  logic      [NumPorts-1:0] dat_cut_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_drop_q <= '0;
    end else begin
      snp_drop_q <= disabled_i;
    end
  end

  crw_xbar_snp_in #(
      .data_t(snp_flit_t),
      .Depth (SnpSlots),
      .NumTgt(NumCores)
  ) u_snp_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .arrival_valid_i(snp_valid_q),
      .arrival_i      (snp_q.flit),
      .arrival_tgt_i  (snp_q.targets[NumCores-1:0]),
      .allow_i        (snp_allow_i),
      .req_o          (snp_req_o),
      .req_data_o     (snp_data_o),
      .gnt_i          (snp_gnt_i),
      .drop_i         (snp_drop_q),
      .credit_o       (snp_credit)
  );

  // The slice reserves room per port before it sends, so the RSP and DAT buffers never refuse
  // an arrival and their credits go back per port
  crw_xbar_in #(
      .data_t   (rsp_flit_t),
      .Depth    (RspDepth),
      .NumDest  (NumPorts),
      .DestDepth(RspCap),
      .DualOffer(1'b0)
  ) u_rsp_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .arrival_valid_i(rsp_valid_q),
      .arrival_i      (rsp_q),
      .arrival_dest_i (rsp_dest_q),
      .arrival_last_i (1'b1),
      .allow_i        (rsp_allow_i),
      .busy_i         ('0),
      .req_o          (rsp_req_o),
      .req_data_o     (rsp_data_o),
      .req_last_o     (rsp_last_unused),
      .gnt_i          (rsp_gnt_i),
      .req2_o         (rsp_req2_unused),
      .req2_data_o    (rsp_data2_unused),
      .req2_last_o    (rsp_last2_unused),
      .gnt2_i         (1'b0),
      .consumed_o     (rsp_consumed_unused),
      .left_o         (rsp_left),
      .stop_i         (1'b0),
      .cut_o          (rsp_cut_unused)
  );

  // Lines to many cores leave here, so this input offers two destinations per cycle
  crw_xbar_in #(
      .data_t   (dat_flit_t),
      .Depth    (DatDepth),
      .NumDest  (NumPorts),
      .DestDepth(DatCap),
      .DualOffer(1'b1)
  ) u_dat_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .arrival_valid_i(dat_valid_q),
      .arrival_i      (dat_q),
      .arrival_dest_i (dat_dest_q),
      .arrival_last_i (dat_q.last),
      .allow_i        (dat_allow_i),
      .busy_i         (dat_busy_i),
      .req_o          (dat_req_o),
      .req_data_o     (dat_data_o),
      .req_last_o     (dat_last_o),
      .gnt_i          (dat_gnt_i),
      .req2_o         (dat_req2_o),
      .req2_data_o    (dat_data2_o),
      .req2_last_o    (dat_last2_o),
      .gnt2_i         (dat_gnt2_i),
      .consumed_o     (dat_consumed_unused),
      .left_o         (dat_left),
      .stop_i         (1'b0),
      .cut_o          (dat_cut_unused)
  );

  // Both DAT offers can leave in one cycle, always for two ports, so one bit per port carries
  // every credit of the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_return_q <= '0;
      dat_return_q <= '0;
    end else begin
      rsp_return_q <= port_vec_t'(rsp_left);
      dat_return_q <= port_vec_t'(dat_left);
    end
  end

  // ===========================================================================
  // Retry manager
  // ===========================================================================

  logic       [NumRetryPools-1:0] grant_pend;
  logic       [NumRetryPools-1:0] grant_pend_q;
  unreserve_t [NumRetryPools-1:0] unreserve;
  unreserve_t [NumRetryPools-1:0] unreserve_q;
  logic                           req_valid;
  req_flit_t                      req_flit;
  logic       [  CreditWidth-1:0] req_credit_count;
  logic       [     NumCores-1:0] req_hold;

  crw_xbar_retry #(
      .Cfg        (Cfg),
      .rsp_t      (rsp_flit_t),
      .CreditWidth(CreditWidth)
  ) u_retry (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_id_i  (slice_id_i),
      .rej_valid_i (rej_valid_q),
      .rej_i       (rej_q),
      .reserve_i   (reserve_q),
      .grant_pend_o(grant_pend),
      .unreserve_o (unreserve),
      .disabled_i  (disabled_i),
      .share_held_i(share_held_q),
      .req_valid_i (req_valid),
      .req_i       (req_flit),
      .req_credit_i(req_credit_count),
      .req_hold_o  (req_hold),
      .req_o       (ret_req_o),
      .req_data_o  (ret_data_o),
      .allow_i     (ret_allow_i),
      .gnt_i       (ret_gnt_i),
      .req2_o      (ret2_req_o),
      .req2_data_o (ret2_data_o),
      .allow2_i    (ret2_allow_i),
      .gnt2_i      (ret2_gnt_i)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_pend_q <= '0;
      unreserve_q  <= '0;
    end else begin
      grant_pend_q <= grant_pend;
      unreserve_q  <= unreserve;
    end
  end

  // ===========================================================================
  // Ingress arbiters and slice link output register
  // ===========================================================================

  logic [NumPorts-1:0] req_busy_unused;
  logic [NumPorts-1:0] req_allow;
  logic [NumPorts-1:0] req_held;

  // A core at its share of the rejection store is held here alone, so its REQs wait in its own
  // port buffer. I/O is never rejected and never held.
  assign req_held        = NumPorts'(req_hold);
  assign req_src_allow_o = req_allow & ~req_held;

  crw_xbar_out_single #(
      .data_t     (req_flit_t),
      .NumIn      (NumPorts),
      .CreditWidth(CreditWidth)
  ) u_req_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (req_src_req_i),
      .data_i        (req_src_data_i),
      .last_i        ('1),
      .gnt_o         (req_src_gnt_o),
      .allow_o       (req_allow),
      .busy_o        (req_busy_unused),
      .cut_i         ('0),
      .enable_i      (1'b1),
      .sink_i        (1'b0),
      .credit_i      (req_credit_q),
      .credit_count_o(req_credit_count),
      .valid_o       (req_valid),
      .data_o        (req_flit)
  );

  logic                        rsp_valid;
  rsp_flit_t                   rsp_flit;
  logic      [   NumPorts-1:0] rsp_busy_unused;
  logic      [CreditWidth-1:0] rsp_count_unused;

  crw_xbar_out_single #(
      .data_t     (rsp_flit_t),
      .NumIn      (NumPorts),
      .CreditWidth(CreditWidth)
  ) u_rsp_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (rsp_src_req_i),
      .data_i        (rsp_src_data_i),
      .last_i        ('1),
      .gnt_o         (rsp_src_gnt_o),
      .allow_o       (rsp_src_allow_o),
      .busy_o        (rsp_busy_unused),
      .cut_i         ('0),
      .enable_i      (1'b1),
      .sink_i        (1'b0),
      .credit_i      (rsp_credit_q),
      .credit_count_o(rsp_count_unused),
      .valid_o       (rsp_valid),
      .data_o        (rsp_flit)
  );

  logic                        dat_valid;
  dat_flit_t                   dat_flit;
  logic      [CreditWidth-1:0] dat_count_unused;

  crw_xbar_out_single #(
      .data_t     (dat_flit_t),
      .NumIn      (NumPorts),
      .CreditWidth(CreditWidth)
  ) u_dat_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (dat_src_req_i),
      .data_i        (dat_src_data_i),
      .last_i        (dat_src_last_i),
      .gnt_o         (dat_src_gnt_o),
      .allow_o       (dat_src_allow_o),
      .busy_o        (dat_src_busy_o),
      .cut_i         (dat_src_cut_i),
      .enable_i      (1'b1),
      .sink_i        (1'b0),
      .credit_i      (dat_credit_q),
      .credit_count_o(dat_count_unused),
      .valid_o       (dat_valid),
      .data_o        (dat_flit)
  );

  always_comb begin
    link_o            = '0;
    link_o.req_valid  = req_valid;
    link_o.req        = req_flit;
    link_o.rsp_valid  = rsp_valid;
    link_o.rsp        = rsp_flit;
    link_o.dat_valid  = dat_valid;
    link_o.dat        = dat_flit;
    link_o.snp_credit = snp_credit;
    link_o.rsp_credit = rsp_return_q;
    link_o.dat_credit = dat_return_q;
    link_o.grant_pend = grant_pend_q;
    link_o.unreserve  = unreserve_q;
  end

  logic unused_link;
  assign unused_link = ^{rsp_last_unused, rsp_req2_unused, rsp_data2_unused, rsp_last2_unused,
                         rsp_consumed_unused, dat_consumed_unused, rsp_cut_unused, dat_cut_unused,
                         req_busy_unused, rsp_busy_unused, rsp_count_unused, dat_count_unused,
                         snp_q.targets};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.rsp_valid |-> int'(link_i.rsp.tgt) < NumPorts);
  a_dat_to_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.dat_valid |-> int'(link_i.dat.tgt) < NumPorts);
  a_held_source_silent :
  assert property (@(posedge clk) disable iff (!rst_n) (req_src_gnt_o & req_held) == '0);
  a_no_traffic_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.snp_valid || link_i.rsp_valid || link_i.dat_valid |-> link_i.init_done);

  // Entries that the slice has sent and not yet had back, per port
  // One bit above the deeper buffer, so an overrun shows before the count wraps
  localparam int unsigned HeldWidth = $clog2(((DatDepth > RspDepth) ? DatDepth : RspDepth) + 1) + 1;

  logic [HeldWidth-1:0] rsp_held_q     [NumPorts];
  logic [HeldWidth-1:0] dat_held_q     [NumPorts];
  int                   rsp_held_total;
  int                   dat_held_total;
  int                   rsp_held_tgt;
  int                   dat_held_tgt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        rsp_held_q[port] <= '0;
        dat_held_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        rsp_held_q[port] <= rsp_held_q[port] +
                            HeldWidth'(link_i.rsp_valid && int'(link_i.rsp.tgt) == port) -
                            HeldWidth'(rsp_return_q[port]);
        dat_held_q[port] <= dat_held_q[port] +
                            HeldWidth'(link_i.dat_valid && int'(link_i.dat.tgt) == port) -
                            HeldWidth'(dat_return_q[port]);
      end
    end
  end

  always_comb begin
    rsp_held_total = 0;
    dat_held_total = 0;
    rsp_held_tgt   = 0;
    dat_held_tgt   = 0;
    for (int port = 0; port < NumPorts; port++) begin
      rsp_held_total += int'(rsp_held_q[port]);
      dat_held_total += int'(dat_held_q[port]);
      if (int'(link_i.rsp.tgt) == port) begin
        rsp_held_tgt = int'(rsp_held_q[port]);
      end
      if (int'(link_i.dat.tgt) == port) begin
        dat_held_tgt = int'(dat_held_q[port]);
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_held_check
    a_rsp_held_cap :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_held_q[port]) <= int'(RspCap));
    a_dat_held_cap :
    assert property (@(posedge clk) disable iff (!rst_n) int'(dat_held_q[port]) <= int'(DatCap));
  end
  a_rsp_held_depth :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held_total <= int'(RspDepth));
  a_dat_held_depth :
  assert property (@(posedge clk) disable iff (!rst_n) dat_held_total <= int'(DatDepth));

  // Every arrival must find a free entry, so the slice sends only into room it has counted
  a_rsp_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.rsp_valid |-> rsp_held_total < int'(RspDepth) &&
                   rsp_held_tgt < int'(RspCap));
  a_dat_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.dat_valid |-> dat_held_total < int'(DatDepth) &&
                   dat_held_tgt < int'(DatCap));
  if (NumPorts < MaxPorts) begin : g_port_range
    a_credit_to_port :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rsp_return_q[MaxPorts-1:NumPorts] == '0 &&
                     dat_return_q[MaxPorts-1:NumPorts] == '0);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
