// =============================================================================
// tb_crw_hn_gate.sv : reset from X on the crw_hn_small netlist
// =============================================================================

`timescale 1ns / 10ps

`include "crw_hn_gate_masks.vh"

module tb_crw_hn_gate;

  localparam real ClockPeriod = 2.5;
  localparam int ResetCycles = 8;

  localparam int NumCores = `CRW_GATE_NUM_CORES;
  localparam int NumIo = `CRW_GATE_NUM_IO;
  localparam int NumSlices = `CRW_GATE_NUM_SLICES;
  localparam int PortInWidth = `CRW_GATE_PORT_IN_WIDTH;
  localparam int PortOutWidth = `CRW_GATE_PORT_OUT_WIDTH;
  localparam int AxiReqWidth = `CRW_GATE_AXI_REQ_WIDTH;
  localparam int AxiRspWidth = `CRW_GATE_AXI_RSP_WIDTH;
  localparam int ApbReqWidth = `CRW_GATE_APB_REQ_WIDTH;
  localparam int ApbRspWidth = `CRW_GATE_APB_RSP_WIDTH;

  // =========================================================================
  // Ports
  // =========================================================================

  reg                              clk;
  reg                              rst_n;
  reg  [ NumCores*PortInWidth-1:0] core_in;
  wire [NumCores*PortOutWidth-1:0] core_out;
  reg  [    NumIo*AxiReqWidth-1:0] io_req;
  wire [    NumIo*AxiRspWidth-1:0] io_rsp;
  wire [NumSlices*AxiReqWidth-1:0] mem_req;
  reg  [NumSlices*AxiRspWidth-1:0] mem_rsp;
  reg  [          ApbReqWidth-1:0] apb_req;
  wire [          ApbRspWidth-1:0] apb_rsp;
  wire                             irq;

  crw_hn_small u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_in_i    (core_in),
      .core_out_o   (core_out),
      .io_axi_req_i (io_req),
      .io_axi_rsp_o (io_rsp),
      .mem_axi_req_o(mem_req),
      .mem_axi_rsp_i(mem_rsp),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .irq_o        (irq)
  );

  // =========================================================================
  // Output checks
  // =========================================================================

  // A payload counts only when its valid is known high. Masking with & keeps
  // an unknown bit unknown only where the mask is set.
  function automatic integer unknown_channel(input logic [4095:0] port, input logic [4095:0] valid,
                                             input logic [4095:0] payload);
    unknown_channel = ((port & valid) === valid) && (^(port & payload) === 1'bx);
  endfunction

  function automatic integer unknown_port_out(input logic [PortOutWidth-1:0] port);
    unknown_port_out = (^(port & `CRW_GATE_PORT_OUT_CONTROL) === 1'bx) +
        unknown_channel(port, `CRW_GATE_PORT_OUT_SNP_VALID, `CRW_GATE_PORT_OUT_SNP) +
        unknown_channel(port, `CRW_GATE_PORT_OUT_RSP_VALID, `CRW_GATE_PORT_OUT_RSP) +
        unknown_channel(port, `CRW_GATE_PORT_OUT_DAT_VALID, `CRW_GATE_PORT_OUT_DAT);
  endfunction

  function automatic integer unknown_axi_req(input logic [AxiReqWidth-1:0] port);
    unknown_axi_req = (^(port & `CRW_GATE_AXI_REQ_CONTROL) === 1'bx) +
        unknown_channel(port, `CRW_GATE_AXI_REQ_AW_VALID, `CRW_GATE_AXI_REQ_AW) +
        unknown_channel(port, `CRW_GATE_AXI_REQ_W_VALID, `CRW_GATE_AXI_REQ_W) +
        unknown_channel(port, `CRW_GATE_AXI_REQ_AR_VALID, `CRW_GATE_AXI_REQ_AR);
  endfunction

  function automatic integer unknown_axi_rsp(input logic [AxiRspWidth-1:0] port);
    unknown_axi_rsp = (^(port & `CRW_GATE_AXI_RSP_CONTROL) === 1'bx) +
        unknown_channel(port, `CRW_GATE_AXI_RSP_B_VALID, `CRW_GATE_AXI_RSP_B) +
        unknown_channel(port, `CRW_GATE_AXI_RSP_R_VALID, `CRW_GATE_AXI_RSP_R);
  endfunction

  reg     checking;
  integer cycle;
  integer unknown_cycles;
  integer busy_cycles;
  integer unknown;
  integer busy;
  integer index;
  integer slot;

  initial begin
    checking       = 1'b0;
    cycle          = 0;
    unknown_cycles = 0;
    busy_cycles    = 0;
  end

  // Outputs are sampled on the falling edge from the second cycle of reset. Besides
  // being known, an idle block must send nothing but credits and raise no
  // interrupt.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      unknown = (^(apb_rsp & `CRW_GATE_APB_RSP_CONTROL) === 1'bx) + (irq === 1'bx);
      busy    = (irq !== 1'b0);
      for (index = 0; index < NumCores; index = index + 1) begin
        unknown = unknown + unknown_port_out(core_out[index*PortOutWidth+:PortOutWidth]);
        busy = busy + ((core_out[index*PortOutWidth+:PortOutWidth] &
                        `CRW_GATE_PORT_OUT_VALID) !== 0);
      end
      for (index = 0; index < NumSlices; index = index + 1) begin
        unknown = unknown + unknown_axi_req(mem_req[index*AxiReqWidth+:AxiReqWidth]);
        busy = busy + ((mem_req[index*AxiReqWidth+:AxiReqWidth] & `CRW_GATE_AXI_REQ_VALID) !== 0);
      end
      for (index = 0; index < NumIo; index = index + 1) begin
        unknown = unknown + unknown_axi_rsp(io_rsp[index*AxiRspWidth+:AxiRspWidth]);
        busy = busy + ((io_rsp[index*AxiRspWidth+:AxiRspWidth] & `CRW_GATE_AXI_RSP_VALID) !== 0);
      end
      if (unknown != 0) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display(
              "ERROR cycle %0d: %0d control outputs or valid payloads unknown", cycle, unknown
          );
      end
      if (busy != 0) begin
        busy_cycles = busy_cycles + 1;
        if (busy_cycles <= 10)
          $display("ERROR cycle %0d: %0d valids or irq_o raised while idle", cycle, busy);
      end
    end
  end

  // =========================================================================
  // Stimulus
  // =========================================================================

  initial clk = 1'b0;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Every input valid and credit is low, the block's AXI readys are high, and
  // every payload stays unknown, as the flops behind it would be after power-up
  initial begin
    rst_n = 1'b0;
    for (slot = 0; slot < NumCores; slot = slot + 1) begin
      core_in[slot*PortInWidth+:PortInWidth] = {PortInWidth{1'bx}} & ~`CRW_GATE_PORT_IN_CONTROL;
    end
    for (index = 0; index < NumIo; index = index + 1) begin
      io_req[index*AxiReqWidth+:AxiReqWidth] =
          ({AxiReqWidth{1'bx}} & ~`CRW_GATE_AXI_REQ_CONTROL) | `CRW_GATE_AXI_REQ_READY;
    end
    for (index = 0; index < NumSlices; index = index + 1) begin
      mem_rsp[index*AxiRspWidth+:AxiRspWidth] =
          ({AxiRspWidth{1'bx}} & ~`CRW_GATE_AXI_RSP_CONTROL) | `CRW_GATE_AXI_RSP_READY;
    end
    apb_req = {ApbReqWidth{1'bx}} & ~`CRW_GATE_APB_REQ_CONTROL;
  end

  integer idle_cycles;

  initial begin
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 200;

    // Reset
    @(negedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(negedge clk);
    rst_n = 1'b1;

    // Idle
    repeat (idle_cycles) @(negedge clk);

    $display("cycles %0d, cycles with unknown outputs %0d, busy cycles %0d", cycle, unknown_cycles,
             busy_cycles);
    if (unknown_cycles == 0 && busy_cycles == 0) $display("tb_crw_hn_gate: PASS");
    else $display("tb_crw_hn_gate: FAIL");
    $finish;
  end

endmodule
