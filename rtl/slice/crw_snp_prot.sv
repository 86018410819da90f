// =============================================================================
// crw_snp_prot.sv : Protocol error events of the slice link
// =============================================================================

module crw_snp_prot
  import crw_pkg::*;
#(
    localparam int unsigned Channels   = 3,
    localparam int unsigned CountWidth = 16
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

  localparam logic [CountWidth-1:0] CountMax = '1;

  // ===========================================================================
  // Pending events per channel
  // ===========================================================================

  // Each channel counts its events not yet sent and keeps the details of the oldest. Later
  // events of a busy channel are sent with those details, because only the count of them
  // reaches the registers unless the record was cleared in between. The count saturates
  // where the error counters do.
  logic     [CountWidth-1:0] pending_q[Channels];
  err_evt_t                  event_q  [Channels];
  logic     [  Channels-1:0] waiting;
  logic     [  Channels-1:0] pick;
  logic     [  Channels-1:0] leaves;
  logic     [           1:0] pick_idx_unused;
  logic                      pick_any;

  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      waiting[ch] = (pending_q[ch] != '0);
    end
  end

  // Round robin over the channels, so a channel with a steady stream of errors never holds
  // back the others
  crw_rr_arb #(
      .N(Channels)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (waiting),
      .advance_i  (pick_any),
      .gnt_o      (pick),
      .gnt_idx_o  (pick_idx_unused),
      .gnt_valid_o(pick_any)
  );

  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      leaves[ch] = pick[ch] && (pending_q[ch] == CountWidth'(1));
    end
  end

  // ===========================================================================
  // Counts and details
  // ===========================================================================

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
      for (int ch = 0; ch < Channels; ch++) begin
        pending_q[ch] <= '0;
        event_q[ch]   <= '0;
      end
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        if (valid_i[ch] && !pick[ch]) begin
          if (pending_q[ch] != CountMax) begin
            pending_q[ch] <= pending_q[ch] + 1'b1;
          end
        end else if (!valid_i[ch] && pick[ch]) begin
          pending_q[ch] <= pending_q[ch] - 1'b1;
        end
        if (valid_i[ch] && (!waiting[ch] || leaves[ch])) begin
          event_q[ch] <= arrival[ch];
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= pick_any;
      for (int ch = 0; ch < Channels; ch++) begin
        if (pick[ch]) begin
          err_o <= event_q[ch];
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
  a_out_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting != '0) |-> pick_any);
  /* verilator lint_on SYNCASYNCNET */

endmodule
