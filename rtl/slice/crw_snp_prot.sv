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
    // one event lane per channel
    output logic     [Channels-1:0] err_valid_o,
    output err_evt_t                err_o       [Channels]
);

  // ===========================================================================
  // Event lanes
  // ===========================================================================

  // Every channel keeps its own lane into the error record, so no event waits for another
  // and each carries its own details
  err_evt_t arrival[Channels];

  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      arrival[ch]            = '0;
      arrival[ch].src        = ErrSrcProt;
      arrival[ch].sev        = SevContained;
      arrival[ch].addr_valid = addr_valid_i[ch];
      arrival[ch].addr       = addr_valid_i[ch] ? addr_i[ch] : '0;
      arrival[ch].syndrome   = code_i[ch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_o <= '0;
      for (int ch = 0; ch < Channels; ch++) begin
        err_o[ch] <= '0;
      end
    end else begin
      err_valid_o <= valid_i;
      for (int ch = 0; ch < Channels; ch++) begin
        if (valid_i[ch]) begin
          err_o[ch] <= arrival[ch];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  for (genvar ch = 0; ch < Channels; ch++) begin : g_lane_check
    a_lane_protocol :
    assert property (@(posedge clk) disable iff (!rst_n)
                     err_valid_o[ch] |-> (err_o[ch].src == ErrSrcProt) &&
                                         (err_o[ch].sev == SevContained));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
