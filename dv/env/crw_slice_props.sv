// =============================================================================
// crw_slice_props.sv : Line order and completion checks bound into each slice
// =============================================================================

module crw_slice_props
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg     = CrwCfgFull,
    localparam int unsigned NumTrk  = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo,
    localparam int unsigned NumAck  = Cfg.AckWait
) (
    input logic                    clk,
    input logic                    rst_n,
    input slice_in_t               link_i,
    input slice_out_t              link_o,
    input core_vec_t               disabled_i,
    // tracker requests and rejections
    input logic                    req_valid_i,
    input req_flit_t               req_i,
    input logic                    rej_valid_i,
    input req_flit_t  [NumTrk-1:0] trk_req_i,
    // tracker and CompAck-wait entries
    input logic       [NumTrk-1:0] busy_i,
    input logic       [NumTrk-1:0] passed_i,
    input logic       [       3:0] state_i    [NumTrk],
    input line_addr_t              line_i     [NumTrk],
    input logic       [NumAck-1:0] ack_live_i,
    input line_addr_t              ack_line_i [NumAck]
);

  localparam int unsigned NumVic = Cfg.TrkVic;
  localparam int unsigned Sources = MaxCores << TxnIdWidth;

  localparam logic [3:0] StateFree = 4'd0;
  localparam logic [3:0] StatePass = 4'd6;
  localparam logic [3:0] StateVic = 4'd9;

  // ===========================================================================
  // Issued victims
  // ===========================================================================

  logic [NumVic-1:0] vic_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_issued_q <= '0;
    end else begin
      for (int k = 0; k < NumVic; k++) begin
        if (state_i[VicBase+k] == StatePass) begin
          vic_issued_q[k] <= 1'b1;
        end else if ((state_i[VicBase+k] == StateFree) || (state_i[VicBase+k] == StateVic)) begin
          vic_issued_q[k] <= 1'b0;
        end
      end
    end
  end

  // An issued victim never shares its line with a passed tracker or a
  // CompAck-wait entry
  logic victim_order_ok;

  always_comb begin
    victim_order_ok = 1'b1;
    for (int k = 0; k < NumVic; k++) begin
      if (busy_i[VicBase+k] && vic_issued_q[k]) begin
        for (int i = 0; i < VicBase; i++) begin
          if (busy_i[i] && passed_i[i] && (line_i[i] == line_i[VicBase+k])) begin
            victim_order_ok = 1'b0;
          end
        end
        for (int a = 0; a < NumAck; a++) begin
          if (ack_live_i[a] && (ack_line_i[a] == line_i[VicBase+k])) begin
            victim_order_ok = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Outstanding core requests
  // ===========================================================================

  typedef logic [$clog2(Sources)-1:0] source_t;

  logic      [Sources-1:0] open_q;
  logic      [Sources-1:0] atomic_q;

  logic                    accept;
  source_t                 accept_key;
  logic                    rsp_end;
  logic                    rsp_dbid_only;
  source_t                 rsp_key;
  logic                    dat_end;
  source_t                 dat_key;
  logic                    fwd_end;
  source_t                 fwd_key;
  req_flit_t               fwd_req;

  function automatic source_t key_of(node_id_t src, txn_id_t txn);
    return source_t'({src[CoreIdxWidth-1:0], txn});
  endfunction

  assign accept = req_valid_i && !rej_valid_i && (req_i.src < node_id_t'(MaxCores)) &&
                  !disabled_i[req_i.src[CoreIdxWidth-1:0]];
  assign accept_key = key_of(req_i.src, req_i.txn);

  // DBID ends a WriteBack or EvictClean but only asks for the operand of an Atomic
  assign rsp_key = key_of(link_o.rsp.tgt, link_o.rsp.txn);
  assign rsp_end = link_o.rsp_valid && (link_o.rsp.tgt < node_id_t'(MaxCores)) &&
                   ((link_o.rsp.op == RspComp) || (link_o.rsp.op == RspDbid));
  assign rsp_dbid_only = (link_o.rsp.op == RspDbid) && atomic_q[rsp_key];

  assign dat_key = key_of(link_o.dat.tgt, link_o.dat.txn);
  assign dat_end = link_o.dat_valid && link_o.dat.last && (link_o.dat.op == DatCompData) &&
                   (link_o.dat.tgt < node_id_t'(MaxCores));

  // A forwarded CompData ends the request of the tracker that the SnpResp names
  assign fwd_req = trk_req_i[link_i.rsp.dbid];
  assign fwd_key = key_of(fwd_req.src, fwd_req.txn);
  assign fwd_end = link_i.rsp_valid && (link_i.rsp.op == RspSnpResp) && link_i.rsp.fwded &&
                   (link_i.rsp.src < node_id_t'(MaxCores)) &&
                   !disabled_i[link_i.rsp.src[CoreIdxWidth-1:0]] &&
                   (int'(link_i.rsp.dbid) < VicBase) && (fwd_req.src < node_id_t'(MaxCores));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      atomic_q <= '0;
    end else begin
      if (rsp_end && !rsp_dbid_only) begin
        open_q[rsp_key] <= 1'b0;
      end
      if (dat_end) begin
        open_q[dat_key] <= 1'b0;
      end
      if (fwd_end) begin
        open_q[fwd_key] <= 1'b0;
      end
      if (accept) begin
        open_q[accept_key]   <= 1'b1;
        atomic_q[accept_key] <= (req_i.op == ReqAtomic);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_victim_order :
  assert property (@(posedge clk) disable iff (!rst_n) victim_order_ok);
  a_comp_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_end |-> open_q[rsp_key]);
  a_comp_dat_open :
  assert property (@(posedge clk) disable iff (!rst_n) dat_end |-> open_q[dat_key]);
  a_comp_fwd_open :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_end |-> open_q[fwd_key]);
  a_comp_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rsp_end && !rsp_dbid_only) + 32'(dat_end) + 32'(fwd_end) <= 1 ||
      (rsp_key != dat_key && rsp_key != fwd_key && dat_key != fwd_key));

endmodule

bind crw_slice crw_slice_props #(
    .Cfg(Cfg)
) u_slice_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_i     (link_i),
    .link_o     (link_o),
    .disabled_i (disabled),
    .req_valid_i(req_valid),
    .req_i      (req),
    .rej_valid_i(rej_valid),
    .trk_req_i  (u_trk.req_q),
    .busy_i     (u_trk.busy_vec),
    .passed_i   (u_trk.passed_q),
    .state_i    (u_trk.state_q),
    .line_i     (u_trk.trk_line),
    .ack_live_i (u_trk.u_ackw.valid_q),
    .ack_line_i (u_trk.u_ackw.line_q)
);
