// =============================================================================
// tb_crw_mnt_gate.sv : reset from X on the crw_mnt_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_mnt_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int InitCycles = 1024;
  localparam int ScrubInterval = 16;
  localparam int ScrubCycles = 96;
  localparam int LinkDatCap = 6;
  localparam int WaitCycles = 16;
  localparam int DrainCycles = 16;

  localparam int Channels = 3;
  localparam int Cores = 16;
  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int SfSetWidth = 12;
  localparam int NodeWidth = 5;
  localparam int TxnWidth = 8;
  localparam int DbidWidth = 6;
  localparam int DbidVecWidth = 64;
  localparam int BeatWidth = 256;
  localparam int BeatBytes = 32;
  localparam int CodeWidth = 8;
  localparam int RasCtlWidth = 148;
  localparam int MntReqWidth = 56;
  localparam int LinkWidth = 481;
  localparam int ReqWidth = 74;
  localparam int RspWidth = 36;
  localparam int DatWidth = 323;
  localparam int ErrorWidth = 78;
  localparam int PassWidth = 123;
  localparam int ResWidth = 43;
  localparam int Ports = 18;
  localparam int ScrubIntervalWidth = 24;

  // Link fields, from the least significant bit
  localparam int LinkDatCredit = 8;
  localparam int LinkRspCredit = LinkDatCredit + Ports;
  localparam int LinkSnpCredit = LinkRspCredit + Ports;
  localparam int LinkDat = LinkSnpCredit + 1;
  localparam int LinkDatValid = LinkDat + DatWidth;
  localparam int LinkRsp = LinkDatValid + 1;
  localparam int LinkRspValid = LinkRsp + RspWidth;
  localparam int LinkReq = LinkRspValid + 1;
  localparam int LinkReqValid = LinkReq + ReqWidth;

  // Requester of a pass and delivery of its outcome, from the least significant bit
  localparam int PassSrc = 108;
  localparam int ResExpDlv = 34;

  // Register block fields, from the least significant bit
  localparam int CtlScrubInterval = 107;
  localparam int CtlScrubEnable = CtlScrubInterval + ScrubIntervalWidth;

  localparam logic [3:0] ReqReadShared = 4'd0;
  localparam logic [2:0] RspComp = 3'd0;
  localparam logic [2:0] RspCompAck = 3'd5;
  localparam logic [1:0] DatCompData = 2'd0;
  localparam logic [1:0] DatWriteData = 2'd1;
  localparam logic [NodeWidth-1:0] SliceNode = 5'd24;
  localparam logic [DbidWidth-1:0] WriteTrk = 6'd5;
  localparam logic [DbidWidth-1:0] IdleTrk = 6'd6;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                            clk;
  reg                            rst_n;
  reg  [                    2:0] slice_id_i;
  reg  [        RasCtlWidth-1:0] ras_ctl_i;
  reg  [              Cores-1:0] disabled_i;
  wire                           init_valid_o;
  wire                           init_tag_valid_o;
  wire [         SfSetWidth-1:0] init_set_o;
  wire                           init_done_o;
  wire                           mnt_valid_o;
  wire [        MntReqWidth-1:0] mnt_req_o;
  reg                            mnt_ready_i;
  reg                            mnt_live_i;
  wire                           mnt_busy_o;
  wire                           mnt_done_o;
  reg  [          LinkWidth-1:0] link_i;
  wire                           req_valid_o;
  wire [           ReqWidth-1:0] req_o;
  wire                           ack_valid_o;
  wire [          NodeWidth-1:0] ack_src_o;
  wire [           TxnWidth-1:0] ack_txn_o;
  wire [          DbidWidth-1:0] ack_dbid_o;
  wire                           snp_rsp_valid_o;
  wire                           snp_dat_valid_o;
  reg                            snp_dat_accept_i;
  wire [           Channels-1:0] prot_valid_o;
  wire [ Channels*CodeWidth-1:0] prot_code_o;
  wire                           ibuf_wr_valid_o;
  wire [          DbidWidth-1:0] ibuf_wr_idx_o;
  wire                           ibuf_wr_beat_o;
  wire [          BeatWidth-1:0] ibuf_wr_data_o;
  wire [          BeatBytes-1:0] ibuf_wr_be_o;
  wire                           ibuf_wr_poison_o;
  wire                           wdata_valid_o;
  wire [          DbidWidth-1:0] wdata_trk_o;
  wire                           wdata_cancel_o;
  reg  [       DbidVecWidth-1:0] wdata_wait_i;
  wire                           wdata_unexp_o;
  wire                           req_credit_o;
  wire                           rsp_credit_o;
  wire                           dat_credit_o;
  reg                            pass_valid_i;
  reg  [          PassWidth-1:0] pass_i;
  reg                            res_valid_i;
  reg  [           ResWidth-1:0] res_i;
  reg                            fill_take_i;
  reg  [          NodeWidth-1:0] fill_src_i;
  reg                            push_valid_i;
  reg                            push_claim_i;
  reg  [          NodeWidth-1:0] push_tgt_i;
  reg                            push_one_beat_i;
  wire [              Ports-1:0] dat_room_o;
  wire [              Ports-1:0] rsp_room_o;
  reg                            pipe_rsv_i;
  reg                            pipe_cancel_i;
  wire                           pipe_rsv_ok_o;
  reg                            pipe_valid_i;
  reg  [           RspWidth-1:0] pipe_rsp_i;
  reg                            trk_valid_i;
  reg  [           RspWidth-1:0] trk_rsp_i;
  wire                           trk_ready_o;
  reg                            egr_valid_i;
  reg  [           DatWidth-1:0] egr_beat_i;
  wire                           egr_ready_o;
  wire                           rsp_valid_o;
  wire [           RspWidth-1:0] rsp_o;
  wire                           dat_valid_o;
  wire [           DatWidth-1:0] dat_o;
  reg  [           Channels-1:0] evt_valid_i;
  reg  [           Channels-1:0] evt_addr_valid_i;
  reg  [ Channels*AddrWidth-1:0] evt_addr_i;
  reg  [ Channels*CodeWidth-1:0] evt_code_i;
  wire [           Channels-1:0] err_valid_o;
  wire [Channels*ErrorWidth-1:0] err_o;

  crw_mnt_layout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .ras_ctl_i       (ras_ctl_i),
      .disabled_i      (disabled_i),
      .init_valid_o    (init_valid_o),
      .init_tag_valid_o(init_tag_valid_o),
      .init_set_o      (init_set_o),
      .init_done_o     (init_done_o),
      .mnt_valid_o     (mnt_valid_o),
      .mnt_req_o       (mnt_req_o),
      .mnt_ready_i     (mnt_ready_i),
      .mnt_live_i      (mnt_live_i),
      .mnt_busy_o      (mnt_busy_o),
      .mnt_done_o      (mnt_done_o),
      .link_i          (link_i),
      .req_valid_o     (req_valid_o),
      .req_o           (req_o),
      .ack_valid_o     (ack_valid_o),
      .ack_src_o       (ack_src_o),
      .ack_txn_o       (ack_txn_o),
      .ack_dbid_o      (ack_dbid_o),
      .snp_rsp_valid_o (snp_rsp_valid_o),
      .snp_dat_valid_o (snp_dat_valid_o),
      .snp_dat_accept_i(snp_dat_accept_i),
      .prot_valid_o    (prot_valid_o),
      .prot_code_o     (prot_code_o),
      .ibuf_wr_valid_o (ibuf_wr_valid_o),
      .ibuf_wr_idx_o   (ibuf_wr_idx_o),
      .ibuf_wr_beat_o  (ibuf_wr_beat_o),
      .ibuf_wr_data_o  (ibuf_wr_data_o),
      .ibuf_wr_be_o    (ibuf_wr_be_o),
      .ibuf_wr_poison_o(ibuf_wr_poison_o),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_trk_o     (wdata_trk_o),
      .wdata_cancel_o  (wdata_cancel_o),
      .wdata_wait_i    (wdata_wait_i),
      .wdata_unexp_o   (wdata_unexp_o),
      .req_credit_o    (req_credit_o),
      .rsp_credit_o    (rsp_credit_o),
      .dat_credit_o    (dat_credit_o),
      .pass_valid_i    (pass_valid_i),
      .pass_i          (pass_i),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .fill_take_i     (fill_take_i),
      .fill_src_i      (fill_src_i),
      .push_valid_i    (push_valid_i),
      .push_claim_i    (push_claim_i),
      .push_tgt_i      (push_tgt_i),
      .push_one_beat_i (push_one_beat_i),
      .dat_room_o      (dat_room_o),
      .rsp_room_o      (rsp_room_o),
      .pipe_rsv_i      (pipe_rsv_i),
      .pipe_cancel_i   (pipe_cancel_i),
      .pipe_rsv_ok_o   (pipe_rsv_ok_o),
      .pipe_valid_i    (pipe_valid_i),
      .pipe_rsp_i      (pipe_rsp_i),
      .trk_valid_i     (trk_valid_i),
      .trk_rsp_i       (trk_rsp_i),
      .trk_ready_o     (trk_ready_o),
      .egr_valid_i     (egr_valid_i),
      .egr_beat_i      (egr_beat_i),
      .egr_ready_o     (egr_ready_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .dat_valid_o     (dat_valid_o),
      .dat_o           (dat_o),
      .evt_valid_i     (evt_valid_i),
      .evt_addr_valid_i(evt_addr_valid_i),
      .evt_addr_i      (evt_addr_i),
      .evt_code_i      (evt_code_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Outputs that must be known on every falling edge after reset. The beat
  // and response readies read their message's target, so each is read only
  // with its message.
  wire [2*Channels+17+2*Ports-1:0] control = {
    init_valid_o,
    init_tag_valid_o,
    init_done_o,
    mnt_valid_o,
    mnt_busy_o,
    mnt_done_o,
    req_valid_o,
    ack_valid_o,
    snp_rsp_valid_o,
    snp_dat_valid_o,
    prot_valid_o,
    ibuf_wr_valid_o,
    wdata_valid_o,
    wdata_unexp_o,
    req_credit_o,
    rsp_credit_o,
    dat_credit_o,
    pipe_rsv_ok_o,
    dat_room_o,
    rsp_room_o,
    rsp_valid_o,
    dat_valid_o,
    err_valid_o
  };

  // Element 0 of an unpacked port array is the most significant slice of
  // its flat netlist vector
  function automatic integer slot(input integer index, input integer count);
    slot = count - 1 - index;
  endfunction

  // Fields read only with their valids
  reg [Channels*(CodeWidth+ErrorWidth)-1:0] lane_fields;
  integer lane;

  always @(*) begin
    lane_fields = '0;
    for (lane = 0; lane < Channels; lane = lane + 1) begin
      if (prot_valid_o[lane] !== 1'b0)
        lane_fields[lane*CodeWidth+:CodeWidth] = prot_code_o[slot(
          lane, Channels
        )*CodeWidth+:CodeWidth];
      if (err_valid_o[lane] !== 1'b0)
        lane_fields[Channels*CodeWidth+lane*ErrorWidth+:ErrorWidth] = err_o[slot(
          lane, Channels
        )*ErrorWidth+:ErrorWidth];
    end
  end

  wire [SfSetWidth+MntReqWidth+ReqWidth+NodeWidth+TxnWidth+DbidWidth+DbidWidth+1+1+1+BeatWidth+BeatBytes+1+DbidWidth+1+RspWidth+DatWidth-1:0] qualified = {
    init_valid_o ? init_set_o : {SfSetWidth{1'b0}},
    mnt_valid_o ? mnt_req_o : {MntReqWidth{1'b0}},
    req_valid_o ? req_o : {ReqWidth{1'b0}},
    ack_valid_o ? {ack_src_o, ack_txn_o, ack_dbid_o} : {(NodeWidth + TxnWidth + DbidWidth) {1'b0}},
    egr_valid_i ? egr_ready_o : 1'b0,
    trk_valid_i ? trk_ready_o : 1'b0,
    ibuf_wr_valid_o ? {ibuf_wr_idx_o, ibuf_wr_beat_o, ibuf_wr_data_o, ibuf_wr_be_o, ibuf_wr_poison_o} :
                      {(DbidWidth + 1 + BeatWidth + BeatBytes + 1) {1'b0}},
    wdata_valid_o ? {wdata_trk_o, wdata_cancel_o} : {(DbidWidth + 1) {1'b0}},
    rsp_valid_o ? rsp_o : {RspWidth{1'b0}},
    dat_valid_o ? dat_o : {DatWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;
  integer wdata_lines;
  integer wdata_drops;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
    wdata_lines    = 0;
    wdata_drops    = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      if (^{control, qualified, lane_fields} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display("ERROR cycle %0d: unknown outputs, control %b", cycle, control);
      end
      if (wdata_valid_o === 1'b1) wdata_lines = wdata_lines + 1;
      if (wdata_unexp_o === 1'b1) wdata_drops = wdata_drops + 1;
    end
  end

  // =========================================================================
  // Stimulus
  // =========================================================================

  // Inputs change shortly after the rising edge, as flop outputs would
  // One beat of a full WriteData line from core 2
  function automatic [DatWidth-1:0] wdata_beat(input integer txn, input integer trk, input second);
    wdata_beat = {
      DatWriteData,
      NodeWidth'(2),
      SliceNode,
      TxnWidth'(txn),
      DbidWidth'(trk),
      3'd0,
      second,
      second,
      1'b0,
      1'b0,
      2'd0,
      {BeatBytes{1'b1}},
      {8{$urandom}}
    };
  endfunction

  task automatic next_cycle;
    begin
      @(posedge clk);
      #(InputDelay);
    end
  endtask

  // Rising edges since reset, so that passes go in even cycles, as the pipe
  // issues them
  integer since_reset;

  initial since_reset = 0;

  always @(posedge clk) if (rst_n === 1'b1) since_reset = since_reset + 1;

  task automatic unknown_inputs;
    begin
      slice_id_i       = 'x;
      ras_ctl_i        = 'x;
      disabled_i       = 'x;
      mnt_ready_i      = 1'bx;
      mnt_live_i       = 1'bx;
      link_i           = 'x;
      snp_dat_accept_i = 1'bx;
      pass_valid_i     = 1'bx;
      pass_i           = 'x;
      res_valid_i      = 1'bx;
      res_i            = 'x;
      fill_take_i      = 1'bx;
      fill_src_i       = 'x;
      push_valid_i     = 1'bx;
      push_claim_i     = 1'bx;
      push_tgt_i       = 'x;
      push_one_beat_i  = 1'bx;
      pipe_rsv_i       = 1'bx;
      pipe_cancel_i    = 1'bx;
      pipe_valid_i     = 1'bx;
      pipe_rsp_i       = 'x;
      trk_valid_i      = 1'bx;
      trk_rsp_i        = 'x;
      wdata_wait_i     = 'x;
      egr_valid_i      = 1'bx;
      egr_beat_i       = 'x;
      evt_valid_i      = 'x;
      evt_addr_valid_i = 'x;
      evt_addr_i       = 'x;
      evt_code_i       = 'x;
    end
  endtask

  // No message on the link, no credit returned, nothing to send and no
  // error event; data inputs stay unknown
  task automatic idle;
    begin
      disabled_i                   = '0;
      mnt_live_i                   = 1'b0;
      link_i                       = 'x;
      link_i[7:0]                  = '0;
      link_i[LinkDatCredit+:Ports] = '0;
      link_i[LinkRspCredit+:Ports] = '0;
      link_i[LinkSnpCredit]        = 1'b0;
      link_i[LinkDatValid]         = 1'b0;
      link_i[LinkRspValid]         = 1'b0;
      link_i[LinkReqValid]         = 1'b0;
      snp_dat_accept_i             = 1'b0;
      pass_valid_i                 = 1'b0;
      pass_i                       = 'x;
      res_valid_i                  = 1'b0;
      res_i                        = 'x;
      fill_take_i                  = 1'b0;
      fill_src_i                   = 'x;
      push_valid_i                 = 1'b0;
      push_claim_i                 = 1'bx;
      push_tgt_i                   = 'x;
      push_one_beat_i              = 1'bx;
      pipe_rsv_i                   = 1'b0;
      pipe_cancel_i                = 1'b0;
      pipe_valid_i                 = 1'b0;
      pipe_rsp_i                   = 'x;
      trk_valid_i                  = 1'b0;
      trk_rsp_i                    = 'x;
      egr_valid_i                  = 1'b0;
      egr_beat_i                   = 'x;
      evt_valid_i                  = '0;
      evt_addr_valid_i             = 'x;
      evt_addr_i                   = 'x;
      evt_code_i                   = 'x;
    end
  endtask

  // Wait for a flag, counting a miss as an error
  task automatic expect_flag(input [8*32-1:0] name, input integer which);
    integer wait_cycle;
    reg     seen;
    begin
      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        case (which)
          0: seen = req_valid_o === 1'b1;
          1: seen = ack_valid_o === 1'b1;
          2: seen = wdata_valid_o === 1'b1;
          3: seen = rsp_valid_o === 1'b1;
          4: seen = dat_valid_o === 1'b1;
          5: seen = wdata_unexp_o === 1'b1;
          default: seen = err_valid_o[0] === 1'b1;
        endcase
        if (!seen) next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR no %0s", name);
      end
      next_cycle();
    end
  endtask

  integer wait_cycle;
  integer scrubs;
  integer line;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n        = 1'b1;
    slice_id_i   = 3'd0;
    ras_ctl_i    = '0;
    mnt_ready_i  = 1'b0;
    wdata_wait_i = '0;
    idle();
    checking   = 1'b1;

    // Reset walk of the filter and tag sets
    wait_cycle = 0;
    @(negedge clk);
    while (init_done_o !== 1'b1 && wait_cycle < InitCycles) begin
      next_cycle();
      @(negedge clk);
      wait_cycle = wait_cycle + 1;
    end
    if (init_done_o !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR reset walk not done after %0d cycles", InitCycles);
    end
    next_cycle();
    repeat (IdleCycles) next_cycle();

    // Scrub passes at a short interval, taken by the victim pool at once
    ras_ctl_i[CtlScrubEnable] = 1'b1;
    ras_ctl_i[CtlScrubInterval+:ScrubIntervalWidth] = ScrubIntervalWidth'(ScrubInterval);
    mnt_ready_i = 1'b1;
    scrubs = 0;
    repeat (ScrubCycles) begin
      @(negedge clk);
      if (mnt_valid_o === 1'b1) scrubs = scrubs + 1;
      next_cycle();
    end
    ras_ctl_i = '0;
    if (scrubs == 0) begin
      errors = errors + 1;
      $display("ERROR no scrub pass in %0d cycles", ScrubCycles);
    end

    // REQ, CompAck and a two-beat WriteData from the link
    link_i[LinkReqValid] = 1'b1;
    link_i[LinkReq+:ReqWidth] = {
      ReqReadShared,
      NodeWidth'(1),
      TxnWidth'(7),
      {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}},
      1'b0,
      3'd0,
      4'd0,
      1'b0
    };
    expect_flag("request", 0);
    idle();
    link_i[LinkRspValid] = 1'b1;
    link_i[LinkRsp+:RspWidth] = {
      RspCompAck,
      NodeWidth'(1),
      SliceNode,
      TxnWidth'(7),
      DbidWidth'(0),
      3'd0,
      1'b0,
      1'b0,
      2'd0,
      2'd0
    };
    expect_flag("CompAck", 1);
    idle();

    // Tracker WriteTrk waits for WriteData until its line is passed on
    wdata_wait_i[WriteTrk] = 1'b1;
    link_i[LinkDatValid] = 1'b1;
    link_i[LinkDat+:DatWidth] = wdata_beat(3, WriteTrk, 1'b0);
    next_cycle();
    link_i[LinkDat+:DatWidth] = wdata_beat(3, WriteTrk, 1'b1);
    next_cycle();
    idle();
    expect_flag("WriteData line", 2);
    wdata_wait_i = '0;

    // WriteData for a tracker that waits for none is dropped on its last beat
    link_i[LinkDatValid] = 1'b1;
    link_i[LinkDat+:DatWidth] = wdata_beat(4, IdleTrk, 1'b0);
    next_cycle();
    link_i[LinkDat+:DatWidth] = wdata_beat(4, IdleTrk, 1'b1);
    expect_flag("unexpected WriteData flag", 5);
    idle();

    // A Comp from the tracker to core 1, sent with no credit returned
    trk_valid_i = 1'b1;
    trk_rsp_i = {
      RspComp, SliceNode, NodeWidth'(1), TxnWidth'(7), DbidWidth'(0), 3'd1, 1'b0, 1'b0, 2'd0, 2'd0
    };
    expect_flag("Comp on the link", 3);
    idle();

    // Reads for core 1, issued in even cycles, take its DAT room once its link
    // allotment is reserved, and core 2 keeps its room. Their outcomes show no
    // delivery, so the room comes back with them.
    @(negedge clk);
    if (dat_room_o[1] !== 1'b1 || dat_room_o[2] !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR DAT room %b before the reads", dat_room_o);
    end
    if (since_reset % 2 != 0) next_cycle();
    for (line = 0; line * 2 < LinkDatCap; line = line + 1) begin
      pass_valid_i = 1'b1;
      pass_i = '0;
      pass_i[PassSrc+:NodeWidth] = NodeWidth'(1);
      next_cycle();
      idle();
      if (line * 2 + 2 < LinkDatCap) next_cycle();
    end
    for (line = 0; line * 2 < LinkDatCap; line = line + 1) begin
      res_valid_i = 1'b1;
      res_i = '0;
      if (line == 0) begin
        @(negedge clk);
        if (dat_room_o[1] !== 1'b0 || dat_room_o[2] !== 1'b1) begin
          errors = errors + 1;
          $display("ERROR DAT room %b after the allotment of core 1", dat_room_o);
        end
      end
      next_cycle();
      idle();
      next_cycle();
    end
    @(negedge clk);
    if (dat_room_o[1] !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR no DAT room for core 1 after the outcomes");
    end
    next_cycle();

    // A read of core 1 that delivers one beat in P8, sent at once, and its credit
    if (since_reset % 2 != 0) next_cycle();
    pass_valid_i = 1'b1;
    pass_i = '0;
    pass_i[PassSrc+:NodeWidth] = NodeWidth'(1);
    next_cycle();
    idle();
    repeat (4) next_cycle();
    res_valid_i = 1'b1;
    res_i = '0;
    res_i[ResExpDlv] = 1'b1;
    next_cycle();
    idle();
    repeat (2) next_cycle();
    push_valid_i = 1'b1;
    push_claim_i = 1'b0;
    push_tgt_i = NodeWidth'(1);
    push_one_beat_i = 1'b1;
    next_cycle();
    idle();
    egr_valid_i = 1'b1;
    egr_beat_i = {
      DatCompData,
      SliceNode,
      NodeWidth'(1),
      TxnWidth'(7),
      DbidWidth'(0),
      3'd1,
      1'b0,
      1'b1,
      1'b0,
      1'b0,
      2'd0,
      {BeatBytes{1'b1}},
      {8{$urandom}}
    };
    expect_flag("CompData on the link", 4);
    idle();
    link_i[LinkDatCredit+1] = 1'b1;
    next_cycle();
    idle();

    // A protocol error event on the REQ lane
    evt_valid_i      = 3'b001;
    evt_addr_valid_i = 3'b001;
    evt_addr_i       = {3{$urandom, 16'd0}};
    evt_code_i       = {Channels{8'd3}};
    expect_flag("protocol error event", 6);
    idle();
    repeat (DrainCycles) next_cycle();
    if (wdata_lines != 1 || wdata_drops != 1) begin
      errors = errors + 1;
      $display("ERROR %0d WriteData lines passed and %0d dropped, expected one of each",
               wdata_lines, wdata_drops);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_mnt_gate: PASS");
    else $display("tb_crw_mnt_gate: FAIL");
    $finish;
  end

endmodule
