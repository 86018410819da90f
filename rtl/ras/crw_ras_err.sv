// =============================================================================
// crw_ras_err.sv : Error record and counters of one slice
// =============================================================================

module crw_ras_err
  import crw_pkg::*;
  import crw_ras_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // events, one lane per source and two more for protocol errors
    input  logic      [NumErrLanes-1:0] err_valid_i,
    input  err_evt_t                    err_evt_i  [NumErrLanes],
    // per source, the errors that found its error queue full
    input  err_lost_t                   err_lost_i [  NumErrSrc],
    input  count_t                      ce_thresh_i[  NumErrSrc],
    // register access in the execute stage
    input  logic                        acc_valid_i,
    input  logic                        acc_sel_i,
    input  err_reg_e                    acc_reg_i,
    input  logic                        acc_write_i,
    input  reg_data_t                   acc_wdata_i,
    input  reg_data_t                   acc_wmask_i,
    output reg_data_t                   rdata_o,
    // interrupt status set pulses
    output logic                        ce_hit_o,
    output logic                        uncorr_o,
    output logic                        uncont_o
);

  localparam count_t CountMax = '1;
  localparam int unsigned IncWidth = ErrLostWidth + 1;

  // Record candidates: the lane of source c/2 (even c) or its lost count
  // (odd c), then the two further protocol lanes
  localparam int unsigned NumCands = NumErrLanes + NumErrSrc;

  // ERR_SYND of a lost-error record
  localparam logic [7:0] SyndLost = 8'h80;

  typedef logic [IncWidth-1:0] inc_t;
  typedef logic [$bits(err_src_e)-1:0] src_idx_t;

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
  logic      [NumErrLanes-1:0] in_valid_q;
  err_evt_t                    in_evt_q   [NumErrLanes];
  err_lost_t                   in_lost_q  [  NumErrSrc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      for (int src = 0; src < NumErrSrc; src++) begin
        in_lost_q[src] <= '0;
      end
    end else begin
      in_valid_q <= err_valid_i;
      for (int src = 0; src < NumErrSrc; src++) begin
        in_lost_q[src] <= err_lost_i[src];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumErrLanes; lane++) begin
      in_evt_q[lane] <= err_evt_i[lane];
    end
  end

  // ===========================================================================
  // Record candidate
  // ===========================================================================

  // Of the events of one cycle the record takes the most severe, and of those
  // the one with the lowest source number, an event of a source ahead of its
  // lost errors. The others set OVERFLOW.
  logic    [NumErrLanes-1:0] lane_ce;
  logic    [NumErrLanes-1:0] lane_ue;
  logic    [NumErrLanes-1:0] lane_cont;
  logic    [NumErrLanes-1:0] lane_uncont;
  logic    [  NumErrSrc-1:0] lost_valid;
  logic    [  NumErrSrc-1:0] lost_many;
  logic    [  NumErrSrc-1:0] lost_cont;
  logic    [   NumCands-1:0] cand_valid;
  logic    [   NumCands-1:0] cand_cont;
  logic    [   NumCands-1:0] cand_uncont;
  record_t                   cand_rec    [ NumCands];
  logic    [   NumCands-1:0] pick_set;
  logic    [   NumCands-1:0] pick;
  record_t                   pick_rec;
  inc_t                      src_ce      [NumErrSrc];
  inc_t                      src_ue      [NumErrSrc];

  always_comb begin
    for (int lane = 0; lane < NumErrLanes; lane++) begin
      lane_ce[lane]     = in_valid_q[lane] && (in_evt_q[lane].sev == SevCorrected);
      lane_cont[lane]   = in_valid_q[lane] && (in_evt_q[lane].sev == SevContained);
      lane_uncont[lane] = in_valid_q[lane] && !lane_ce[lane] && !lane_cont[lane];
      lane_ue[lane]     = lane_cont[lane] || lane_uncont[lane];
    end
    for (int src = 0; src < NumErrSrc; src++) begin
      lost_valid[src] = (in_lost_q[src].ce != '0) || (in_lost_q[src].ue != '0);
      lost_cont[src] = in_lost_q[src].contained;
      lost_many[src]  = (in_lost_q[src].ce > ErrLostWidth'(1)) ||
          (in_lost_q[src].ue > ErrLostWidth'(1)) ||
          ((in_lost_q[src].ce != '0) && (in_lost_q[src].ue != '0));
    end
  end

  always_comb begin
    for (int cand = 0; cand < NumCands; cand++) begin
      int unsigned lane;
      src_idx_t    src;
      lane = (cand < 2 * NumErrSrc) ? cand / 2 : cand - NumErrSrc;
      src  = src_idx_t'(cand / 2);
      if ((cand < 2 * NumErrSrc) && (cand % 2 == 1)) begin
        cand_valid[cand] = lost_valid[src];
        cand_cont[cand]   = lost_valid[src] && in_lost_q[src].contained &&
            !in_lost_q[src].uncontained;
        cand_uncont[cand] = lost_valid[src] && in_lost_q[src].uncontained;
        cand_rec[cand] = '0;
        cand_rec[cand].sev = in_lost_q[src].uncontained ? SevUncontained :
            (in_lost_q[src].contained ? SevContained : SevCorrected);
        cand_rec[cand].src = err_src_e'(src);
        cand_rec[cand].syndrome = SyndLost;
      end else begin
        cand_valid[cand] = in_valid_q[lane];
        cand_cont[cand] = lane_cont[lane];
        cand_uncont[cand] = lane_uncont[lane];
        cand_rec[cand] = '{
            sev: lane_ce[lane] ? SevCorrected : (lane_cont[lane] ? SevContained : SevUncontained),
            src: err_lane_src(lane),
            addr_valid: in_evt_q[lane].addr_valid,
            addr: in_evt_q[lane].addr_valid ? in_evt_q[lane].addr : '0,
            set: in_evt_q[lane].set,
            way: in_evt_q[lane].way,
            syndrome: in_evt_q[lane].syndrome
        };
      end
    end
    pick_set = (|cand_uncont) ? cand_uncont : ((|cand_cont) ? cand_cont : cand_valid);
    pick     = pick_set & ~(pick_set - NumCands'(1));
  end

  // Per source, the errors of the cycle to be counted
  always_comb begin
    for (int src = 0; src < NumErrSrc; src++) begin
      src_ce[src] = inc_t'(in_lost_q[src].ce);
      src_ue[src] = inc_t'(in_lost_q[src].ue);
      for (int lane = 0; lane < NumErrLanes; lane++) begin
        if (err_lane_src(lane) == err_src_e'(src)) begin
          src_ce[src] = src_ce[src] + inc_t'(lane_ce[lane]);
          src_ue[src] = src_ue[src] + inc_t'(lane_ue[lane]);
        end
      end
    end
  end

  always_comb begin
    pick_rec = '0;
    for (int cand = 0; cand < NumCands; cand++) begin
      if (pick[cand]) begin
        pick_rec = cand_rec[cand];
      end
    end
  end

  // Second stage: counts per source and the chosen record
  inc_t    ev_ce_q     [NumErrSrc];
  inc_t    ev_ue_q     [NumErrSrc];
  logic    ev_any_q;
  logic    ev_many_q;
  logic    ev_cont_q;
  logic    ev_uncont_q;
  record_t ev_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int src = 0; src < NumErrSrc; src++) begin
        ev_ce_q[src] <= '0;
        ev_ue_q[src] <= '0;
      end
      ev_any_q    <= 1'b0;
      ev_many_q   <= 1'b0;
      ev_cont_q   <= 1'b0;
      ev_uncont_q <= 1'b0;
      ev_rec_q    <= '0;
    end else begin
      ev_ce_q     <= src_ce;
      ev_ue_q     <= src_ue;
      ev_any_q    <= |cand_valid;
      ev_many_q   <= ((cand_valid & (cand_valid - NumCands'(1))) != '0) || (|lost_many);
      ev_cont_q   <= (|lane_cont) || (|lost_cont);
      ev_uncont_q <= |cand_uncont;
      if (|cand_valid) begin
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
  logic   [ CountWidth:0] ce_sum     [NumErrSrc];
  logic   [ CountWidth:0] ue_sum     [NumErrSrc];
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
      // Protocol and lost errors can add more than one in a cycle, so the threshold is crossed
      // when it lies within the increment
      ce_sum[src] = {1'b0, ce_base[src]} + (CountWidth + 1)'(ev_ce_q[src]);
      ue_sum[src] = {1'b0, ue_base[src]} + (CountWidth + 1)'(ev_ue_q[src]);
      ce_cross[src] = (ev_ce_q[src] != '0) && (ce_base[src] != CountMax) &&
          (ce_thresh_i[src] != '0) && (ce_base[src] < ce_thresh_i[src]) &&
          (ce_sum[src] >= {1'b0, ce_thresh_i[src]});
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
        ce_q[src] <= ce_sum[src][CountWidth] ? CountMax : ce_sum[src][CountWidth-1:0];
        ue_q[src] <= ue_sum[src][CountWidth] ? CountMax : ue_sum[src][CountWidth-1:0];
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

  for (genvar lane = 0; lane < NumErrLanes; lane++) begin : g_lane_check
    a_lane_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_q[lane] |-> in_evt_q[lane].src == err_lane_src(
        lane
    ));
    a_lane_severity :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_q[lane] |-> in_evt_q[lane].sev inside {SevCorrected, SevContained, SevUncontained});
  end

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && ((|cand_valid) == (|pick)));
  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_overflow_q |-> rec_valid_q);
  a_empty_record_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_valid_q |-> rec_q == '0);

endmodule
