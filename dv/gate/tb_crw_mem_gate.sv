// =============================================================================
// tb_crw_mem_gate.sv : reset from X on the crw_mem_layout netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_crw_mem_gate;

  localparam real ClockPeriod = 2.5;
  localparam real InputDelay = 0.2;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int Reads = 4;
  localparam int Writes = 2;
  localparam int WaitCycles = 32;
  localparam int DrainCycles = 16;

  localparam int AddrWidth = 48;
  localparam int LineOffWidth = 6;
  localparam int DbidWidth = 6;
  localparam int SlotWidth = 5;
  localparam int LineWidth = 512;
  localparam int BeatWidth = 256;
  localparam int AxiIdWidth = 6;
  localparam int ErrorWidth = 78;
  localparam int LostWidth = 14;
  localparam int AxiReqWidth = 453;
  localparam int AxiRspWidth = 279;
  localparam int AxWidth = 79;
  localparam int WWidth = 290;
  localparam int BWidth = 8;
  localparam int RWidth = 266;
  localparam int NumTrk = 48;

  // Request fields, from the least significant bit
  localparam int ReqRReady = 0;
  localparam int ReqAr = 1;
  localparam int ReqArValid = ReqAr + AxWidth;
  localparam int ReqBReady = ReqArValid + 1;
  localparam int ReqW = ReqBReady + 1;
  localparam int ReqWValid = ReqW + WWidth;
  localparam int ReqAw = ReqWValid + 1;
  localparam int ReqAwValid = ReqAw + AxWidth;
  localparam int AxId = AxWidth - AxiIdWidth;

  // Response fields, from the least significant bit
  localparam int RspR = 0;
  localparam int RspRValid = RspR + RWidth;
  localparam int RspArReady = RspRValid + 1;
  localparam int RspB = RspArReady + 1;
  localparam int RspBValid = RspB + BWidth;
  localparam int RspWReady = RspBValid + 1;
  localparam int RspAwReady = RspWReady + 1;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                    clk;
  reg                    rst_n;
  reg                    rd_valid_i;
  wire                   rd_ready_o;
  reg  [  AddrWidth-1:0] rd_addr_i;
  reg  [  DbidWidth-1:0] rd_trk_i;
  wire [  SlotWidth-1:0] rd_slot_o;
  wire                   fill_valid_o;
  reg                    fill_ready_i;
  wire [  SlotWidth-1:0] fill_slot_o;
  wire [  DbidWidth-1:0] fill_trk_o;
  wire                   fill_poison_o;
  wire                   fill_direct_o;
  wire [  LineWidth-1:0] fill_line_o;
  reg  [     NumTrk-1:0] fill_room_i;
  reg                    rbuf_rd_valid_i;
  reg  [  SlotWidth-1:0] rbuf_rd_slot_i;
  wire                   rbuf_rd_valid_o;
  wire [  LineWidth-1:0] rbuf_rd_data_o;
  wire [            1:0] rbuf_rd_poison_o;
  reg                    rbuf_free_i;
  reg  [  SlotWidth-1:0] rbuf_free_slot_i;
  wire [  SlotWidth-1:0] wr_avail_o;
  reg                    wr_rsv_i;
  reg                    wr_valid_i;
  reg  [  AddrWidth-1:0] wr_addr_i;
  reg  [  LineWidth-1:0] wr_data_i;
  reg                    wr_poison_i;
  wire [AxiReqWidth-1:0] axi_req_o;
  reg  [AxiRspWidth-1:0] axi_rsp_i;
  wire                   err_valid_o;
  wire [ ErrorWidth-1:0] err_o;
  wire [  LostWidth-1:0] err_lost_o;

  crw_mem_layout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid_i      (rd_valid_i),
      .rd_ready_o      (rd_ready_o),
      .rd_addr_i       (rd_addr_i),
      .rd_trk_i        (rd_trk_i),
      .rd_slot_o       (rd_slot_o),
      .fill_valid_o    (fill_valid_o),
      .fill_ready_i    (fill_ready_i),
      .fill_slot_o     (fill_slot_o),
      .fill_trk_o      (fill_trk_o),
      .fill_poison_o   (fill_poison_o),
      .fill_direct_o   (fill_direct_o),
      .fill_line_o     (fill_line_o),
      .fill_room_i     (fill_room_i),
      .rbuf_rd_valid_i (rbuf_rd_valid_i),
      .rbuf_rd_slot_i  (rbuf_rd_slot_i),
      .rbuf_rd_valid_o (rbuf_rd_valid_o),
      .rbuf_rd_data_o  (rbuf_rd_data_o),
      .rbuf_rd_poison_o(rbuf_rd_poison_o),
      .rbuf_free_i     (rbuf_free_i),
      .rbuf_free_slot_i(rbuf_free_slot_i),
      .wr_avail_o      (wr_avail_o),
      .wr_rsv_i        (wr_rsv_i),
      .wr_valid_i      (wr_valid_i),
      .wr_addr_i       (wr_addr_i),
      .wr_data_i       (wr_data_i),
      .wr_poison_i     (wr_poison_i),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_lost_o      (err_lost_o)
  );

  // =========================================================================
  // Clock and checks
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  wire aw_valid = axi_req_o[ReqAwValid];
  wire w_valid = axi_req_o[ReqWValid];
  wire b_ready = axi_req_o[ReqBReady];
  wire ar_valid = axi_req_o[ReqArValid];
  wire r_ready = axi_req_o[ReqRReady];
  wire [AxiIdWidth-1:0] ar_id = axi_req_o[ReqAr+AxId+:AxiIdWidth];
  wire [AxiIdWidth-1:0] aw_id = axi_req_o[ReqAw+AxId+:AxiIdWidth];

  // Outputs that must be known on every falling edge after reset
  wire [2*SlotWidth+LostWidth+8-1:0] control = {
    rd_ready_o,
    rd_ready_o ? rd_slot_o : {SlotWidth{1'b0}},
    fill_valid_o,
    rbuf_rd_valid_o,
    wr_avail_o,
    aw_valid,
    w_valid,
    b_ready,
    ar_valid,
    r_ready,
    err_valid_o,
    err_lost_o
  };

  // Fields read only with their valids
  wire [SlotWidth+DbidWidth+2+LineWidth+2+2*AxWidth+WWidth+ErrorWidth-1:0] qualified = {
    fill_valid_o ? {fill_slot_o, fill_trk_o, fill_poison_o, fill_direct_o} :
                   {(SlotWidth + DbidWidth + 2) {1'b0}},
    rbuf_rd_valid_o ? {rbuf_rd_data_o, rbuf_rd_poison_o} : {(LineWidth + 2) {1'b0}},
    aw_valid ? axi_req_o[ReqAw+:AxWidth] : {AxWidth{1'b0}},
    w_valid ? axi_req_o[ReqW+:WWidth] : {WWidth{1'b0}},
    ar_valid ? axi_req_o[ReqAr+:AxWidth] : {AxWidth{1'b0}},
    err_valid_o ? err_o : {ErrorWidth{1'b0}}
  };

  reg checking;
  integer errors;
  integer unknown_cycles;
  integer cycle;
  integer checked;

  initial begin
    checking       = 1'b0;
    errors         = 0;
    unknown_cycles = 0;
    cycle          = 0;
    checked        = 0;
  end

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      if (^{control, qualified} === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display(
              "ERROR cycle %0d: unknown outputs, control %h qualified %h", cycle, control, qualified
          );
      end
      if (err_valid_o === 1'b1) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: error event on clean traffic", cycle);
      end
      if (err_lost_o !== '0) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: lost error count %h on clean traffic", cycle, err_lost_o);
      end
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
      rd_valid_i       = 1'bx;
      rd_addr_i        = 'x;
      rd_trk_i         = 'x;
      fill_ready_i     = 1'bx;
      fill_room_i      = 'x;
      rbuf_rd_valid_i  = 1'bx;
      rbuf_rd_slot_i   = 'x;
      rbuf_free_i      = 1'bx;
      rbuf_free_slot_i = 'x;
      wr_rsv_i         = 1'bx;
      wr_valid_i       = 1'bx;
      wr_addr_i        = 'x;
      wr_data_i        = 'x;
      wr_poison_i      = 1'bx;
      axi_rsp_i        = 'x;
    end
  endtask

  // Every valid low and every ready high; the subordinate has nothing to send
  task automatic idle;
    begin
      rd_valid_i            = 1'b0;
      rd_addr_i             = 'x;
      rd_trk_i              = 'x;
      fill_ready_i          = 1'b1;
      fill_room_i           = '1;
      rbuf_rd_valid_i       = 1'b0;
      rbuf_rd_slot_i        = 'x;
      rbuf_free_i           = 1'b0;
      rbuf_free_slot_i      = 'x;
      wr_rsv_i              = 1'b0;
      wr_valid_i            = 1'b0;
      wr_addr_i             = 'x;
      wr_data_i             = 'x;
      wr_poison_i           = 1'bx;
      axi_rsp_i             = 'x;
      axi_rsp_i[RspAwReady] = 1'b1;
      axi_rsp_i[RspWReady]  = 1'b1;
      axi_rsp_i[RspBValid]  = 1'b0;
      axi_rsp_i[RspArReady] = 1'b1;
      axi_rsp_i[RspRValid]  = 1'b0;
    end
  endtask

  // One read burst of two beats, OKAY, on the ID of the request
  task automatic read_data(input [AxiIdWidth-1:0] id);
    integer beat;
    begin
      for (beat = 0; beat < 2; beat = beat + 1) begin
        axi_rsp_i[RspRValid] = 1'b1;
        axi_rsp_i[RspR+:RWidth] = {id, {8{$urandom}}, 2'b00, beat == 1, 1'b0};
        next_cycle();
        axi_rsp_i[RspRValid] = 1'b0;
        axi_rsp_i[RspR+:RWidth] = 'x;
      end
    end
  endtask

  reg     [AxiIdWidth-1:0] id;
  reg     [ SlotWidth-1:0] slot;
  integer                  access;
  integer                  wait_cycle;
  reg                      seen;

  initial begin
    rst_n = 1'b0;
    unknown_inputs();

    // Reset
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    idle();
    checking = 1'b1;
    repeat (IdleCycles) next_cycle();

    // Line reads: request, AR, two R beats, the fill and the slot's release
    for (access = 0; access < Reads; access = access + 1) begin
      rd_valid_i = 1'b1;
      rd_addr_i  = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
      rd_trk_i = DbidWidth'(access);
      @(negedge clk);
      if (rd_ready_o !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR read %0d refused", access);
      end
      next_cycle();
      idle();

      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        if (ar_valid === 1'b1) begin
          seen = 1'b1;
          id   = ar_id;
        end
        next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR read %0d sent no AR", access);
      end else begin
        read_data(id);
      end

      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        if (fill_valid_o === 1'b1) begin
          seen = 1'b1;
          slot = fill_slot_o;
        end
        next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR read %0d gave no fill", access);
      end else begin
        rbuf_free_i      = 1'b1;
        rbuf_free_slot_i = slot;
        next_cycle();
        idle();
      end
    end

    // Line writes: reservation, the line, AW and W, and the B response
    for (access = 0; access < Writes; access = access + 1) begin
      wr_rsv_i = 1'b1;
      next_cycle();
      idle();
      wr_valid_i = 1'b1;
      wr_addr_i   = {$urandom, $urandom} & {{(AddrWidth - LineOffWidth) {1'b1}}, {LineOffWidth{1'b0}}};
      wr_data_i = {16{$urandom}};
      wr_poison_i = 1'b0;
      next_cycle();
      idle();

      seen = 1'b0;
      for (wait_cycle = 0; wait_cycle < WaitCycles && !seen; wait_cycle = wait_cycle + 1) begin
        @(negedge clk);
        if (aw_valid === 1'b1) begin
          seen = 1'b1;
          id   = aw_id;
        end
        next_cycle();
      end
      if (!seen) begin
        errors = errors + 1;
        $display("ERROR write %0d sent no AW", access);
      end
      repeat (4) next_cycle();
      axi_rsp_i[RspBValid] = 1'b1;
      axi_rsp_i[RspB+:BWidth] = {id, 2'b00};
      next_cycle();
      idle();
    end
    repeat (DrainCycles) next_cycle();
    if (wr_avail_o !== 5'd16) begin
      errors = errors + 1;
      $display("ERROR %0d write entries free after the writes, expected 16", wr_avail_o);
    end

    $display("cycles %0d, checked %0d, cycles with unknown outputs %0d, other errors %0d", cycle,
             checked, unknown_cycles, errors);
    if (checked > 0 && unknown_cycles == 0 && errors == 0) $display("tb_crw_mem_gate: PASS");
    else $display("tb_crw_mem_gate: FAIL");
    $finish;
  end

endmodule
