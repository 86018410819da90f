// =============================================================================
// crw_ras_apb.sv : APB4 completer front end with registered response
// =============================================================================

module crw_ras_apb
  import crw_pkg::*;
#(
    parameter type apb_req_t = crw_pkg::apb_req_t,
    parameter type apb_rsp_t = crw_pkg::apb_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    // access to the register file, one cycle per transfer
    output logic                          acc_valid_o,
    output logic                          acc_write_o,
    output logic     [  ApbAddrWidth-1:0] acc_addr_o,
    output logic     [  ApbDataWidth-1:0] acc_wdata_o,
    output logic     [ApbDataWidth/8-1:0] acc_strb_o,
    // completion of that access
    input  logic                          rsp_valid_i,
    input  logic     [  ApbDataWidth-1:0] rsp_rdata_i,
    input  logic                          rsp_err_i
);

  // Completion limit of an access, counted from its setup phase
  localparam int unsigned MaxCycles = 16;
  localparam int unsigned WaitWidth = $clog2(MaxCycles + 1);

  logic                    active_q;
  logic                    capture;
  logic                    pready_q;
  logic [ApbDataWidth-1:0] prdata_q;
  logic                    pslverr_q;

  // ===========================================================================
  // Request capture
  // ===========================================================================

  // The access phase holds the request stable until PREADY, so it is taken
  // once, in its first cycle, and the transfer stays active until it ends.
  assign capture = apb_req_i.psel && apb_req_i.penable && !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      acc_valid_o <= 1'b0;
    end else begin
      acc_valid_o <= capture;
      if (capture) begin
        active_q <= 1'b1;
      end else if (pready_q) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_write_o <= 1'b0;
      acc_addr_o  <= '0;
      acc_wdata_o <= '0;
      acc_strb_o  <= '0;
    end else if (capture) begin
      acc_write_o <= apb_req_i.pwrite;
      acc_addr_o  <= apb_req_i.paddr;
      acc_wdata_o <= apb_req_i.pwdata;
      acc_strb_o  <= apb_req_i.pwrite ? apb_req_i.pstrb : '0;
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= rsp_valid_i;
      prdata_q  <= rsp_valid_i ? rsp_rdata_i : '0;
      pslverr_q <= rsp_valid_i && rsp_err_i;
    end
  end

  assign apb_rsp_o = '{pready: pready_q, prdata: prdata_q, pslverr: pslverr_q};

  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic                 setup_q;
  logic [WaitWidth-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      wait_q  <= '0;
    end else begin
      setup_q <= apb_req_i.psel && !apb_req_i.penable;
      if (apb_req_i.psel && !apb_req_i.penable) begin
        wait_q <= WaitWidth'(1);
      end else if (apb_req_i.psel && !pready_q && (wait_q != '1)) begin
        wait_q <= wait_q + WaitWidth'(1);
      end else if (pready_q) begin
        wait_q <= '0;
      end
    end
  end

  // Requester rules
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req_i.penable |-> apb_req_i.psel);
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req_i.psel && apb_req_i.penable && !active_q |-> setup_q);
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !pready_q |-> apb_req_i.psel && apb_req_i.penable &&
      $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.paddr
  ) && (!apb_req_i.pwrite || ($stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))));

  // Completer rules
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_q |-> active_q && apb_req_i.psel && apb_req_i.penable);
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready_q |=> !pready_q);
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_i |-> active_q && !pready_q);
  a_completion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pready_q |-> wait_q < WaitWidth'(MaxCycles));
  a_error_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

endmodule
