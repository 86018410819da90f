// =============================================================================
// tb_pipe_dat.sv : Data array and ingress buffer model for the pipeline
// =============================================================================

module tb_pipe_dat
  import crw_pkg::*;
  import tb_pipe_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  int       ce_pm_i,
    input  int       ue_pm_i,
    // array port
    input  logic     acc_valid_i,
    input  dat_acc_t acc_i,
    output logic     rd_valid_o,
    output dat_rd_t  rd_o,
    output logic     corr_req_o,
    input  logic     corr_gnt_i,
    output logic     corr_done_o,
    output dbid_t    corr_done_trk_o,
    // ingress buffer, written by the testbench a whole line at a time
    input  logic     ibuf_wr_valid_i,
    input  dbid_t    ibuf_wr_idx_i,
    input  line_t    ibuf_wr_data_i,
    input  logic     ibuf_wr_poison_i,
    input  logic     ibuf_rd_valid_i,
    input  dbid_t    ibuf_rd_idx_i,
    output logic     ibuf_rd_valid_o,
    output line_t    ibuf_rd_data_o,
    output line_be_t ibuf_rd_be_o,
    output logic     ibuf_rd_poison_o,
    // activity counts
    output int       reads_o,
    output int       corrections_o,
    output int       slot_b_writes_o,
    output logic     corr_pending_o  [NumSets][NumWays]
);

  typedef struct packed {
    logic     valid;
    llc_set_t set;
    llc_way_t way;
    dbid_t    trk;
    dat_use_e use_kind;
    logic     poison;
    logic     ce;
    logic     ue;
    line_t    data;
  } read_t;

  typedef struct packed {
    llc_set_t set;
    llc_way_t way;
    dbid_t    trk;
    logic     poison;
    line_t    data;
  } corr_t;

  line_t   array_q [NumSets][NumWays];
  logic    poison_q[NumSets][NumWays];
  line_t   ibuf_q  [NumTrk];
  logic    ibuf_poison_q[NumTrk];

  read_t   read_q  [1:3];
  corr_t   corr_queue[$];
  logic    phase_odd_q;
  logic    corr_req_q [1:3];
  logic    [1:0] ibuf_valid_q;
  dbid_t   ibuf_idx_q [2];


  // ===========================================================================
  // Slot checks
  // ===========================================================================

  function automatic logic pending_correction(llc_set_t set, llc_way_t way);
    foreach (corr_queue[index]) begin
      if (corr_queue[index].set == set && corr_queue[index].way == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_slots();
    if (acc_valid_i && corr_gnt_i) begin
      $display("TEST FAILED: data array access and correction grant in one cycle");
      $error("double-booked slot");
    end
    if (corr_gnt_i && !corr_req_o) begin
      $display("TEST FAILED: correction granted with none pending");
      $error("grant without request");
    end
    if (acc_valid_i && phase_odd_q == 1'b0 && !acc_i.write) begin
      $display("TEST FAILED: read in a slot-B cycle");
      $error("slot B read");
    end
    if (acc_valid_i && phase_odd_q == 1'b0 && acc_i.use_kind != DatUseWrite) begin
      $display("TEST FAILED: slot-B write with use %0d", acc_i.use_kind);
      $error("slot B use");
    end
    if (corr_gnt_i && phase_odd_q) begin
      $display("TEST FAILED: correction granted in a slot-A cycle");
      $error("slot A correction");
    end
    // Corrections pending at the slot-B decision take that slot
    if (corr_gnt_i != (corr_req_q[3] && corr_req_o)) begin
      $display("TEST FAILED: correction %s at a slot decided %s a pending correction",
               corr_gnt_i ? "granted" : "not granted", corr_req_q[3] ? "with" : "without");
      $error("corrections first");
    end
    if (corr_req_q[3] && acc_valid_i) begin
      $display("TEST FAILED: slot-B write in a slot decided while a correction was pending");
      $error("corrections first");
    end
    if (acc_valid_i && pending_correction(acc_i.set, acc_i.way)) begin
      $display("TEST FAILED: set %0d way %0d accessed while its correction is pending", acc_i.set,
               acc_i.way);
      $error("access before correction");
    end
    if (acc_valid_i && (int'(acc_i.way) >= NumWays || int'(acc_i.set) >= NumSets)) begin
      $display("TEST FAILED: access out of range");
      $error("access range");
    end
  endtask

  // ===========================================================================
  // Array and corrections
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
      for (int stage = 1; stage <= 3; stage++) begin
        read_q[stage]     <= '0;
        corr_req_q[stage] <= 1'b0;
      end
      corr_done_o     <= 1'b0;
      corr_done_trk_o <= '0;
      corr_req_o      <= 1'b0;
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          corr_pending_o[set][way] <= 1'b0;
        end
      end
      reads_o         <= 0;
      corrections_o   <= 0;
      slot_b_writes_o <= 0;
      corr_queue.delete();
    end else begin
      check_slots();
      phase_odd_q <= !phase_odd_q;

      // Access
      read_q[1]   <= '0;
      if (acc_valid_i && !acc_i.write) begin
        int roll;
        roll = $urandom_range(999);
        read_q[1] <= '{
            valid: 1'b1,
            set: acc_i.set,
            way: acc_i.way,
            trk: acc_i.trk,
            use_kind: acc_i.use_kind,
            poison: poison_q[acc_i.set[SetWidth-1:0]][acc_i.way] || (roll < ue_pm_i),
            ce: (roll >= ue_pm_i) && (roll < ue_pm_i + ce_pm_i),
            ue: (roll < ue_pm_i),
            data: array_q[acc_i.set[SetWidth-1:0]][acc_i.way]
        };
        reads_o <= reads_o + 1;
      end
      if (acc_valid_i && acc_i.write) begin
        array_q[acc_i.set[SetWidth-1:0]][acc_i.way]  <= acc_i.data;
        poison_q[acc_i.set[SetWidth-1:0]][acc_i.way] <= acc_i.poison;
        if (!phase_odd_q) begin
          slot_b_writes_o <= slot_b_writes_o + 1;
        end
      end
      read_q[2] <= read_q[1];
      read_q[3] <= read_q[2];

      // Correction queued two cycles after the access, as the result is formed
      if (read_q[2].valid && (read_q[2].ce || read_q[2].ue)) begin
        corr_queue.push_back('{set: read_q[2].set, way: read_q[2].way, trk: read_q[2].trk,
                             poison: read_q[2].poison, data: read_q[2].data});
      end
      corr_done_o <= 1'b0;
      if (corr_gnt_i && corr_queue.size() != 0) begin
        array_q[corr_queue[0].set[SetWidth-1:0]][corr_queue[0].way]  <= corr_queue[0].data;
        poison_q[corr_queue[0].set[SetWidth-1:0]][corr_queue[0].way] <= corr_queue[0].poison;
        corr_done_o                                                  <= 1'b1;
        corr_done_trk_o                                              <= corr_queue[0].trk;
        corrections_o                                                <= corrections_o + 1;
        void'(corr_queue.pop_front());
      end

      corr_req_q[1] <= phase_odd_q && corr_req_o;
      corr_req_o    <= (corr_queue.size() != 0);
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          corr_pending_o[set][way] <= pending_correction(llc_set_t'(set), llc_way_t'(way));
        end
      end
      corr_req_q[2] <= corr_req_q[1];
      corr_req_q[3] <= corr_req_q[2];
    end
  end

  assign rd_valid_o = read_q[3].valid;
  assign rd_o = '{
          set: read_q[3].set,
          way: read_q[3].way,
          trk: read_q[3].trk,
          use_kind: read_q[3].use_kind,
          poison: read_q[3].poison,
          ce: read_q[3].ce,
          ue: read_q[3].ue,
          data: read_q[3].data
      };

  // ===========================================================================
  // Ingress buffer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_valid_q  <= '0;
      ibuf_idx_q[0] <= '0;
      ibuf_idx_q[1] <= '0;
    end else begin
      if (ibuf_wr_valid_i) begin
        ibuf_q[ibuf_wr_idx_i]        <= ibuf_wr_data_i;
        ibuf_poison_q[ibuf_wr_idx_i] <= ibuf_wr_poison_i;
      end
      ibuf_valid_q  <= {ibuf_valid_q[0], ibuf_rd_valid_i};
      ibuf_idx_q[0] <= ibuf_rd_idx_i;
      ibuf_idx_q[1] <= ibuf_idx_q[0];
    end
  end

  assign ibuf_rd_valid_o  = ibuf_valid_q[1];
  assign ibuf_rd_data_o   = ibuf_q[ibuf_idx_q[1]];
  assign ibuf_rd_poison_o = ibuf_poison_q[ibuf_idx_q[1]];
  assign ibuf_rd_be_o     = '1;

endmodule
