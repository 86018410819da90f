// =============================================================================
// crw_ras_err.sv : Error record and counters of one slice
// =============================================================================

module crw_ras_err
  import crw_pkg::*;
  import crw_ras_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // events, one lane per source
    input  logic      [NumErrSrc-1:0] err_valid_i,
    input  err_evt_t                  err_evt_i  [NumErrSrc],
    input  count_t                    ce_thresh_i[NumErrSrc],
    // register access in the execute stage
    input  logic                      acc_valid_i,
    input  logic                      acc_sel_i,
    input  err_reg_e                  acc_reg_i,
    input  logic                      acc_write_i,
    input  reg_data_t                 acc_wdata_i,
    input  reg_data_t                 acc_wmask_i,
    output reg_data_t                 rdata_o,
    // interrupt status set pulses
    output logic                      ce_hit_o,
    output logic                      uncorr_o,
    output logic                      uncont_o
);

  localparam count_t CountMax = '1;

  typedef struct packed {
    err_sev_e   sev;
    err_src_e   src;
    logic       addr_valid;
    addr_t      addr;
    err_set_t   set;
    llc_way_t   way;
    logic [7:0] syndrome;
  } record_t;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // These flops are placed at the slice edge. Only the record choice lies
  // between them and the second stage, so the wire across the die has most of
  // a cycle.
  logic     [NumErrSrc-1:0] in_valid_q;
  err_evt_t                 in_evt_q   [NumErrSrc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int src = 0; src < NumErrSrc; src++) begin
      in_evt_q[src] <= err_evt_i[src];
    end
  end

  // ===========================================================================
  // Record candidate
  // ===========================================================================

  // Of the events of one cycle the record takes the most severe, and of those
  // the one with the lowest source number. The others set OVERFLOW.
  logic    [NumErrSrc-1:0] lane_ce;
  logic    [NumErrSrc-1:0] lane_ue;
  logic    [NumErrSrc-1:0] lane_cont;
  logic    [NumErrSrc-1:0] lane_uncont;
  logic    [NumErrSrc-1:0] pick_set;
  logic    [NumErrSrc-1:0] pick;
  record_t                 pick_rec;

  always_comb begin
    for (int src = 0; src < NumErrSrc; src++) begin
      lane_ce[src]     = in_valid_q[src] && (in_evt_q[src].sev == SevCorrected);
      lane_cont[src]   = in_valid_q[src] && (in_evt_q[src].sev == SevContained);
      lane_uncont[src] = in_valid_q[src] && !lane_ce[src] && !lane_cont[src];
      lane_ue[src]     = lane_cont[src] || lane_uncont[src];
    end
    pick_set = (|lane_uncont) ? lane_uncont : ((|lane_cont) ? lane_cont : lane_ce);
    pick     = pick_set & ~(pick_set - NumErrSrc'(1));
  end

  always_comb begin
    pick_rec = '0;
    for (int src = 0; src < NumErrSrc; src++) begin
      if (pick[src]) begin
        pick_rec = '{
            sev: lane_ce[src] ? SevCorrected : (lane_cont[src] ? SevContained : SevUncontained),
            src: err_src_e'(src),
            addr_valid: in_evt_q[src].addr_valid,
            addr: in_evt_q[src].addr_valid ? in_evt_q[src].addr : '0,
            set: in_evt_q[src].set,
            way: in_evt_q[src].way,
            syndrome: in_evt_q[src].syndrome
        };
      end
    end
  end

  // Second stage: counts per lane and the chosen record
  logic    [NumErrSrc-1:0] ev_ce_q;
  logic    [NumErrSrc-1:0] ev_ue_q;
  logic                    ev_any_q;
  logic                    ev_many_q;
  logic                    ev_cont_q;
  logic                    ev_uncont_q;
  record_t                 ev_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ce_q     <= '0;
      ev_ue_q     <= '0;
      ev_any_q    <= 1'b0;
      ev_many_q   <= 1'b0;
      ev_cont_q   <= 1'b0;
      ev_uncont_q <= 1'b0;
      ev_rec_q    <= '0;
    end else begin
      ev_ce_q     <= lane_ce;
      ev_ue_q     <= lane_ue;
      ev_any_q    <= |in_valid_q;
      ev_many_q   <= (in_valid_q & (in_valid_q - NumErrSrc'(1))) != '0;
      ev_cont_q   <= |lane_cont;
      ev_uncont_q <= |lane_uncont;
      if (|in_valid_q) begin
        ev_rec_q <= pick_rec;
      end
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================

  logic    rec_valid_q;
  logic    rec_overflow_q;
  record_t rec_q;
  logic    status_write;
  logic    rec_clear;

  assign status_write = acc_valid_i && acc_sel_i && acc_write_i && (acc_reg_i == ErrRegStatus);
  assign rec_clear = status_write && acc_wmask_i[ErrStatusValidBit] &&
      acc_wdata_i[ErrStatusValidBit];

  // An event in the cycle of the clearing write becomes the new first error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q    <= 1'b0;
      rec_overflow_q <= 1'b0;
      rec_q          <= '0;
    end else if (ev_any_q && (!rec_valid_q || rec_clear)) begin
      rec_valid_q    <= 1'b1;
      rec_overflow_q <= ev_many_q;
      rec_q          <= ev_rec_q;
    end else if (rec_clear) begin
      rec_valid_q    <= 1'b0;
      rec_overflow_q <= 1'b0;
      rec_q          <= '0;
    end else if (ev_any_q) begin
      rec_overflow_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_t                 ce_q       [NumErrSrc];
  count_t                 ue_q       [NumErrSrc];
  count_t                 ce_base    [NumErrSrc];
  count_t                 ue_base    [NumErrSrc];
  logic                   count_write[NumErrSrc];
  logic   [NumErrSrc-1:0] ce_cross;

  // A written counter takes the written bytes, and an event of the same cycle
  // is added to that value.
  always_comb begin
    for (int src = 0; src < NumErrSrc; src++) begin
      count_write[src] = acc_valid_i && acc_sel_i && acc_write_i &&
          (acc_reg_i == err_reg_e'(4'(ErrRegCount0) + 4'(src)));
      ce_base[src] = ce_q[src];
      ue_base[src] = ue_q[src];
      if (count_write[src]) begin
        ce_base[src] = (ce_q[src] & ~acc_wmask_i[CountWidth-1:0]) |
            (acc_wdata_i[CountWidth-1:0] & acc_wmask_i[CountWidth-1:0]);
        ue_base[src] = (ue_q[src] & ~acc_wmask_i[2*CountWidth-1:CountWidth]) |
            (acc_wdata_i[2*CountWidth-1:CountWidth] & acc_wmask_i[2*CountWidth-1:CountWidth]);
      end
      ce_cross[src] = ev_ce_q[src] && (ce_base[src] != CountMax) && (ce_thresh_i[src] != '0) &&
          ((ce_base[src] + count_t'(1)) == ce_thresh_i[src]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int src = 0; src < NumErrSrc; src++) begin
        ce_q[src] <= '0;
        ue_q[src] <= '0;
      end
    end else begin
      for (int src = 0; src < NumErrSrc; src++) begin
        ce_q[src] <= ce_base[src] + count_t'(ev_ce_q[src] && (ce_base[src] != CountMax));
        ue_q[src] <= ue_base[src] + count_t'(ev_ue_q[src] && (ue_base[src] != CountMax));
      end
    end
  end

  // ===========================================================================
  // Interrupt status pulses
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_hit_o <= 1'b0;
      uncorr_o <= 1'b0;
      uncont_o <= 1'b0;
    end else begin
      ce_hit_o <= |ce_cross;
      uncorr_o <= ev_cont_q;
      uncont_o <= ev_uncont_q;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  reg_data_t rd_value;

  always_comb begin
    rd_value = '0;
    case (acc_reg_i)
      ErrRegStatus: begin
        rd_value[ErrStatusAddrValidBit] = rec_q.addr_valid;
        rd_value[ErrStatusSrcLsb+:3]    = rec_q.src;
        rd_value[ErrStatusSevLsb+:2]    = rec_q.sev;
        rd_value[ErrStatusOverflowBit]  = rec_overflow_q;
        rd_value[ErrStatusValidBit]     = rec_valid_q;
      end
      ErrRegAddrLo: rd_value = rec_q.addr[31:0];
      ErrRegAddrHi: rd_value = reg_data_t'(rec_q.addr[AddrWidth-1:32]);
      ErrRegLoc: begin
        rd_value[ErrLocWayLsb+:MaxLlcWayW] = rec_q.way;
        rd_value[MaxSfSetW-1:0]            = rec_q.set;
      end
      ErrRegSynd:   rd_value = reg_data_t'(rec_q.syndrome);
      default: begin
        for (int src = 0; src < NumErrSrc; src++) begin
          if (acc_reg_i == err_reg_e'(4'(ErrRegCount0) + 4'(src))) begin
            rd_value = {ue_q[src], ce_q[src]};
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_o <= '0;
    end else begin
      rdata_o <= (acc_valid_i && acc_sel_i && !acc_write_i) ? rd_value : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar src = 0; src < NumErrSrc; src++) begin : g_lane_check
    a_lane_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_q[src] |-> in_evt_q[src].src == err_src_e'(src));
    a_lane_severity :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_q[src] |-> in_evt_q[src].sev inside {SevCorrected, SevContained, SevUncontained});
  end

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && ((|in_valid_q) == (|pick)));
  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_overflow_q |-> rec_valid_q);
  a_empty_record_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_valid_q |-> rec_q == '0);

endmodule
