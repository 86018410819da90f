// =============================================================================
// crw_snp_prot.sv : Protocol error events of the slice link
// =============================================================================

module crw_snp_prot
  import crw_pkg::*;
#(
    localparam int unsigned Channels = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // one event per channel (REQ, RSP, DAT) and cycle
    input  logic     [Channels-1:0] valid_i,
    input  logic     [Channels-1:0] addr_valid_i,
    input  addr_t                   addr_i      [Channels],
    input  logic     [         7:0] code_i      [Channels],
    // one event per cycle
    output logic                    err_valid_o,
    output err_evt_t                err_o
);

  // Each channel holds one event. A second event on a channel whose event
  // has not left yet is dropped, because errors of one channel arrive at most
  // once a cycle and leave at one per cycle across the three channels.
  logic     [Channels-1:0] held_q;
  err_evt_t                event_q[Channels];
  logic     [Channels-1:0] pick;

  always_comb begin
    pick = '0;
    for (int ch = Channels - 1; ch >= 0; ch--) begin
      if (held_q[ch]) begin
        pick     = '0;
        pick[ch] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      err_valid_o <= 1'b0;
      err_o       <= '0;
      for (int ch = 0; ch < Channels; ch++) begin
        event_q[ch] <= '0;
      end
    end else begin
      err_valid_o <= |pick;
      for (int ch = 0; ch < Channels; ch++) begin
        if (pick[ch]) begin
          err_o <= event_q[ch];
        end
        if (valid_i[ch] && (!held_q[ch] || pick[ch])) begin
          held_q[ch]             <= 1'b1;
          event_q[ch]            <= '0;
          event_q[ch].src        <= ErrSrcProt;
          event_q[ch].sev        <= SevContained;
          event_q[ch].addr_valid <= addr_valid_i[ch];
          event_q[ch].addr       <= addr_valid_i[ch] ? addr_i[ch] : '0;
          event_q[ch].syndrome   <= code_i[ch];
        end else if (pick[ch]) begin
          held_q[ch] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  /* verilator lint_on SYNCASYNCNET */

endmodule
