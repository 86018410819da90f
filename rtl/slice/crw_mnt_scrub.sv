// =============================================================================
// crw_mnt_scrub.sv : Patrol scrubber of one slice
// =============================================================================

module crw_mnt_scrub
  import crw_pkg::*;
#(
    parameter cfg_t Cfg       = CrwCfgFull,
    parameter type  mnt_req_t = crw_pkg::mnt_req_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable_i,
    input  logic [ScrubIntervalWidth-1:0] interval_i,
    output logic                          req_valid_o,
    output mnt_req_t                      req_o,
    input  logic                          req_ready_i
);

  // Pass k reads filter set k mod SfSets, which holds LLC set k mod LlcSets
  // in its low bits, and the data of way k / SfSets
  localparam int unsigned SetWidth = $clog2(Cfg.SfSets);
  localparam int unsigned WayWidth = $clog2(Cfg.LlcWays);
  localparam int unsigned CountWidth = SetWidth + WayWidth;

  if (Cfg.SfSets < Cfg.LlcSets) begin : g_set_check
    $error("crw_mnt_scrub: the filter set must hold every LLC set bit");
  end

  logic [ScrubIntervalWidth-1:0] timer_q;
  logic [        CountWidth-1:0] pass_q;
  logic                          pend_q;
  logic                          expire;

  assign expire = (timer_q + 1'b1 >= interval_i);

  // Interval timer and pass count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      pass_q  <= '0;
      pend_q  <= 1'b0;
    end else begin
      if (!enable_i) begin
        timer_q <= '0;
      end else if (expire) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end

      // A pass still waiting for a tracker when the next one falls due is not doubled
      if (req_valid_o && req_ready_i) begin
        pend_q <= 1'b0;
        pass_q <= pass_q + 1'b1;
      end else if (enable_i && expire) begin
        pend_q <= 1'b1;
      end
    end
  end

  assign req_valid_o = pend_q && enable_i;

  always_comb begin
    req_o      = '0;
    req_o.kind = MntPassScrub;
    req_o.addr = addr_t'({pass_q[SetWidth-1:0], LineOffWidth'(0)});
    req_o.way  = llc_way_t'(pass_q[CountWidth-1:SetWidth]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_interval_floor :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i |-> interval_i >= 24'd16);
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_o && !req_ready_i |=> !enable_i || (req_valid_o && $stable(req_o)));

endmodule
