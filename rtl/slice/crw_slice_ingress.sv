// =============================================================================
// crw_slice_ingress.sv : Slice link input, WriteData beats and credits
// =============================================================================

module crw_slice_ingress
  import crw_pkg::*;
#(
    parameter cfg_t Cfg        = CrwCfgFull,
    parameter type  slice_in_t = crw_pkg::slice_in_t,
    parameter type  req_t      = crw_pkg::req_flit_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            init_done_i,
    input  core_vec_t       disabled_i,
    input  slice_in_t       link_i,
    // requests to the tracker
    output logic            req_valid_o,
    output req_t            req_o,
    // CompAck
    output logic            ack_valid_o,
    output node_id_t        ack_src_o,
    output txn_id_t         ack_txn_o,
    output dbid_t           ack_dbid_o,
    // snoop answers to the snoop engine
    output logic            snp_rsp_valid_o,
    output logic            snp_dat_valid_o,
    input  logic            snp_dat_accept_i,
    // messages that are dropped, per channel (REQ, RSP, DAT)
    output logic      [2:0] prot_valid_o,
    output logic      [7:0] prot_code_o     [3],
    // WriteData beats into the ingress buffer
    output logic            ibuf_wr_valid_o,
    output dbid_t           ibuf_wr_idx_o,
    output logic            ibuf_wr_beat_o,
    output beat_t           ibuf_wr_data_o,
    output beat_be_t        ibuf_wr_be_o,
    output logic            ibuf_wr_poison_o,
    // WriteData line complete
    output logic            wdata_valid_o,
    output dbid_t           wdata_trk_o,
    output logic            wdata_cancel_o,
    // trackers that wait for WriteData, and WriteData that none waits for
    input  dbid_vec_t       wdata_wait_i,
    output logic            wdata_unexp_o,
    // credits returned to the crossbar
    output logic            req_credit_o,
    output logic            rsp_credit_o,
    output logic            dat_credit_o
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;

  localparam logic [7:0] CodeOpcode = 8'd1;
  localparam logic [7:0] CodeMisaligned = 8'd2;
  localparam logic [7:0] CodeDisabled = 8'd4;

  // Request not allowed from its node, passed on as an undefined opcode
  localparam req_op_e OpRefused = req_op_e'(4'hF);

  function automatic logic from_disabled(node_id_t src, core_vec_t off);
    return (src < node_id_t'(MaxCores)) && off[src[CoreIdxWidth-1:0]];
  endfunction

  // Opcodes that each kind of node sends
  function automatic logic op_allowed(req_op_e op, node_id_t src);
    logic from_core;
    logic from_io;
    logic core_op;
    logic io_op;
    from_core = src < node_id_t'(MaxCores);
    from_io = (src >= node_id_t'(NodeIoBase)) && (src < node_id_t'(NodeIoBase + MaxIo));
    core_op = (op == ReqReadShared) || (op == ReqReadUnique) || (op == ReqCleanUnique) ||
              (op == ReqWriteBack) || (op == ReqEvictClean) || (op == ReqAtomic);
    io_op = (op == ReqReadOnce) || (op == ReqWriteUniqueFull) || (op == ReqWriteUniquePtl);
    return (from_core && core_op) || (from_io && io_op);
  endfunction

  // ===========================================================================
  // Requests and responses
  // ===========================================================================

  // Every message of a snoop-disabled core is dropped, and its credit is still returned
  logic req_dis;
  logic rsp_dis;
  logic dat_dis;
  logic rsp_known;
  logic dat_known;

  assign req_dis = link_i.req_valid && from_disabled(link_i.req.src, disabled_i);
  assign rsp_dis = link_i.rsp_valid && from_disabled(link_i.rsp.src, disabled_i);
  assign dat_dis = link_i.dat_valid && from_disabled(link_i.dat.src, disabled_i);

  // A request refused at the port takes the error Comp pass of an undefined
  // opcode, so it gets no DBID and no tracker waits for its WriteData
  logic req_refused;

  assign req_refused = !op_allowed(link_i.req.op, link_i.req.src);

  assign req_valid_o = link_i.req_valid && !req_dis;

  always_comb begin
    req_o = link_i.req;
    if (req_refused) begin
      req_o.op = OpRefused;
    end
  end

  assign ack_valid_o = link_i.rsp_valid && !rsp_dis && (link_i.rsp.op == RspCompAck);
  assign ack_src_o = link_i.rsp.src;
  assign ack_txn_o = link_i.rsp.txn;
  assign ack_dbid_o = link_i.rsp.dbid;

  assign snp_rsp_valid_o = link_i.rsp_valid && !rsp_dis && (link_i.rsp.op == RspSnpResp);
  assign snp_dat_valid_o = link_i.dat_valid && !dat_dis && (link_i.dat.op == DatSnpRespData);

  assign rsp_known = (link_i.rsp.op == RspCompAck) || (link_i.rsp.op == RspSnpResp);
  assign dat_known = (link_i.dat.op == DatWriteData) || (link_i.dat.op == DatSnpRespData);

  // A refused request or bad atomic is logged as it arrives, under the lowest code
  logic req_atom_bad;
  logic req_code_opcode;

  assign req_atom_bad = (link_i.req.op == ReqAtomic) && !atom_ok(link_i.req);
  assign req_code_opcode = req_refused ||
                           ((link_i.req.op == ReqAtomic) && !atom_op_known(link_i.req));

  assign prot_valid_o[0] = link_i.req_valid && (req_dis || req_refused || req_atom_bad);
  assign prot_code_o[0] = req_code_opcode ? CodeOpcode :
                          (req_atom_bad ? CodeMisaligned : CodeDisabled);
  assign prot_valid_o[1] = rsp_dis || (link_i.rsp_valid && !rsp_known);
  assign prot_code_o[1] = rsp_dis ? CodeDisabled : CodeOpcode;
  assign prot_valid_o[2] = (dat_dis && link_i.dat.last) || (link_i.dat_valid && !dat_known &&
                                                            link_i.dat.last);
  assign prot_code_o[2] = dat_dis ? CodeDisabled : CodeOpcode;

  // ===========================================================================
  // WriteData
  // ===========================================================================

  localparam int unsigned TrkWidth = $clog2(NumTrk);

  logic                wdata_in;
  logic                wdata_expected;
  logic                wdata_beat;
  logic [TrkWidth-1:0] beat_idx;
  logic [  NumTrk-1:0] first_seen_q;
  logic [  NumTrk-1:0] first_cancel_q;

  // WriteData for a tracker that has sent no DBID is dropped and logged on its last beat
  assign wdata_in         = link_i.dat_valid && !dat_dis && (link_i.dat.op == DatWriteData);
  assign wdata_expected   = wdata_wait_i[link_i.dat.dbid];
  assign wdata_beat       = wdata_in && wdata_expected;
  assign wdata_unexp_o    = wdata_in && !wdata_expected && link_i.dat.last;

  assign beat_idx         = TrkWidth'(link_i.dat.dbid);

  // SnpRespData lands in the line of the tracker that sent the snoop
  assign ibuf_wr_valid_o  = wdata_beat || (snp_dat_valid_o && snp_dat_accept_i);
  assign ibuf_wr_idx_o    = link_i.dat.dbid;
  assign ibuf_wr_beat_o   = link_i.dat.beat;
  assign ibuf_wr_data_o   = link_i.dat.data;
  assign ibuf_wr_be_o     = link_i.dat.be;
  assign ibuf_wr_poison_o = link_i.dat.poison;

  // Beats counted per tracker; the line is complete on its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q   <= '0;
      first_cancel_q <= '0;
      wdata_valid_o  <= 1'b0;
      wdata_trk_o    <= '0;
      wdata_cancel_o <= 1'b0;
    end else begin
      wdata_valid_o <= wdata_beat && link_i.dat.last;
      if (wdata_beat) begin
        if (link_i.dat.last) begin
          first_seen_q[beat_idx] <= 1'b0;
          wdata_trk_o            <= link_i.dat.dbid;
          wdata_cancel_o         <= link_i.dat.cancel || (link_i.dat.beat && first_cancel_q[beat_idx]);
        end else begin
          first_seen_q[beat_idx]   <= 1'b1;
          first_cancel_q[beat_idx] <= link_i.dat.cancel;
        end
      end
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  crw_credit_init #(
      .Depth(Cfg.XbarReqDepth)
  ) u_req_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (init_done_i),
      .consumed_i(link_i.req_valid),
      .credit_o  (req_credit_o)
  );

  crw_credit_init #(
      .Depth(Cfg.XbarRspDepth)
  ) u_rsp_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (init_done_i),
      .consumed_i(link_i.rsp_valid),
      .credit_o  (rsp_credit_o)
  );

  crw_credit_init #(
      .Depth(Cfg.XbarDatDepth)
  ) u_dat_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (init_done_i),
      .consumed_i(link_i.dat_valid),
      .credit_o  (dat_credit_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Credit returns and pending grants are taken by the slice egress and the tracker
  logic unused_link;
  assign unused_link = ^{link_i.snp_credit, link_i.rsp_credit, link_i.dat_credit, link_i.grant_pend,
                         link_i.unreserve};

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_wdata_index :
  assert property (@(posedge clk) disable iff (!rst_n) wdata_beat |-> int'(link_i.dat.dbid) < NumTrk);
  // The WriteData of an atomic is beat 0 alone
  a_wdata_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wdata_beat && link_i.dat.beat |-> first_seen_q[beat_idx]);
  a_wdata_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wdata_beat && link_i.dat.beat |-> link_i.dat.last);
  a_snp_data_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snp_dat_valid_o |-> link_i.dat.beat == link_i.dat.last);
  a_no_traffic_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_i.req_valid || link_i.rsp_valid || link_i.dat_valid |-> init_done_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
