// =============================================================================
// crw_pipe_mrd.sv : Home pipeline memory read queue
// =============================================================================

module crw_pipe_mrd
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic  clk,
    input  logic  rst_n,
    // read decided in P4
    input  logic  rd_i,
    input  addr_t rd_addr_i,
    input  dbid_t rd_trk_i,
    output logic  slot_ok_o,
    // memory master
    output logic  mem_rd_valid_o,
    input  logic  mem_rd_ready_i,
    output addr_t mem_rd_addr_o,
    output dbid_t mem_rd_trk_o,
    input  logic  rbuf_free_i
);

  localparam int unsigned RdCntWidth = $clog2(Cfg.MemRd + 1);
  localparam int unsigned RdqDepth = 4;

  typedef struct packed {
    addr_t addr;
    dbid_t trk;
  } mem_rd_t;

  logic    [        RdCntWidth-1:0] rd_cnt_q;
  logic    [$clog2(RdqDepth+1)-1:0] unused_rdq_count;
  mem_rd_t                          rdq_push_data;
  mem_rd_t                          rdq_head;
  logic                             rdq_full;
  logic                             rdq_empty;
  logic                             rdq_bypass;

  assign rdq_push_data = '{
          addr: {rd_addr_i[AddrWidth-1:LineOffWidth], LineOffWidth'(0)},
          trk: rd_trk_i
      };

  crw_fifo #(
      .data_t(mem_rd_t),
      .Depth (RdqDepth)
  ) u_rdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (rd_i && !rdq_bypass),
      .push_data_i(rdq_push_data),
      .full_o     (rdq_full),
      .pop_i      (mem_rd_ready_i && !rdq_empty),
      .pop_data_o (rdq_head),
      .empty_o    (rdq_empty),
      .count_o    (unused_rdq_count)
  );

  // A read decided into an empty queue goes to the memory master in its P4 cycle
  assign rdq_bypass     = rdq_empty && rd_i && mem_rd_ready_i;
  assign mem_rd_valid_o = !rdq_empty || rd_i;
  assign mem_rd_addr_o  = rdq_empty ? rdq_push_data.addr : rdq_head.addr;
  assign mem_rd_trk_o   = rdq_empty ? rdq_push_data.trk : rdq_head.trk;

  // Read-buffer slots held from the P4 decision until the fill is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cnt_q <= '0;
    end else begin
      rd_cnt_q <= rd_cnt_q + RdCntWidth'(rd_i) - RdCntWidth'(rbuf_free_i);
    end
  end

  assign slot_ok_o = (rd_cnt_q < RdCntWidth'(Cfg.MemRd)) && !rdq_full;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_offset;
  assign unused_offset = ^rd_addr_i[LineOffWidth-1:0];

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_rd_cnt_floor :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_free_i |-> rd_cnt_q != '0);
  a_rd_cnt_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cnt_q <= RdCntWidth'(Cfg.MemRd));
  /* verilator lint_on SYNCASYNCNET */

endmodule
