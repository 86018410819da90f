// =============================================================================
// crw_xbar.sv : Crossbar between requester ports and slices
// =============================================================================

module crw_xbar
  import crw_pkg::*;
#(
    parameter cfg_t Cfg         = CrwCfgFull,
    parameter type  port_in_t   = crw_pkg::port_in_t,
    parameter type  port_out_t  = crw_pkg::port_out_t,
    parameter type  slice_in_t  = crw_pkg::slice_in_t,
    parameter type  slice_out_t = crw_pkg::slice_out_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  port_in_t   core_in_i  [ Cfg.NumCores],
    output port_out_t  core_out_o [ Cfg.NumCores],
    input  port_in_t   io_in_i    [    Cfg.NumIo],
    output port_out_t  io_out_o   [    Cfg.NumIo],
    output slice_in_t  slice_in_o [Cfg.NumSlices],
    input  slice_out_t slice_out_i[Cfg.NumSlices],
    // cores that each slice treats as snoop-disabled
    input  core_vec_t  disabled_i [Cfg.NumSlices]
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumPorts = Cfg.NumCores + Cfg.NumIo;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumRspSrc = 3 * NumSlices;
  localparam int unsigned NumDatSrc = NumSlices + NumPorts;
  localparam int unsigned CreditWidth = 5;

  // ===========================================================================
  // Port view: cores first, then I/O bridges
  // ===========================================================================

  port_in_t  port_in [NumPorts];
  port_out_t port_out[NumPorts];

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      port_in[core]    = core_in_i[core];
      core_out_o[core] = port_out[core];
    end
    for (int io = 0; io < Cfg.NumIo; io++) begin
      port_in[NumCores+io] = io_in_i[io];
      io_out_o[io]         = port_out[NumCores+io];
    end
  end

  // Port credits wait for the reset walk of every slice
  logic [NumSlices-1:0] slice_init_done;
  logic                 init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &slice_init_done;
    end
  end

  // Cores that every slice treats as snoop-disabled
  core_vec_t disabled_all;
  core_vec_t disabled_all_q;

  always_comb begin
    disabled_all = '1;
    for (int slice = 0; slice < NumSlices; slice++) begin
      disabled_all &= disabled_i[slice];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_all_q <= '0;
    end else begin
      disabled_all_q <= disabled_all;
    end
  end

  // ===========================================================================
  // Fabric signals
  // ===========================================================================

  // Port ingress units
  logic      [ NumSlices-1:0] up_req_req     [ NumPorts];
  req_flit_t                  up_req_data    [ NumPorts];
  logic      [ NumSlices-1:0] up_req_allow   [ NumPorts];
  logic      [  NumPorts-1:0] up_req_gnt;
  logic      [ NumSlices-1:0] up_rsp_req     [ NumPorts];
  rsp_flit_t                  up_rsp_data    [ NumPorts];
  logic      [ NumSlices-1:0] up_rsp_allow   [ NumPorts];
  logic      [  NumPorts-1:0] up_rsp_gnt;
  logic      [ NumSlices-1:0] up_dat_req     [ NumPorts];
  dat_flit_t                  up_dat_data    [ NumPorts];
  logic      [  NumPorts-1:0] up_dat_last;
  logic      [ NumSlices-1:0] up_dat_allow   [ NumPorts];
  logic      [ NumSlices-1:0] up_dat_busy    [ NumPorts];
  logic      [  NumPorts-1:0] up_dat_gnt;
  logic      [ NumSlices-1:0] up_dat_cut     [ NumPorts];
  logic      [  NumPorts-1:0] up_fwd_req     [ NumPorts];
  dat_flit_t                  up_fwd_data    [ NumPorts];
  logic      [  NumPorts-1:0] up_fwd_last;
  logic      [  NumPorts-1:0] up_fwd_allow   [ NumPorts];
  logic      [  NumPorts-1:0] up_fwd_busy    [ NumPorts];
  logic      [  NumPorts-1:0] up_fwd_gnt;
  logic      [  NumPorts-1:0] up_fwd_cut     [ NumPorts];

  // Slice egress units
  logic      [  NumCores-1:0] dn_snp_req     [NumSlices];
  snp_flit_t                  dn_snp_data    [NumSlices];
  logic      [  NumCores-1:0] dn_snp_allow   [NumSlices];
  logic      [  NumCores-1:0] dn_snp_gnt     [NumSlices];
  logic      [  NumPorts-1:0] dn_rsp_req     [NumSlices];
  logic      [  NumPorts-1:0] dn_rsp_allow   [NumSlices];
  logic      [ NumSlices-1:0] dn_rsp_gnt;
  logic      [  NumPorts-1:0] dn_ret_req     [NumSlices];
  logic      [  NumPorts-1:0] dn_ret_allow   [NumSlices];
  logic      [ NumSlices-1:0] dn_ret_gnt;
  logic      [  NumPorts-1:0] dn_ret2_req    [NumSlices];
  logic      [  NumPorts-1:0] dn_ret2_allow  [NumSlices];
  logic      [ NumSlices-1:0] dn_ret2_gnt;
  logic      [  NumPorts-1:0] dn_dat_req     [NumSlices];
  logic      [  NumPorts-1:0] dn_dat_req2    [NumSlices];
  logic      [ NumSlices-1:0] dn_dat_gnt2;
  logic      [  NumPorts-1:0] dn_dat_allow   [NumSlices];
  logic      [  NumPorts-1:0] dn_dat_busy    [NumSlices];
  logic      [ NumSlices-1:0] dn_dat_gnt;

  // Sources of the port outputs, shared by every port
  rsp_flit_t                  src_rsp_data   [NumRspSrc];
  dat_flit_t                  src_dat_data   [NumDatSrc];
  logic      [ NumDatSrc-1:0] src_dat_last;
  dat_flit_t                  src_dat_data2  [NumDatSrc];
  logic      [ NumDatSrc-1:0] src_dat_last2;
  logic      [ NumDatSrc-1:0] src_dat_alt;

  // Port output units
  logic      [ NumSlices-1:0] po_snp_req     [ NumPorts];
  logic      [ NumSlices-1:0] po_snp_allow   [ NumPorts];
  logic      [ NumSlices-1:0] po_snp_gnt     [ NumPorts];
  logic      [ NumRspSrc-1:0] po_rsp_req     [ NumPorts];
  logic      [ NumRspSrc-1:0] po_rsp_allow   [ NumPorts];
  logic      [ NumRspSrc-1:0] po_rsp_gnt     [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_req     [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_allow   [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_busy    [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_gnt     [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_req2    [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_gnt2    [ NumPorts];
  logic      [ NumDatSrc-1:0] po_dat_cut     [ NumPorts];

  // Slice output units
  logic      [  NumPorts-1:0] so_req_req     [NumSlices];
  logic      [  NumPorts-1:0] so_req_allow   [NumSlices];
  logic      [  NumPorts-1:0] so_req_gnt     [NumSlices];
  logic      [  NumPorts-1:0] so_rsp_req     [NumSlices];
  logic      [  NumPorts-1:0] so_rsp_allow   [NumSlices];
  logic      [  NumPorts-1:0] so_rsp_gnt     [NumSlices];
  logic      [  NumPorts-1:0] so_dat_req     [NumSlices];
  logic      [  NumPorts-1:0] so_dat_allow   [NumSlices];
  logic      [  NumPorts-1:0] so_dat_busy    [NumSlices];
  logic      [  NumPorts-1:0] so_dat_gnt     [NumSlices];
  logic      [  NumPorts-1:0] so_dat_cut     [NumSlices];

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    crw_xbar_port #(
        .Cfg        (Cfg),
        .port_in_t  (port_in_t),
        .port_out_t (port_out_t),
        .HasSnp     (port < NumCores),
        .CreditWidth(CreditWidth)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_i          (port_in[port]),
        .port_o          (port_out[port]),
        .init_done_i     (init_done_q),
        .disabled_i      ((port < NumCores) && disabled_all_q[port%NumCores]),
        .req_req_o       (up_req_req[port]),
        .req_data_o      (up_req_data[port]),
        .req_allow_i     (up_req_allow[port]),
        .req_gnt_i       (up_req_gnt[port]),
        .rsp_req_o       (up_rsp_req[port]),
        .rsp_data_o      (up_rsp_data[port]),
        .rsp_allow_i     (up_rsp_allow[port]),
        .rsp_gnt_i       (up_rsp_gnt[port]),
        .dat_req_o       (up_dat_req[port]),
        .dat_data_o      (up_dat_data[port]),
        .dat_last_o      (up_dat_last[port]),
        .dat_allow_i     (up_dat_allow[port]),
        .dat_busy_i      (up_dat_busy[port]),
        .dat_gnt_i       (up_dat_gnt[port]),
        .dat_cut_o       (up_dat_cut[port]),
        .fwd_req_o       (up_fwd_req[port]),
        .fwd_data_o      (up_fwd_data[port]),
        .fwd_last_o      (up_fwd_last[port]),
        .fwd_allow_i     (up_fwd_allow[port]),
        .fwd_busy_i      (up_fwd_busy[port]),
        .fwd_gnt_i       (up_fwd_gnt[port]),
        .fwd_cut_o       (up_fwd_cut[port]),
        .snp_src_req_i   (po_snp_req[port]),
        .snp_src_data_i  (dn_snp_data),
        .snp_src_allow_o (po_snp_allow[port]),
        .snp_src_gnt_o   (po_snp_gnt[port]),
        .rsp_src_req_i   (po_rsp_req[port]),
        .rsp_src_data_i  (src_rsp_data),
        .rsp_src_allow_o (po_rsp_allow[port]),
        .rsp_src_gnt_o   (po_rsp_gnt[port]),
        .dat_src_req_i   (po_dat_req[port]),
        .dat_src_data_i  (src_dat_data),
        .dat_src_last_i  (src_dat_last),
        .dat_src_gnt_o   (po_dat_gnt[port]),
        .dat_src_req2_i  (po_dat_req2[port]),
        .dat_src_data2_i (src_dat_data2),
        .dat_src_last2_i (src_dat_last2),
        .dat_src_alt_i   (src_dat_alt),
        .dat_src_gnt2_o  (po_dat_gnt2[port]),
        .dat_src_allow_o (po_dat_allow[port]),
        .dat_src_busy_o  (po_dat_busy[port]),
        .dat_src_cut_i   (po_dat_cut[port])
    );
  end

  // ===========================================================================
  // Slice links
  // ===========================================================================

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_link
    crw_xbar_link #(
        .Cfg        (Cfg),
        .slice_in_t (slice_in_t),
        .slice_out_t(slice_out_t),
        .CreditWidth(CreditWidth)
    ) u_link (
        .clk            (clk),
        .rst_n          (rst_n),
        .slice_id_i     (SliceIdWidth'(slice)),
        .link_o         (slice_in_o[slice]),
        .link_i         (slice_out_i[slice]),
        .init_done_o    (slice_init_done[slice]),
        .disabled_i     (disabled_i[slice][NumCores-1:0]),
        .snp_req_o      (dn_snp_req[slice]),
        .snp_data_o     (dn_snp_data[slice]),
        .snp_allow_i    (dn_snp_allow[slice]),
        .snp_gnt_i      (dn_snp_gnt[slice]),
        .rsp_req_o      (dn_rsp_req[slice]),
        .rsp_data_o     (src_rsp_data[slice]),
        .rsp_allow_i    (dn_rsp_allow[slice]),
        .rsp_gnt_i      (dn_rsp_gnt[slice]),
        .ret_req_o      (dn_ret_req[slice]),
        .ret_data_o     (src_rsp_data[NumSlices+slice]),
        .ret_allow_i    (dn_ret_allow[slice]),
        .ret_gnt_i      (dn_ret_gnt[slice]),
        .ret2_req_o     (dn_ret2_req[slice]),
        .ret2_data_o    (src_rsp_data[2*NumSlices+slice]),
        .ret2_allow_i   (dn_ret2_allow[slice]),
        .ret2_gnt_i     (dn_ret2_gnt[slice]),
        .dat_req_o      (dn_dat_req[slice]),
        .dat_data_o     (src_dat_data[slice]),
        .dat_last_o     (src_dat_last[slice]),
        .dat_gnt_i      (dn_dat_gnt[slice]),
        .dat_req2_o     (dn_dat_req2[slice]),
        .dat_data2_o    (src_dat_data2[slice]),
        .dat_last2_o    (src_dat_last2[slice]),
        .dat_gnt2_i     (dn_dat_gnt2[slice]),
        .dat_allow_i    (dn_dat_allow[slice]),
        .dat_busy_i     (dn_dat_busy[slice]),
        .req_src_req_i  (so_req_req[slice]),
        .req_src_data_i (up_req_data),
        .req_src_allow_o(so_req_allow[slice]),
        .req_src_gnt_o  (so_req_gnt[slice]),
        .rsp_src_req_i  (so_rsp_req[slice]),
        .rsp_src_data_i (up_rsp_data),
        .rsp_src_allow_o(so_rsp_allow[slice]),
        .rsp_src_gnt_o  (so_rsp_gnt[slice]),
        .dat_src_req_i  (so_dat_req[slice]),
        .dat_src_data_i (up_dat_data),
        .dat_src_last_i (up_dat_last),
        .dat_src_allow_o(so_dat_allow[slice]),
        .dat_src_busy_o (so_dat_busy[slice]),
        .dat_src_gnt_o  (so_dat_gnt[slice]),
        .dat_src_cut_i  (so_dat_cut[slice])
    );
  end

  // ===========================================================================
  // Requests to the outputs
  // ===========================================================================

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        so_req_req[slice][port] = up_req_req[port][slice];
        so_rsp_req[slice][port] = up_rsp_req[port][slice];
        so_dat_req[slice][port] = up_dat_req[port][slice];
        so_dat_cut[slice][port] = up_dat_cut[port][slice];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        po_snp_req[port][slice]           = (port < NumCores) ? dn_snp_req[slice][port] : 1'b0;
        po_rsp_req[port][slice]           = dn_rsp_req[slice][port];
        po_rsp_req[port][NumSlices+slice] = dn_ret_req[slice][port];
        po_rsp_req[port][2*NumSlices+slice] = dn_ret2_req[slice][port];
        po_dat_req[port][slice]           = dn_dat_req[slice][port];
        po_dat_req2[port][slice]          = dn_dat_req2[slice][port];
        po_dat_cut[port][slice]           = 1'b0;
      end
      for (int src = 0; src < NumPorts; src++) begin
        po_dat_req[port][NumSlices+src]  = up_fwd_req[src][port];
        po_dat_req2[port][NumSlices+src] = 1'b0;
        po_dat_cut[port][NumSlices+src]  = up_fwd_cut[src][port];
      end
    end
  end

  always_comb begin
    for (int src = 0; src < NumPorts; src++) begin
      src_dat_data[NumSlices+src]  = up_fwd_data[src];
      src_dat_last[NumSlices+src]  = up_fwd_last[src];
      src_dat_data2[NumSlices+src] = '0;
      src_dat_last2[NumSlices+src] = 1'b1;
    end
  end

  // Slices with a secondary DAT offer somewhere
  always_comb begin
    src_dat_alt = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      src_dat_alt[slice] = (dn_dat_req2[slice] != '0);
    end
  end

  // ===========================================================================
  // Output state back to the inputs
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        up_req_allow[port][slice] = so_req_allow[slice][port];
        up_rsp_allow[port][slice] = so_rsp_allow[slice][port];
        up_dat_allow[port][slice] = so_dat_allow[slice][port];
      end
      for (int dest = 0; dest < NumPorts; dest++) begin
        up_fwd_allow[port][dest] = po_dat_allow[dest][NumSlices+port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        up_dat_busy[port][slice] = so_dat_busy[slice][port];
      end
      for (int dest = 0; dest < NumPorts; dest++) begin
        up_fwd_busy[port][dest] = po_dat_busy[dest][NumSlices+port];
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int core = 0; core < NumCores; core++) begin
        dn_snp_allow[slice][core] = po_snp_allow[core][slice];
      end
      for (int port = 0; port < NumPorts; port++) begin
        dn_rsp_allow[slice][port] = po_rsp_allow[port][slice];
        dn_ret_allow[slice][port] = po_rsp_allow[port][NumSlices+slice];
        dn_ret2_allow[slice][port] = po_rsp_allow[port][2*NumSlices+slice];
        dn_dat_allow[slice][port] = po_dat_allow[port][slice];
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        dn_dat_busy[slice][port] = po_dat_busy[port][slice];
      end
    end
  end

  // ===========================================================================
  // Grants back to the inputs
  // ===========================================================================

  // Every input requests one output per cycle, so the OR over outputs is its grant
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      up_req_gnt[port] = 1'b0;
      up_rsp_gnt[port] = 1'b0;
      up_dat_gnt[port] = 1'b0;
      up_fwd_gnt[port] = 1'b0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        up_req_gnt[port] |= so_req_gnt[slice][port];
        up_rsp_gnt[port] |= so_rsp_gnt[slice][port];
        up_dat_gnt[port] |= so_dat_gnt[slice][port];
      end
      for (int dest = 0; dest < NumPorts; dest++) begin
        up_fwd_gnt[port] |= po_dat_gnt[dest][NumSlices+port];
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      dn_rsp_gnt[slice] = 1'b0;
      dn_ret_gnt[slice] = 1'b0;
      dn_ret2_gnt[slice] = 1'b0;
      dn_dat_gnt[slice] = 1'b0;
      for (int core = 0; core < NumCores; core++) begin
        dn_snp_gnt[slice][core] = po_snp_gnt[core][slice];
      end
      for (int port = 0; port < NumPorts; port++) begin
        dn_rsp_gnt[slice] |= po_rsp_gnt[port][slice];
        dn_ret_gnt[slice] |= po_rsp_gnt[port][NumSlices+slice];
        dn_ret2_gnt[slice] |= po_rsp_gnt[port][2*NumSlices+slice];
        dn_dat_gnt[slice] |= po_dat_gnt[port][slice];
      end
    end
  end

  // Secondary grants, which may come in the same cycle as the primary grant
  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      dn_dat_gnt2[slice] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        dn_dat_gnt2[slice] |= po_dat_gnt2[port][slice];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    a_no_credit_before_init :
    assert property (@(posedge clk) disable iff (!rst_n)
                     port_out[port].req_credit || port_out[port].rsp_credit ||
                     port_out[port].dat_credit || port_out[port].fwd_credit |-> init_done_q);
    if (port >= NumCores) begin : g_io
      a_io_never_snooped :
      assert property (@(posedge clk) disable iff (!rst_n) !port_out[port].snp_valid);
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Node IDs of the ports must stay below the slice nodes
  if (NumPorts > NodeSliceBase || NumSlices > MaxSlices || NumCores > MaxCores) begin : g_bad_cfg
    $error("crw_xbar: configuration does not fit the node ID map");
  end

endmodule
