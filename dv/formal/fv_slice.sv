// =============================================================================
// fv_slice.sv : One slice with abstract cores and memory
// =============================================================================

module fv_slice
  import crw_pkg::*;
#(
    // Completion bound, and the answer bounds that it assumes when Prompt is set
    parameter  int unsigned Bound       = 64,
    parameter  bit          Prompt      = 1'b0,
    parameter  int unsigned CoreBound   = 2,
    parameter  int unsigned MemBound    = 2,
    // Cores and lines that send requests, from core 0 and line 0
    parameter  int unsigned ReqCores    = 2,
    parameter  int unsigned ReqLines    = 2,
    // Cover point checked as never reached (0 for none), so that its trace fails
    parameter  int unsigned Reach       = 0,
    localparam cfg_t        Cfg         = CrwCfgFormal,
    localparam int unsigned Cores       = 2,
    localparam int unsigned Lines       = 2,
    localparam int unsigned NumTrk      = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned VicBase     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo,
    localparam int unsigned AgeWidth    = 8,
    localparam int unsigned SfSetWidth  = $clog2(Cfg.SfSets),
    localparam int unsigned SfTagWidth  = LineAddrWidth - SfSetWidth,
    localparam int unsigned StimWidth   = 128,
    localparam int unsigned MemSlots    = 4,
    localparam int unsigned MemIdxWidth = $clog2(MemSlots)
) (
    input logic                 clk,
    input logic [StimWidth-1:0] stim_i
);

  typedef logic [AgeWidth-1:0] age_t;

  typedef enum logic [2:0] {
    ReqIdle    = 3'd0,
    ReqSent    = 3'd1,
    ReqRetried = 3'd2,
    ReqAck     = 3'd3,
    ReqData    = 3'd4
  } req_state_e;

  // Two lines of LLC set 0 and filter set 0 that hash to slice 0
  localparam addr_t LineAddr[Lines] = '{48'h0000_0000_0000, 48'h0000_0000_1200};

  localparam node_id_t SliceNode = node_id_t'(NodeSliceBase);

  function automatic pool_e pool_of(req_op_e op);
    return ((op == ReqWriteBack) || (op == ReqEvictClean)) ? PoolWb : PoolGen;
  endfunction

  function automatic txn_id_t txn_of(int unsigned line, logic gen);
    return txn_id_t'({gen, 1'(line)});
  endfunction

  // ===========================================================================
  // Reset for the first cycle
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Stimulus fields
  // ===========================================================================

  logic       req_go;
  logic [1:0] req_core;
  logic       req_line;
  logic [2:0] req_pick;
  logic       rsp_go;
  logic       rsp_kind;
  logic [1:0] rsp_core;
  logic       rsp_line;
  logic       dat_go;
  logic       dat_kind;
  logic [1:0] dat_core;
  logic       dat_line;
  logic       dat_next;
  logic       drop_go;
  logic [1:0] drop_core;
  logic       drop_line;
  logic       mem_r_go;
  logic       mem_b_go;
  logic       store_go;
  logic [1:0] store_core;
  logic       store_line;

  assign req_go    = stim_i[0];
  assign req_core  = stim_i[2:1];
  assign req_line  = stim_i[3];
  assign req_pick  = stim_i[6:4];
  assign rsp_go    = stim_i[7];
  assign rsp_kind  = stim_i[8];
  assign rsp_core  = stim_i[10:9];
  assign rsp_line  = stim_i[11];
  assign dat_go    = stim_i[12];
  assign dat_kind  = stim_i[13];
  assign dat_core  = stim_i[15:14];
  assign dat_line  = stim_i[16];
  assign dat_next  = stim_i[17];
  assign drop_go   = stim_i[18];
  assign drop_core = stim_i[20:19];
  assign drop_line = stim_i[21];
  assign mem_r_go  = stim_i[22];
  assign mem_b_go  = stim_i[23];
  assign store_go   = stim_i[24];
  assign store_core = stim_i[26:25];
  assign store_line = stim_i[27];

  // Link credits that the abstract crossbar may return, one bit per port
  port_vec_t rsp_free_go;
  port_vec_t dat_free_go;

  assign rsp_free_go = stim_i[28+:MaxPorts];
  assign dat_free_go = stim_i[28+MaxPorts+:MaxPorts];

  // ===========================================================================
  // Slice under test
  // ===========================================================================

  slice_in_t                    link_in;
  slice_out_t                   link_out;
  axi_req_t                     mem_req;
  axi_rsp_t                     mem_rsp;
  part_cfg_t                    part_cfg  [NumPartsMax];
  ras_ctl_t                     ras_ctl;
  slice_sts_t                   sts;
  logic       [NumErrLanes-1:0] err_valid;
  err_evt_t                     err_evt   [NumErrLanes];
  err_lost_t                    err_lost  [  NumErrSrc];

  always_comb begin
    for (int part = 0; part < NumPartsMax; part++) begin
      part_cfg[part] = PartCfgReset;
    end
  end

  assign ras_ctl = '0;

  crw_slice #(
      .Cfg(Cfg)
  ) u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   ('0),
      .link_i       (link_in),
      .link_o       (link_out),
      .mem_axi_req_o(mem_req),
      .mem_axi_rsp_i(mem_rsp),
      .part_cfg_i   (part_cfg),
      .ras_ctl_i    (ras_ctl),
      .sts_o        (sts),
      .err_valid_o  (err_valid),
      .err_evt_o    (err_evt),
      .err_lost_o   (err_lost)
  );

  // ===========================================================================
  // Credits in both directions
  // ===========================================================================

  localparam int unsigned LinkWidth = 3;

  typedef logic [LinkWidth-1:0] link_count_t;

  // Credits that the slice has returned for its REQ, RSP and DAT inputs
  logic        [3:0] req_cred_q;
  logic        [3:0] rsp_cred_q;
  logic        [3:0] dat_cred_q;
  // SNP credits still owed to the slice, which the abstract crossbar sinks at once
  logic        [3:0] snp_owed_q;
  // RSP and DAT entries of each port that the abstract crossbar has taken and
  // not yet credited. It may keep any port's credits for ever, and returns
  // them at once in the bounded run.
  link_count_t       rsp_held_q [MaxPorts];
  link_count_t       dat_held_q [MaxPorts];
  port_vec_t         rsp_free;
  port_vec_t         dat_free;
  port_vec_t         rsp_sent;
  port_vec_t         dat_sent;

  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      rsp_free[port] = (rsp_held_q[port] != '0) && (Prompt || rsp_free_go[port]);
      dat_free[port] = (dat_held_q[port] != '0) && (Prompt || dat_free_go[port]);
      rsp_sent[port] = link_out.rsp_valid && (link_out.rsp.tgt == node_id_t'(port));
      dat_sent[port] = link_out.dat_valid && (link_out.dat.tgt == node_id_t'(port));
    end
  end

  logic req_send;
  logic rsp_send;
  logic dat_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_cred_q <= '0;
      rsp_cred_q <= '0;
      dat_cred_q <= '0;
      snp_owed_q <= 4'(NumTrk);
      for (int port = 0; port < MaxPorts; port++) begin
        rsp_held_q[port] <= '0;
        dat_held_q[port] <= '0;
      end
    end else begin
      req_cred_q <= req_cred_q + 4'(link_out.req_credit) - 4'(req_send);
      rsp_cred_q <= rsp_cred_q + 4'(link_out.rsp_credit) - 4'(rsp_send);
      dat_cred_q <= dat_cred_q + 4'(link_out.dat_credit) - 4'(dat_send);
      snp_owed_q <= snp_owed_q + 4'(link_out.snp_valid) - 4'(snp_owed_q != '0);
      for (int port = 0; port < MaxPorts; port++) begin
        rsp_held_q[port] <= rsp_held_q[port] + LinkWidth'(rsp_sent[port]) -
                            LinkWidth'(rsp_free[port]);
        dat_held_q[port] <= dat_held_q[port] + LinkWidth'(dat_sent[port]) -
                            LinkWidth'(dat_free[port]);
      end
    end
  end

  // ===========================================================================
  // Abstract cores
  // ===========================================================================

  moesi_e           st_q            [        Cores] [Lines];
  req_state_e       req_q           [        Cores] [Lines];
  req_op_e          op_q            [        Cores] [Lines];
  logic             gen_q           [        Cores] [Lines];
  dbid_t            dbid_q          [        Cores] [Lines];
  logic             wb_q            [        Cores] [Lines];
  logic             cancel_q        [        Cores] [Lines];
  age_t             age_q           [        Cores] [Lines];
  age_t             owe_age_q       [        Cores] [Lines];
  // Pending snoop per core and line
  logic             snp_q           [        Cores] [Lines];
  snp_flit_t        snp_flit_q      [        Cores] [Lines];
  age_t             snp_age_q       [        Cores] [Lines];
  // SnpRespData owed after a SnpResp with copy
  logic             sdat_q          [        Cores] [Lines];
  dbid_t            sdat_htid_q     [        Cores] [Lines];
  moesi_e           sdat_state_q    [        Cores] [Lines];
  age_t             sdat_age_q      [        Cores] [Lines];

  // Retry manager: rejections not yet covered, and reservations not yet taken
  logic       [3:0] rej_cnt_q       [NumRetryPools];
  logic       [3:0] spare_q         [NumRetryPools];

  // Second beat of the DAT message in flight
  logic             dat_busy_q;
  dat_flit_t        dat_beat_q;
  logic             dat_done_wd_q;
  logic       [1:0] dat_done_core_q;
  logic             dat_done_line_q;

  // ===========================================================================
  // REQ choice
  // ===========================================================================

  req_op_e          new_op;
  logic             req_legal;
  logic             req_resend;
  req_flit_t        req_flit;

  always_comb begin
    case (req_pick)
      3'd0, 3'd5: new_op = ReqReadShared;
      3'd1, 3'd6: new_op = ReqReadUnique;
      3'd2:       new_op = ReqCleanUnique;
      3'd3:       new_op = ReqWriteBack;
      default:    new_op = ReqEvictClean;
    endcase
  end

  always_comb begin
    moesi_e     state;
    req_state_e rstate;
    state      = st_q[req_core[0]][req_line];
    rstate     = req_q[req_core[0]][req_line];
    req_resend = (rstate == ReqRetried) && (spare_q[pool_of(op_q[req_core[0]][req_line])] != '0);
    req_legal  = 1'b0;
    if (rstate == ReqIdle) begin
      case (new_op)
        ReqReadShared, ReqReadUnique: req_legal = (state == StI);
        ReqCleanUnique:               req_legal = (state == StS);
        ReqWriteBack:                 req_legal = (state == StM) || (state == StO);
        default:                      req_legal = (state == StE) || (state == StS);
      endcase
    end
    req_send         = req_go && (int'(req_core) < ReqCores) && (int'(req_line) < ReqLines) &&
                       (req_cred_q != '0) &&
                       (req_legal || req_resend);
    req_flit = '0;
    req_flit.op = req_resend ? op_q[req_core[0]][req_line] : new_op;
    req_flit.src = node_id_t'(req_core);
    req_flit.txn =
        txn_of(req_line, req_resend ? gen_q[req_core[0]][req_line] : !gen_q[req_core[0]][req_line]);
    req_flit.addr = LineAddr[req_line];
    req_flit.granted = req_resend;
  end

  // ===========================================================================
  // Snoop answers
  // ===========================================================================

  // Answer of a core in a state, as the snoop answer table gives it
  typedef struct packed {
    moesi_e final_state;
    logic   fwd;
    moesi_e fwd_state;
    logic   data;
  } answer_t;

  function automatic answer_t answer_of(snp_flit_t snp, moesi_e state);
    answer_t answer;
    logic    dirty;
    dirty              = (state == StM) || (state == StO);
    answer.final_state = state;
    answer.fwd         = 1'b0;
    answer.fwd_state   = StI;
    answer.data        = 1'b0;
    case (snp.op)
      SnpShared: begin
        if (state != StI) begin
          answer.final_state = StS;
        end
        if (dirty || (state == StE)) begin
          answer.fwd       = 1'b1;
          answer.fwd_state = StS;
          answer.data      = snp.copy;
          if (!snp.copy && dirty) begin
            answer.final_state = StO;
          end
        end
      end
      SnpUnique: begin
        answer.final_state = StI;
        if (dirty || (state == StE)) begin
          answer.fwd       = 1'b1;
          answer.fwd_state = dirty ? StM : StE;
        end
      end
      SnpOnce: begin
        if (dirty || (state == StE)) begin
          answer.fwd       = 1'b1;
          answer.fwd_state = StI;
        end
      end
      SnpInvalidate: begin
        answer.final_state = StI;
        answer.data        = dirty;
      end
      SnpClean: begin
        if (state != StI) begin
          answer.final_state = StS;
        end
        answer.data = dirty;
      end
      default: begin
        answer.final_state = StI;
      end
    endcase
    return answer;
  endfunction

  // ===========================================================================
  // RSP and DAT choices
  // ===========================================================================

  // In the bounded run a message that has waited its bound goes first
  logic       due_rsp_valid;
  logic [1:0] due_rsp_core;
  logic       due_rsp_line;
  logic       due_rsp_kind;
  logic       due_dat_valid;
  logic [1:0] due_dat_core;
  logic       due_dat_line;
  logic       due_dat_kind;

  always_comb begin
    due_rsp_valid = 1'b0;
    due_rsp_core  = '0;
    due_rsp_line  = 1'b0;
    due_rsp_kind  = 1'b0;
    due_dat_valid = 1'b0;
    due_dat_core  = '0;
    due_dat_line  = 1'b0;
    due_dat_kind  = 1'b0;
    for (int c = Cores - 1; c >= 0; c--) begin
      for (int l = Lines - 1; l >= 0; l--) begin
        if (snp_q[c][l] && (snp_age_q[c][l] >= age_t'(CoreBound))) begin
          due_rsp_valid = 1'b1;
          due_rsp_core  = 2'(c);
          due_rsp_line  = 1'(l);
          due_rsp_kind  = 1'b0;
        end
        if ((req_q[c][l] == ReqAck) && (owe_age_q[c][l] >= age_t'(CoreBound))) begin
          due_rsp_valid = 1'b1;
          due_rsp_core  = 2'(c);
          due_rsp_line  = 1'(l);
          due_rsp_kind  = 1'b1;
        end
        if ((req_q[c][l] == ReqData) && (owe_age_q[c][l] >= age_t'(CoreBound))) begin
          due_dat_valid = 1'b1;
          due_dat_core  = 2'(c);
          due_dat_line  = 1'(l);
          due_dat_kind  = 1'b0;
        end
        if (sdat_q[c][l] && (sdat_age_q[c][l] >= age_t'(CoreBound))) begin
          due_dat_valid = 1'b1;
          due_dat_core  = 2'(c);
          due_dat_line  = 1'(l);
          due_dat_kind  = 1'b1;
        end
      end
    end
  end

  logic            rsp_pick_kind;
  logic      [1:0] rsp_pick_core;
  logic            rsp_pick_line;
  logic            rsp_is_snp;
  logic            rsp_is_ack;
  rsp_flit_t       rsp_flit;
  answer_t         answer;

  always_comb begin
    logic take;
    take          = Prompt && due_rsp_valid;
    rsp_pick_kind = take ? due_rsp_kind : rsp_kind;
    rsp_pick_core = take ? due_rsp_core : rsp_core;
    rsp_pick_line = take ? due_rsp_line : rsp_line;
    rsp_is_snp    = 1'b0;
    rsp_is_ack    = 1'b0;
    answer        = '0;
    rsp_flit      = '0;
    if (int'(rsp_pick_core) < Cores) begin
      rsp_is_snp = !rsp_pick_kind && snp_q[rsp_pick_core[0]][rsp_pick_line];
      rsp_is_ack = rsp_pick_kind && (req_q[rsp_pick_core[0]][rsp_pick_line] == ReqAck);
      answer = answer_of(snp_flit_q[rsp_pick_core[0]][rsp_pick_line],
                         st_q[rsp_pick_core[0]][rsp_pick_line]);
    end
    rsp_send     = (rsp_go || take) && (rsp_cred_q != '0) && (rsp_is_snp || rsp_is_ack);
    rsp_flit.src = node_id_t'(rsp_pick_core);
    rsp_flit.tgt = SliceNode;
    if (rsp_is_snp) begin
      rsp_flit.op    = RspSnpResp;
      rsp_flit.dbid  = snp_flit_q[rsp_pick_core[0]][rsp_pick_line].htid;
      rsp_flit.state = answer.final_state;
      rsp_flit.fwded = answer.fwd;
      rsp_flit.copy  = answer.data;
    end else begin
      rsp_flit.op   = RspCompAck;
      rsp_flit.txn  = txn_of(rsp_pick_line, gen_q[rsp_pick_core[0]][rsp_pick_line]);
      rsp_flit.dbid = dbid_q[rsp_pick_core[0]][rsp_pick_line];
    end
  end

  // WriteData or SnpRespData, beat 0 first and beat 1 before any other DAT message
  logic            dat_pick_kind;
  logic      [1:0] dat_pick_core;
  logic            dat_pick_line;
  logic            dat_start;
  dat_flit_t       dat_flit;

  always_comb begin
    logic take;
    take          = Prompt && due_dat_valid;
    dat_pick_kind = take ? due_dat_kind : dat_kind;
    dat_pick_core = take ? due_dat_core : dat_core;
    dat_pick_line = take ? due_dat_line : dat_line;
    dat_start     = 1'b0;
    dat_flit      = '0;
    if (!dat_busy_q && (int'(dat_pick_core) < Cores)) begin
      dat_start = dat_pick_kind ? sdat_q[dat_pick_core[0]][dat_pick_line] :
                                  (req_q[dat_pick_core[0]][dat_pick_line] == ReqData);
    end
    dat_flit.src = node_id_t'(dat_pick_core);
    dat_flit.tgt = SliceNode;
    dat_flit.be  = '1;
    if (dat_pick_kind) begin
      dat_flit.op    = DatSnpRespData;
      dat_flit.dbid  = sdat_htid_q[dat_pick_core[0]][dat_pick_line];
      dat_flit.state = sdat_state_q[dat_pick_core[0]][dat_pick_line];
    end else begin
      dat_flit.op     = DatWriteData;
      dat_flit.txn    = txn_of(dat_pick_line, gen_q[dat_pick_core[0]][dat_pick_line]);
      dat_flit.dbid   = dbid_q[dat_pick_core[0]][dat_pick_line];
      dat_flit.cancel = cancel_q[dat_pick_core[0]][dat_pick_line];
    end
    if (dat_busy_q) begin
      dat_send = (dat_next || Prompt) && (dat_cred_q != '0);
      dat_flit = dat_beat_q;
    end else begin
      dat_send = (dat_go || take) && (dat_cred_q != '0) && dat_start;
    end
  end

  always_comb begin
    link_in            = '0;
    link_in.req_valid  = req_send;
    link_in.req        = req_flit;
    link_in.rsp_valid  = rsp_send;
    link_in.rsp        = rsp_flit;
    link_in.dat_valid  = dat_send;
    link_in.dat        = dat_flit;
    link_in.snp_credit = (snp_owed_q != '0);
    link_in.rsp_credit = rsp_free;
    link_in.dat_credit = dat_free;
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      link_in.grant_pend[pool] = (rej_cnt_q[pool] != '0);
    end
  end

  // ===========================================================================
  // Messages from the slice
  // ===========================================================================

  logic out_rsp_core;
  logic out_rsp_line;
  logic out_rsp_match;
  logic out_dat_core;
  logic out_dat_line;
  logic out_dat_match;
  logic rej_core;
  logic rej_line;
  logic rej_match;
  logic snp_line;
  logic snp_addr_ok;

  assign out_rsp_core = link_out.rsp.tgt[0];
  assign out_rsp_line = link_out.rsp.txn[0];
  assign out_rsp_match = (int'(link_out.rsp.tgt) < Cores) &&
                         (req_q[out_rsp_core][out_rsp_line] == ReqSent) &&
                         (link_out.rsp.txn == txn_of(
      out_rsp_line, gen_q[out_rsp_core][out_rsp_line]
  ));
  assign out_dat_core = link_out.dat.tgt[0];
  assign out_dat_line = link_out.dat.txn[0];
  assign out_dat_match = (int'(link_out.dat.tgt) < Cores) &&
                         (req_q[out_dat_core][out_dat_line] == ReqSent) &&
                         (link_out.dat.txn == txn_of(
      out_dat_line, gen_q[out_dat_core][out_dat_line]
  ));
  assign rej_core = link_out.rej.src[0];
  assign rej_line = link_out.rej.txn[0];
  // A request can be rejected in the cycle it arrives
  logic rej_now;

  assign rej_now       = req_send && (req_core[0] == rej_core) && (req_line == rej_line) &&
                         (req_flit.txn == link_out.rej.txn) &&
                         (link_out.rej.pool == pool_of(
      req_flit.op
  ));
  assign rej_match     = (int'(link_out.rej.src) < Cores) &&
                         (rej_now ||
                          ((req_q[rej_core][rej_line] == ReqSent) &&
                           (link_out.rej.txn == txn_of(
      rej_line, gen_q[rej_core][rej_line]
  )) && (link_out.rej.pool == pool_of(
      op_q[rej_core][rej_line]
  ))));
  assign snp_line      = (link_out.snp.flit.addr[AddrWidth-1:LineOffWidth] ==
                          LineAddr[1][AddrWidth-1:LineOffWidth]);
  assign snp_addr_ok   = (link_out.snp.flit.addr[AddrWidth-1:LineOffWidth] ==
                          LineAddr[0][AddrWidth-1:LineOffWidth]) || snp_line;

  // Forwarded CompData reaches the requester with the owner's SnpResp
  logic fwd_valid;
  logic fwd_core;
  logic fwd_line;
  logic fwd_match;

  assign fwd_valid = rsp_send && rsp_is_snp && answer.fwd;
  assign fwd_core = snp_flit_q[rsp_pick_core[0]][rsp_pick_line].fwd_tgt[0];
  assign fwd_line = rsp_pick_line;
  assign fwd_match = (int'(snp_flit_q[rsp_pick_core[0]][rsp_pick_line].fwd_tgt) < Cores) &&
                     (req_q[fwd_core][fwd_line] == ReqSent) &&
                     (snp_flit_q[rsp_pick_core[0]][rsp_pick_line].fwd_txn ==
                      txn_of(
      fwd_line, gen_q[fwd_core][fwd_line]
  ));

  logic out_comp;
  logic out_cdata;

  assign out_comp  = link_out.rsp_valid && ((link_out.rsp.op == RspComp) ||
                                            (link_out.rsp.op == RspDbid));
  assign out_cdata = link_out.dat_valid && (link_out.dat.op == DatCompData);

  // ===========================================================================
  // Core state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Cores; c++) begin
        for (int l = 0; l < Lines; l++) begin
          st_q[c][l]         <= StI;
          req_q[c][l]        <= ReqIdle;
          op_q[c][l]         <= ReqReadShared;
          gen_q[c][l]        <= 1'b0;
          dbid_q[c][l]       <= '0;
          wb_q[c][l]         <= 1'b0;
          cancel_q[c][l]     <= 1'b0;
          age_q[c][l]        <= '0;
          owe_age_q[c][l]    <= '0;
          snp_q[c][l]        <= 1'b0;
          snp_flit_q[c][l]   <= '0;
          snp_age_q[c][l]    <= '0;
          sdat_q[c][l]       <= 1'b0;
          sdat_htid_q[c][l]  <= '0;
          sdat_state_q[c][l] <= StI;
          sdat_age_q[c][l]   <= '0;
        end
      end
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        rej_cnt_q[pool] <= '0;
        spare_q[pool]   <= '0;
      end
      dat_busy_q      <= 1'b0;
      dat_beat_q      <= '0;
      dat_done_wd_q   <= 1'b0;
      dat_done_core_q <= '0;
      dat_done_line_q <= 1'b0;
    end else begin

      // Ages
      for (int c = 0; c < Cores; c++) begin
        for (int l = 0; l < Lines; l++) begin
          if ((req_q[c][l] == ReqSent) && (age_q[c][l] != '1)) begin
            age_q[c][l] <= age_q[c][l] + 1'b1;
          end
          if (((req_q[c][l] == ReqAck) || (req_q[c][l] == ReqData)) &&
              (owe_age_q[c][l] != '1)) begin
            owe_age_q[c][l] <= owe_age_q[c][l] + 1'b1;
          end
          if (snp_q[c][l] && (snp_age_q[c][l] != '1)) begin
            snp_age_q[c][l] <= snp_age_q[c][l] + 1'b1;
          end
          if (sdat_q[c][l] && (sdat_age_q[c][l] != '1)) begin
            sdat_age_q[c][l] <= sdat_age_q[c][l] + 1'b1;
          end
        end
      end

      // Silent drop of a clean line, never under a CleanUnique
      if (drop_go && (int'(drop_core) < Cores) &&
          ((st_q[drop_core[0]][drop_line] == StS) || (st_q[drop_core[0]][drop_line] == StE)) &&
          !wb_q[drop_core[0]][drop_line] &&
          !((req_q[drop_core[0]][drop_line] != ReqIdle) &&
            (op_q[drop_core[0]][drop_line] == ReqCleanUnique))) begin
        st_q[drop_core[0]][drop_line] <= StI;
      end

      // Store to an exclusive line
      if (store_go && (int'(store_core) < Cores) && (st_q[store_core[0]][store_line] == StE) &&
          (req_q[store_core[0]][store_line] != ReqSent)) begin
        st_q[store_core[0]][store_line] <= StM;
      end

      // Request sent
      if (req_send) begin
        req_q[req_core[0]][req_line] <= ReqSent;
        age_q[req_core[0]][req_line] <= '0;
        if (!req_resend) begin
          op_q[req_core[0]][req_line]     <= new_op;
          gen_q[req_core[0]][req_line]    <= !gen_q[req_core[0]][req_line];
          cancel_q[req_core[0]][req_line] <= 1'b0;
          wb_q[req_core[0]][req_line]     <= (new_op == ReqWriteBack);
          // The clean line leaves with the EvictClean
          if (new_op == ReqEvictClean) begin
            st_q[req_core[0]][req_line] <= StI;
          end
        end
      end

      // Snoop answered
      if (rsp_send && rsp_is_snp) begin
        snp_q[rsp_pick_core[0]][rsp_pick_line] <= 1'b0;
        st_q[rsp_pick_core[0]][rsp_pick_line]  <= answer.final_state;
        if (answer.data) begin
          sdat_q[rsp_pick_core[0]][rsp_pick_line] <= 1'b1;
          sdat_htid_q[rsp_pick_core[0]][rsp_pick_line]  <=
              snp_flit_q[rsp_pick_core[0]][rsp_pick_line].htid;
          sdat_state_q[rsp_pick_core[0]][rsp_pick_line] <= answer.final_state;
          sdat_age_q[rsp_pick_core[0]][rsp_pick_line] <= '0;
        end
        // A WriteBack or EvictClean whose data a snoop took sends cancelled WriteData
        if ((req_q[rsp_pick_core[0]][rsp_pick_line] != ReqIdle) &&
            ((op_q[rsp_pick_core[0]][rsp_pick_line] == ReqWriteBack) ||
             (op_q[rsp_pick_core[0]][rsp_pick_line] == ReqEvictClean)) &&
            (answer.final_state != StM) && (answer.final_state != StO)) begin
          cancel_q[rsp_pick_core[0]][rsp_pick_line] <= 1'b1;
        end
      end

      // CompAck sent
      if (rsp_send && rsp_is_ack) begin
        req_q[rsp_pick_core[0]][rsp_pick_line] <= ReqIdle;
      end

      // Forwarded CompData
      if (fwd_valid && fwd_match) begin
        req_q[fwd_core][fwd_line]     <= ReqAck;
        owe_age_q[fwd_core][fwd_line] <= '0;
        st_q[fwd_core][fwd_line]      <= answer.fwd_state;
        dbid_q[fwd_core][fwd_line]    <= snp_flit_q[rsp_pick_core[0]][rsp_pick_line].htid;
      end

      // DAT beats
      if (dat_send && !dat_busy_q) begin
        dat_busy_q      <= 1'b1;
        dat_beat_q      <= dat_flit;
        dat_beat_q.beat <= 1'b1;
        dat_beat_q.last <= 1'b1;
        dat_done_wd_q   <= !dat_pick_kind;
        dat_done_core_q <= dat_pick_core;
        dat_done_line_q <= dat_pick_line;
        if (dat_pick_kind) begin
          sdat_q[dat_pick_core[0]][dat_pick_line] <= 1'b0;
        end
      end
      if (dat_send && dat_busy_q) begin
        dat_busy_q <= 1'b0;
        if (dat_done_wd_q) begin
          req_q[dat_done_core_q[0]][dat_done_line_q] <= ReqIdle;
        end
      end

      // Snoops from the slice
      if (link_out.snp_valid) begin
        for (int c = 0; c < Cores; c++) begin
          if (link_out.snp.targets[c]) begin
            snp_q[c][snp_line]      <= 1'b1;
            snp_flit_q[c][snp_line] <= link_out.snp.flit;
            snp_age_q[c][snp_line]  <= '0;
          end
        end
      end

      // Completions from the slice
      if (out_comp && out_rsp_match) begin
        owe_age_q[out_rsp_core][out_rsp_line] <= '0;
        dbid_q[out_rsp_core][out_rsp_line]    <= link_out.rsp.dbid;
        if (link_out.rsp.op == RspDbid) begin
          req_q[out_rsp_core][out_rsp_line] <= ReqData;
          wb_q[out_rsp_core][out_rsp_line]  <= 1'b0;
          if (op_q[out_rsp_core][out_rsp_line] == ReqWriteBack) begin
            st_q[out_rsp_core][out_rsp_line] <= StI;
          end
        end else if (op_q[out_rsp_core][out_rsp_line] == ReqEvictClean) begin
          req_q[out_rsp_core][out_rsp_line] <= ReqIdle;
        end else begin
          req_q[out_rsp_core][out_rsp_line] <= ReqAck;
          st_q[out_rsp_core][out_rsp_line]  <= link_out.rsp.state;
        end
      end
      if (out_cdata && out_dat_match && link_out.dat.last) begin
        req_q[out_dat_core][out_dat_line]     <= ReqAck;
        owe_age_q[out_dat_core][out_dat_line] <= '0;
        dbid_q[out_dat_core][out_dat_line]    <= link_out.dat.dbid;
        st_q[out_dat_core][out_dat_line]      <= link_out.dat.state;
      end

      // Rejections and reservations
      if (link_out.rej_valid && rej_match) begin
        req_q[rej_core][rej_line] <= ReqRetried;
      end
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        rej_cnt_q[pool] <= rej_cnt_q[pool] +
            4'(link_out.rej_valid && (link_out.rej.pool == pool_e'(pool))) -
            4'(link_out.reserve[pool]);
        if (link_out.reserve[pool] && !(req_send && req_resend && (pool_of(
                op_q[req_core[0]][req_line]
            ) == pool_e'(pool)))) begin
          spare_q[pool] <= spare_q[pool] + 1'b1;
        end else if (!link_out.reserve[pool] && req_send && req_resend && (pool_of(
                op_q[req_core[0]][req_line]
            ) == pool_e'(pool))) begin
          spare_q[pool] <= spare_q[pool] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Abstract memory
  // ===========================================================================

  axi_id_t                 rd_id_q    [MemSlots];
  age_t                    rd_age_q   [MemSlots];
  logic    [MemIdxWidth:0] rd_count_q;
  logic                    rd_beat_q;
  axi_id_t                 wr_id_q    [MemSlots];
  age_t                    wr_age_q   [MemSlots];
  logic    [MemIdxWidth:0] wr_count_q;
  logic    [MemIdxWidth:0] wr_last_q;
  logic                    rd_due;
  logic                    wr_due;
  logic                    rd_push;
  logic                    rd_pop;
  logic                    wr_push;
  logic                    wr_pop;

  assign rd_due = Prompt && (rd_count_q != '0) && (rd_age_q[0] >= age_t'(MemBound));
  assign wr_due  = Prompt && (wr_count_q != '0) && (wr_last_q != '0) &&
                   (wr_age_q[0] >= age_t'(MemBound));

  always_comb begin
    mem_rsp          = '0;
    mem_rsp.ar_ready = (rd_count_q < (MemIdxWidth + 1)'(MemSlots));
    mem_rsp.aw_ready = (wr_count_q < (MemIdxWidth + 1)'(MemSlots));
    mem_rsp.w_ready  = 1'b1;
    mem_rsp.r_valid  = (rd_count_q != '0) && (mem_r_go || rd_due);
    mem_rsp.r.id     = rd_id_q[0];
    mem_rsp.r.resp   = AxiRespOkay;
    mem_rsp.r.last   = rd_beat_q;
    mem_rsp.b_valid  = (wr_count_q != '0) && (wr_last_q != '0) && (mem_b_go || wr_due);
    mem_rsp.b.id     = wr_id_q[0];
    mem_rsp.b.resp   = AxiRespOkay;
  end

  assign rd_push = mem_req.ar_valid && mem_rsp.ar_ready;
  assign rd_pop  = mem_rsp.r_valid && mem_req.r_ready && rd_beat_q;
  assign wr_push = mem_req.aw_valid && mem_rsp.aw_ready;
  assign wr_pop  = mem_rsp.b_valid && mem_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
      rd_beat_q  <= 1'b0;
      wr_count_q <= '0;
      wr_last_q  <= '0;
      for (int slot = 0; slot < MemSlots; slot++) begin
        rd_id_q[slot]  <= '0;
        rd_age_q[slot] <= '0;
        wr_id_q[slot]  <= '0;
        wr_age_q[slot] <= '0;
      end
    end else begin
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        rd_beat_q <= !rd_beat_q;
      end
      for (int slot = 0; slot < MemSlots; slot++) begin
        if (rd_age_q[slot] != '1) begin
          rd_age_q[slot] <= rd_age_q[slot] + 1'b1;
        end
        if (wr_age_q[slot] != '1) begin
          wr_age_q[slot] <= wr_age_q[slot] + 1'b1;
        end
      end
      if (rd_pop) begin
        for (int slot = 0; slot < MemSlots - 1; slot++) begin
          rd_id_q[slot]  <= rd_id_q[slot+1];
          rd_age_q[slot] <= (rd_age_q[slot+1] != '1) ? rd_age_q[slot+1] + 1'b1 : '1;
        end
      end
      if (rd_push) begin
        rd_id_q[rd_count_q-(MemIdxWidth+1)'(rd_pop)]  <= mem_req.ar.id;
        rd_age_q[rd_count_q-(MemIdxWidth+1)'(rd_pop)] <= '0;
      end
      rd_count_q <= rd_count_q + (MemIdxWidth + 1)'(rd_push) - (MemIdxWidth + 1)'(rd_pop);

      if (wr_pop) begin
        for (int slot = 0; slot < MemSlots - 1; slot++) begin
          wr_id_q[slot]  <= wr_id_q[slot+1];
          wr_age_q[slot] <= (wr_age_q[slot+1] != '1) ? wr_age_q[slot+1] + 1'b1 : '1;
        end
      end
      if (wr_push) begin
        wr_id_q[wr_count_q-(MemIdxWidth+1)'(wr_pop)]  <= mem_req.aw.id;
        wr_age_q[wr_count_q-(MemIdxWidth+1)'(wr_pop)] <= '0;
      end
      wr_count_q <= wr_count_q + (MemIdxWidth + 1)'(wr_push) - (MemIdxWidth + 1)'(wr_pop);
      wr_last_q  <= wr_last_q + (MemIdxWidth + 1)'(mem_req.w_valid && mem_req.w.last) -
                    (MemIdxWidth + 1)'(wr_pop);
    end
  end

  // ===========================================================================
  // Slice state read by the properties
  // ===========================================================================

  // Filter entry of set 0, one way, decoded as the filter decodes it

  logic      [SfTagWidth-1:0] sf_tag;
  logic                       sf_valid;
  sf_state_t                  sf_state;
  logic                       sf_ce;
  logic                       sf_ue;
  logic                       sf_par;
  logic      [           7:0] sf_syndrome;

  crw_sf_entry_dec #(
      .TagWidth(SfTagWidth)
  ) u_sf_dec (
      .entry_i   (u_slice.u_sf.u_set.u_ram.gen_flops.mem[0]),
      .tag_o     (sf_tag),
      .valid_o   (sf_valid),
      .state_o   (sf_state),
      .ce_o      (sf_ce),
      .ue_o      (sf_ue),
      .par_err_o (sf_par),
      .syndrome_o(sf_syndrome[crw_ecc_pkg::secded_check_bits(SfTagWidth)-1:0])
  );

  assign sf_syndrome[7:crw_ecc_pkg::secded_check_bits(SfTagWidth)] = '0;

  // Victim trackers that have issued their pass
  logic [Cfg.TrkVic-1:0] vic_issued_q;
  logic [           3:0] vic_state    [Cfg.TrkVic];

  for (genvar k = 0; k < Cfg.TrkVic; k++) begin : g_vic_state
    assign vic_state[k] = u_slice.u_trk.u_state.g_entry[VicBase+k].u_entry.state_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_issued_q <= '0;
    end else begin
      for (int k = 0; k < Cfg.TrkVic; k++) begin
        if (vic_state[k] == 4'd6) begin
          vic_issued_q[k] <= 1'b1;
        end else if ((vic_state[k] == 4'd0) || (vic_state[k] == 4'd9)) begin
          vic_issued_q[k] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // One active transaction per line. A tracker is active once it leaves the
  // line queue, and a CompAck-wait entry holds its line until the CompAck. A
  // victim is ordered on its own: once issued it never meets a passed tracker
  // of its line.
  logic [3:0] active_count    [Lines];
  logic       ok_one_active;
  logic       ok_victim_order;

  always_comb begin
    logic passed;
    logic victim;
    ok_one_active   = 1'b1;
    ok_victim_order = 1'b1;
    for (int l = 0; l < Lines; l++) begin
      active_count[l] = '0;
      passed          = 1'b0;
      victim          = 1'b0;
      for (int i = 0; i < NumTrk; i++) begin
        if (u_slice.u_trk.busy_vec[i] &&
            (u_slice.u_trk.line_vec[i] == LineAddr[l][AddrWidth-1:LineOffWidth])) begin
          if (i >= VicBase) begin
            victim = victim || vic_issued_q[i-VicBase];
          end else begin
            passed = passed || u_slice.u_trk.passed_vec[i];
            if (u_slice.u_trk.active_vec[i]) begin
              active_count[l] = active_count[l] + 1'b1;
            end
          end
        end
      end
      for (int k = 0; k < Cfg.AckWait; k++) begin
        if (u_slice.u_trk.u_queue.u_ackw.valid_q[k] &&
            (u_slice.u_trk.u_queue.u_ackw.line_q[k] == LineAddr[l][AddrWidth-1:LineOffWidth])) begin
          active_count[l] = active_count[l] + 1'b1;
          passed          = 1'b1;
        end
      end
      ok_one_active   = ok_one_active && (active_count[l] <= 4'd1);
      ok_victim_order = ok_victim_order && !(victim && passed);
    end
  end

  // Filter superset of the holders
  logic ok_superset;

  always_comb begin
    logic covered;
    ok_superset = 1'b1;
    for (int c = 0; c < Cores; c++) begin
      for (int l = 0; l < Lines; l++) begin
        covered = sf_valid && (sf_tag == SfTagWidth'(LineAddr[l] >> (LineOffWidth + SfSetWidth))) &&
                  (sf_state.presence[c] || (sf_state.own == SfOwnUnknown));
        for (int k = 0; k < Cfg.TrkVic; k++) begin
          covered = covered || (u_slice.u_trk.busy_vec[VicBase+k] &&
                                (u_slice.u_trk.line_vec[VicBase+k] ==
                                 LineAddr[l][AddrWidth-1:LineOffWidth]) &&
                                u_slice.u_trk.u_vic.vic_tgt_q[k][c]);
        end
        for (int n = 0; n < NumTrk + Cfg.AckWait; n++) begin
          covered = covered || (u_slice.u_trk.u_vic.park_q[n] &&
                                (u_slice.u_trk.node_line[n] ==
                                 LineAddr[l][AddrWidth-1:LineOffWidth]) &&
                                u_slice.u_trk.u_vic.rec_tgt_q[n][c]);
        end
        for (int t = 0; t < NumTrk; t++) begin
          covered = covered || (u_slice.u_snp.active_q[t] && u_slice.u_snp.pend_q[t][c] &&
                                (u_slice.u_snp.line_q[t] == LineAddr[l][AddrWidth-1:LineOffWidth]));
        end
        if ((st_q[c][l] != StI) && !covered) begin
          ok_superset = 1'b0;
        end
      end
    end
  end

  // Completions only for outstanding requests, rejections only before one
  logic ok_comp_rsp;
  logic ok_comp_dat;
  logic ok_comp_fwd;
  logic ok_rej;
  logic ok_snp;

  assign ok_comp_rsp = !out_comp || (int'(link_out.rsp.tgt) >= Cores) || out_rsp_match;
  assign ok_comp_dat = !out_cdata || (int'(link_out.dat.tgt) >= Cores) || out_dat_match;
  assign ok_comp_fwd = !fwd_valid || fwd_match;
  assign ok_rej      = !link_out.rej_valid || rej_match;

  // A snoop names one of the two lines and finds no earlier snoop of its line
  always_comb begin
    ok_snp = 1'b1;
    if (link_out.snp_valid) begin
      ok_snp = snp_addr_ok;
      for (int c = 0; c < Cores; c++) begin
        if (link_out.snp.targets[c] && snp_q[c][snp_line]) begin
          ok_snp = 1'b0;
        end
      end
    end
  end

  // The slice sends each port no more than its part of the link buffers
  logic ok_link_room;

  always_comb begin
    int unsigned rsp_shared;
    int unsigned dat_shared;
    rsp_shared   = 0;
    dat_shared   = 0;
    ok_link_room = 1'b1;
    for (int port = 0; port < MaxPorts; port++) begin
      if ((rsp_held_q[port] > LinkWidth'(link_rsp_cap(
              Cfg
          ))) || (dat_held_q[port] > LinkWidth'(link_dat_cap(
              Cfg
          )))) begin
        ok_link_room = 1'b0;
      end
      if (rsp_held_q[port] > LinkWidth'(LinkRspOwn)) begin
        rsp_shared += int'(rsp_held_q[port]) - LinkRspOwn;
      end
      if (dat_held_q[port] > LinkWidth'(LinkDatOwn)) begin
        dat_shared += int'(dat_held_q[port]) - LinkDatOwn;
      end
    end
    if ((rsp_shared > Cfg.XbarRspDepth) || (dat_shared > Cfg.XbarDatDepth)) begin
      ok_link_room = 1'b0;
    end
  end

  // The RSP queue and the data egress send their heads at once, so every
  // response sent must find link room for its port. u_link_room checks the
  // room of both channels from the link side.
  logic ok_rsp_flow;

  assign ok_rsp_flow = !u_slice.u_egress.rsp_valid_o || u_slice.u_egress.rsp_link_fits;

  // Completion within the bound
  logic ok_bound;

  always_comb begin
    ok_bound = 1'b1;
    for (int c = 0; c < Cores; c++) begin
      for (int l = 0; l < Lines; l++) begin
        if ((req_q[c][l] == ReqSent) && (age_q[c][l] >= age_t'(Bound))) begin
          ok_bound = 1'b0;
        end
      end
    end
  end

  // Answer bounds of the environment, assumed in the bounded run
  logic env_prompt;

  always_comb begin
    env_prompt = (rd_count_q == '0) || (rd_age_q[0] <= age_t'(MemBound + 2));
    for (int c = 0; c < Cores; c++) begin
      for (int l = 0; l < Lines; l++) begin
        if ((snp_q[c][l] && (snp_age_q[c][l] > age_t'(CoreBound))) ||
            (sdat_q[c][l] && (sdat_age_q[c][l] > age_t'(CoreBound))) ||
            (((req_q[c][l] == ReqAck) || (req_q[c][l] == ReqData)) &&
             (owe_age_q[c][l] > age_t'(CoreBound)))) begin
          env_prompt = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic fill_seen_q;
  logic cover_fill;
  logic cover_dirty_fwd;
  logic cover_backinv_wb;
  logic cover_retry_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_seen_q <= 1'b0;
    end else if (rd_pop) begin
      fill_seen_q <= 1'b1;
    end
  end

  assign cover_fill = fill_seen_q && out_cdata && out_dat_match && link_out.dat.last;
  assign cover_dirty_fwd = fwd_valid && fwd_match &&
                           ((st_q[rsp_pick_core[0]][rsp_pick_line] == StM) ||
                            (st_q[rsp_pick_core[0]][rsp_pick_line] == StO));

  always_comb begin
    cover_backinv_wb = 1'b0;
    if (link_out.snp_valid && (int'(link_out.snp.flit.htid) >= VicBase)) begin
      for (int c = 0; c < Cores; c++) begin
        if (link_out.snp.targets[c] && (op_q[c][snp_line] == ReqWriteBack) &&
            (req_q[c][snp_line] != ReqIdle)) begin
          cover_backinv_wb = 1'b1;
        end
      end
    end
  end

  assign cover_retry_grant = req_send && req_resend;

  // The BMC engine takes no cover, so each cover point has a task of its own in
  // which it is checked as never reached and its failure is the trace.
  logic reach_hit;

  always_comb begin
    case (Reach)
      1:       reach_hit = cover_fill;
      2:       reach_hit = cover_retry_grant;
      3:       reach_hit = cover_dirty_fwd;
      4:       reach_hit = cover_backinv_wb;
      default: reach_hit = 1'b0;
    endcase
  end

  fv_assume u_env_prompt (
      .clk   (clk),
      .enable(rst_n && Prompt),
      .ok    (env_prompt)
  );

  fv_cover u_cover_fill (
      .clk   (clk),
      .enable(rst_n),
      .hit   (cover_fill)
  );
  fv_cover u_cover_dirty_fwd (
      .clk   (clk),
      .enable(rst_n),
      .hit   (cover_dirty_fwd)
  );
  fv_cover u_cover_backinv_wb (
      .clk   (clk),
      .enable(rst_n),
      .hit   (cover_backinv_wb)
  );
  fv_cover u_cover_retry_grant (
      .clk   (clk),
      .enable(rst_n),
      .hit   (cover_retry_grant)
  );

  fv_check u_one_active (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_one_active)
  );
  fv_check u_victim_order (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_victim_order)
  );
  fv_check u_superset (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_superset)
  );
  fv_check u_comp_rsp (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_comp_rsp)
  );
  fv_check u_comp_dat (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_comp_dat)
  );
  fv_check u_comp_fwd (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_comp_fwd)
  );
  fv_check u_rej (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_rej)
  );
  fv_check u_snp (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_snp)
  );
  fv_check u_link_room (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_link_room)
  );
  fv_check u_rsp_flow (
      .clk   (clk),
      .enable(rst_n),
      .ok    (ok_rsp_flow)
  );
  fv_check u_reach (
      .clk   (clk),
      .enable(rst_n && (Reach != 0)),
      .ok    (!reach_hit)
  );
  fv_check u_bound (
      .clk   (clk),
      .enable(rst_n && Prompt),
      .ok    (ok_bound)
  );

endmodule
