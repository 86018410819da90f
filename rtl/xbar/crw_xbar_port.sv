// =============================================================================
// crw_xbar_port.sv : Crossbar stages of one core or I/O port
// =============================================================================

module crw_xbar_port
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg         = CrwCfgFull,
    parameter  type         port_in_t   = crw_pkg::port_in_t,
    parameter  type         port_out_t  = crw_pkg::port_out_t,
    parameter  bit          HasSnp      = 1'b1,
    parameter  int unsigned CreditWidth = 5,
    localparam int unsigned NumPorts    = Cfg.NumCores + Cfg.NumIo,
    localparam int unsigned NumSlices   = Cfg.NumSlices,
    localparam int unsigned NumRspSrc   = 3 * NumSlices,
    localparam int unsigned NumDatSrc   = NumSlices + NumPorts
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  port_in_t                  port_i,
    output port_out_t                 port_o,
    input  logic                      init_done_i,
    // every slice treats the core of this port as snoop-disabled, registered
    input  logic                      disabled_i,
    // REQ toward the slices
    output logic      [NumSlices-1:0] req_req_o,
    output req_flit_t                 req_data_o,
    input  logic      [NumSlices-1:0] req_allow_i,
    input  logic                      req_gnt_i,
    // RSP toward the slices
    output logic      [NumSlices-1:0] rsp_req_o,
    output rsp_flit_t                 rsp_data_o,
    input  logic      [NumSlices-1:0] rsp_allow_i,
    input  logic                      rsp_gnt_i,
    // DAT toward the slices
    output logic      [NumSlices-1:0] dat_req_o,
    output dat_flit_t                 dat_data_o,
    output logic                      dat_last_o,
    input  logic      [NumSlices-1:0] dat_allow_i,
    input  logic      [NumSlices-1:0] dat_busy_i,
    input  logic                      dat_gnt_i,
    output logic      [NumSlices-1:0] dat_cut_o,
    // forwarded CompData toward the ports
    output logic      [ NumPorts-1:0] fwd_req_o,
    output dat_flit_t                 fwd_data_o,
    output logic                      fwd_last_o,
    input  logic      [ NumPorts-1:0] fwd_allow_i,
    input  logic      [ NumPorts-1:0] fwd_busy_i,
    input  logic                      fwd_gnt_i,
    output logic      [ NumPorts-1:0] fwd_cut_o,
    // SNP output, one source per slice
    input  logic      [NumSlices-1:0] snp_src_req_i,
    input  snp_flit_t                 snp_src_data_i [NumSlices],
    output logic      [NumSlices-1:0] snp_src_allow_o,
    output logic      [NumSlices-1:0] snp_src_gnt_o,
    // RSP output, slices, then the first and then the second register of each retry manager
    input  logic      [NumRspSrc-1:0] rsp_src_req_i,
    input  rsp_flit_t                 rsp_src_data_i [NumRspSrc],
    output logic      [NumRspSrc-1:0] rsp_src_allow_o,
    output logic      [NumRspSrc-1:0] rsp_src_gnt_o,
    // DAT output, slices then ports, with secondary offers from the slices
    input  logic      [NumDatSrc-1:0] dat_src_req_i,
    input  dat_flit_t                 dat_src_data_i [NumDatSrc],
    input  logic      [NumDatSrc-1:0] dat_src_last_i,
    output logic      [NumDatSrc-1:0] dat_src_gnt_o,
    input  logic      [NumDatSrc-1:0] dat_src_req2_i,
    input  dat_flit_t                 dat_src_data2_i[NumDatSrc],
    input  logic      [NumDatSrc-1:0] dat_src_last2_i,
    input  logic      [NumDatSrc-1:0] dat_src_alt_i,
    output logic      [NumDatSrc-1:0] dat_src_gnt2_o,
    output logic      [NumDatSrc-1:0] dat_src_allow_o,
    output logic      [NumDatSrc-1:0] dat_src_busy_o,
    input  logic      [NumDatSrc-1:0] dat_src_cut_i
);

  localparam int unsigned FwdDepth = xbar_fwd_depth(Cfg);

  // ===========================================================================
  // Port register
  // ===========================================================================

  logic                      req_valid_q;
  req_flit_t                 req_q;
  logic      [NumSlices-1:0] req_dest_q;
  logic                      rsp_valid_q;
  rsp_flit_t                 rsp_q;
  logic      [NumSlices-1:0] rsp_dest_q;
  logic                      dat_valid_q;
  logic                      fwd_valid_q;
  dat_flit_t                 dat_q;
  logic      [NumSlices-1:0] dat_dest_q;
  logic      [ NumPorts-1:0] fwd_dest_q;
  logic                      snp_credit_q;
  logic                      rsp_credit_q;
  logic                      dat_credit_q;

  // Destinations are decoded ahead of the register, so the arbitration cycle starts from a
  // one-hot destination
  logic      [NumSlices-1:0] req_dest_d;
  logic      [NumSlices-1:0] rsp_dest_d;
  logic      [NumSlices-1:0] dat_dest_d;
  logic      [ NumPorts-1:0] fwd_dest_d;
  logic                      is_fwd;

  // Forwards exist only at core ports. DAT for a node that is neither a port nor a slice, and
  // DAT from a bridge to a port, go to the slice of the target's low bits, which flags it.
  assign is_fwd = HasSnp && (int'(port_i.dat.tgt) < NumPorts);

  always_comb begin
    req_dest_d = '0;
    req_dest_d[slice_hash(port_i.req.addr)] = 1'b1;
    rsp_dest_d = '0;
    rsp_dest_d[port_i.rsp.tgt[SliceIdWidth-1:0]] = 1'b1;
    dat_dest_d = '0;
    dat_dest_d[port_i.dat.tgt[SliceIdWidth-1:0]] = 1'b1;
    fwd_dest_d = '0;
    if (int'(port_i.dat.tgt) < NumPorts) begin
      fwd_dest_d[port_i.dat.tgt] = 1'b1;
    end
  end

  // A disabled core may still forward data for a snoop that the home has already answered for
  // it, and that data would reach a requester that no longer waits for it. Every forwarded beat
  // of a disabled core is dropped here and its credit returned. A forward whose first beat got
  // through is closed by the destination's output instead.
  logic fwd_drop;
  logic [CreditWidth-1:0] drop_owed_q;
  logic drop_credit;

  assign fwd_drop = port_i.dat_valid && is_fwd && disabled_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      req_dest_q   <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_dest_q   <= '0;
      dat_valid_q  <= 1'b0;
      fwd_valid_q  <= 1'b0;
      dat_dest_q   <= '0;
      fwd_dest_q   <= '0;
      snp_credit_q <= 1'b0;
      rsp_credit_q <= 1'b0;
      dat_credit_q <= 1'b0;
    end else begin
      req_valid_q  <= port_i.req_valid;
      req_dest_q   <= req_dest_d;
      rsp_valid_q  <= port_i.rsp_valid;
      rsp_dest_q   <= rsp_dest_d;
      dat_valid_q  <= port_i.dat_valid && !is_fwd;
      fwd_valid_q  <= port_i.dat_valid && is_fwd && !fwd_drop;
      dat_dest_q   <= dat_dest_d;
      fwd_dest_q   <= fwd_dest_d;
      snp_credit_q <= port_i.snp_credit;
      rsp_credit_q <= port_i.rsp_credit;
      dat_credit_q <= port_i.dat_credit;
    end
  end

  always_ff @(posedge clk) begin
    req_q <= port_i.req;
    rsp_q <= port_i.rsp;
    dat_q <= port_i.dat;
  end

  // ===========================================================================
  // Ingress buffers and credit returns
  // ===========================================================================

  logic                 req_last_unused;
  logic                 rsp_last_unused;
  logic [NumSlices-1:0] req_cut_unused;
  logic [NumSlices-1:0] rsp_cut_unused;
  logic                 req_credit;
  logic                 rsp_credit;
  logic                 dat_credit;
  logic                 fwd_credit;

  // No credit leaves before every slice has finished its reset walk
  crw_xbar_in_single #(
      .data_t (req_flit_t),
      .Depth  (Cfg.XbarReqDepth),
      .NumDest(NumSlices)
  ) u_req_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .arrival_valid_i(req_valid_q),
      .arrival_i      (req_q),
      .arrival_dest_i (req_dest_q),
      .arrival_last_i (1'b1),
      .allow_i        (req_allow_i),
      .busy_i         ('0),
      .req_o          (req_req_o),
      .req_data_o     (req_data_o),
      .req_last_o     (req_last_unused),
      .gnt_i          (req_gnt_i),
      .credit_enable_i(init_done_i),
      .credit_o       (req_credit),
      .stop_i         (1'b0),
      .cut_o          (req_cut_unused)
  );

  crw_xbar_in_single #(
      .data_t (rsp_flit_t),
      .Depth  (Cfg.XbarRspDepth),
      .NumDest(NumSlices)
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
      .credit_enable_i(init_done_i),
      .credit_o       (rsp_credit),
      .stop_i         (1'b0),
      .cut_o          (rsp_cut_unused)
  );

  // DAT for the home and forwarded CompData have buffers and credits of their own, so a
  // forward destination that stops consuming never holds back what the core owes the home
  crw_xbar_in_single #(
      .data_t (dat_flit_t),
      .Depth  (Cfg.XbarDatDepth),
      .NumDest(NumSlices)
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
      .credit_enable_i(init_done_i),
      .credit_o       (dat_credit),
      .stop_i         (disabled_i),
      .cut_o          (dat_cut_o)
  );

  if (HasSnp) begin : g_fwd
    crw_xbar_in_single #(
        .data_t (dat_flit_t),
        .Depth  (FwdDepth),
        .NumDest(NumPorts)
    ) u_fwd_in (
        .clk            (clk),
        .rst_n          (rst_n),
        .arrival_valid_i(fwd_valid_q),
        .arrival_i      (dat_q),
        .arrival_dest_i (fwd_dest_q),
        .arrival_last_i (dat_q.last),
        .allow_i        (fwd_allow_i),
        .busy_i         (fwd_busy_i),
        .req_o          (fwd_req_o),
        .req_data_o     (fwd_data_o),
        .req_last_o     (fwd_last_o),
        .gnt_i          (fwd_gnt_i),
        .credit_enable_i(init_done_i),
        .credit_o       (fwd_credit),
        .stop_i         (disabled_i),
        .cut_o          (fwd_cut_o)
    );
  end else begin : g_no_fwd
    assign fwd_req_o  = '0;
    assign fwd_data_o = '0;
    assign fwd_last_o = 1'b1;
    assign fwd_credit = 1'b0;
    assign fwd_cut_o  = '0;

    logic unused_fwd;
    assign unused_fwd = ^{fwd_valid_q, fwd_dest_q, fwd_allow_i, fwd_busy_i, fwd_gnt_i};
  end

  // ===========================================================================
  // Egress arbiters and port output register
  // ===========================================================================

  // A disabled core may be hung and return no credit. Its three outputs therefore take
  // whatever the crossbar holds for it without a credit and send nothing, so no buffer or other
  // port waits on it. The credits it returns from then on are ignored.

  logic      snp_valid;
  snp_flit_t snp_flit;

  if (HasSnp) begin : g_snp
    logic [  NumSlices-1:0] snp_busy_unused;
    logic [CreditWidth-1:0] snp_count_unused;

    crw_xbar_out_single #(
        .data_t     (snp_flit_t),
        .NumIn      (NumSlices),
        .CreditWidth(CreditWidth)
    ) u_snp_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_i         (snp_src_req_i),
        .data_i        (snp_src_data_i),
        .last_i        ('1),
        .gnt_o         (snp_src_gnt_o),
        .allow_o       (snp_src_allow_o),
        .busy_o        (snp_busy_unused),
        .cut_i         ('0),
        .enable_i      (1'b1),
        .sink_i        (disabled_i),
        .credit_i      (snp_credit_q),
        .credit_count_o(snp_count_unused),
        .valid_o       (snp_valid),
        .data_o        (snp_flit)
    );
  end else begin : g_no_snp
    // I/O bridges are never snooped
    assign snp_src_allow_o = '0;
    assign snp_src_gnt_o   = '0;
    assign snp_valid       = 1'b0;
    assign snp_flit        = '0;

    logic unused_snp;
    always_comb begin
      unused_snp = ^snp_src_req_i;
      for (int slice = 0; slice < NumSlices; slice++) begin
        unused_snp ^= ^snp_src_data_i[slice];
      end
    end
  end

  logic                        rsp_valid;
  rsp_flit_t                   rsp_flit;
  logic      [  NumRspSrc-1:0] rsp_busy_unused;
  logic      [CreditWidth-1:0] rsp_count_unused;

  crw_xbar_out_single #(
      .data_t     (rsp_flit_t),
      .NumIn      (NumRspSrc),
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
      .sink_i        (disabled_i),
      .credit_i      (rsp_credit_q),
      .credit_count_o(rsp_count_unused),
      .valid_o       (rsp_valid),
      .data_o        (rsp_flit)
  );

  logic                        dat_valid;
  dat_flit_t                   dat_flit;
  dat_flit_t                   dat_fill;
  logic      [CreditWidth-1:0] dat_count_unused;

  // Closing beat of a forward cut by its disabled sender, made from the first beat that the
  // output register still holds
  always_comb begin
    dat_fill        = dat_flit;
    dat_fill.beat   = 1'b1;
    dat_fill.last   = 1'b1;
    dat_fill.poison = 1'b1;
    dat_fill.data   = '0;
  end

  crw_xbar_out #(
      .data_t     (dat_flit_t),
      .NumIn      (NumDatSrc),
      .CreditWidth(CreditWidth),
      .NumSecond  (NumSlices),
      .Fill       (1'b1)
  ) u_dat_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (dat_src_req_i),
      .data_i        (dat_src_data_i),
      .last_i        (dat_src_last_i),
      .gnt_o         (dat_src_gnt_o),
      .req2_i        (dat_src_req2_i),
      .data2_i       (dat_src_data2_i),
      .last2_i       (dat_src_last2_i),
      .alt_i         (dat_src_alt_i),
      .gnt2_o        (dat_src_gnt2_o),
      .allow_o       (dat_src_allow_o),
      .busy_o        (dat_src_busy_o),
      .cut_i         (dat_src_cut_i),
      .fill_i        (dat_fill),
      .enable_i      (1'b1),
      .sink_i        (disabled_i),
      .credit_i      (dat_credit_q),
      .credit_count_o(dat_count_unused),
      .valid_o       (dat_valid),
      .data_o        (dat_flit)
  );

  always_comb begin
    port_o            = '0;
    port_o.snp_valid  = snp_valid;
    port_o.snp        = snp_flit;
    port_o.rsp_valid  = rsp_valid;
    port_o.rsp        = rsp_flit;
    port_o.dat_valid  = dat_valid;
    port_o.dat        = dat_flit;
    port_o.req_credit = req_credit;
    port_o.rsp_credit = rsp_credit;
    port_o.dat_credit = dat_credit;
    port_o.fwd_credit = fwd_credit || drop_credit;
  end

  // Credits of dropped beats leave in cycles where the forward buffer returns none
  assign drop_credit = !fwd_credit && init_done_i && (drop_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_owed_q <= '0;
    end else begin
      drop_owed_q <= drop_owed_q + CreditWidth'(fwd_drop) - CreditWidth'(drop_credit);
    end
  end

  logic unused_port;
  assign unused_port = ^{req_last_unused, rsp_last_unused, req_cut_unused, rsp_cut_unused,
                         rsp_busy_unused, rsp_count_unused, dat_count_unused, snp_credit_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_to_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_i.rsp_valid |-> int'(port_i.rsp.tgt) >= NodeSliceBase);
  a_drop_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(drop_owed_q) <= FwdDepth);
  // Bridges never forward
  a_fwd_from_core :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_i.dat_valid && int'(port_i.dat.tgt) < NumPorts |-> HasSnp);
  a_dat_to_node :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_i.dat_valid |-> int'(port_i.dat.tgt) < NumPorts ||
                                         int'(port_i.dat.tgt) >= NodeSliceBase);
  /* verilator lint_on SYNCASYNCNET */

endmodule
