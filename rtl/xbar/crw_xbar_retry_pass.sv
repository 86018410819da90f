// =============================================================================
// crw_xbar_retry_pass.sv : Grants each waiting core has seen leave
// =============================================================================

module crw_xbar_retry_pass
  import crw_pkg::*;
#(
    parameter  int unsigned NumCores  = 16,
    parameter  int unsigned SentWidth = TxnIdWidth + 1,
    parameter  int unsigned PassWidth = 5,
    localparam int unsigned PoolWidth = (NumRetryPools > 1) ? $clog2(NumRetryPools) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [     NumCores-1:0] disabled_i,
    // Retry and Grants that leave the offer registers
    input  logic                     retry_left_i,
    input  logic [    PoolWidth-1:0] retry_pool_i,
    input  logic [NumRetryPools-1:0] grant_left_i[            2],
    input  logic [     NumCores-1:0] left_dest_i [            2],
    // first core of the round, and the Grants it has seen leave
    input  logic [     NumCores-1:0] core_pick_i [NumRetryPools],
    output logic [    PassWidth-1:0] first_pass_o[NumRetryPools]
);

  // Per core and pool, the Retries that have left and not yet been answered by a Grant that
  // has left, and the Grants to other cores that have left since its last Retry or Grant
  logic [PassWidth-1:0] pass_q[NumRetryPools][NumCores];
  logic [SentWidth-1:0] wait_q[NumRetryPools][NumCores];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          pass_q[pool][core] <= '0;
          wait_q[pool][core] <= '0;
        end
      end
    end else begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          logic                 own_grant;
          logic                 own_retry;
          logic [PassWidth-1:0] others;
          logic [SentWidth-1:0] wait_next;
          logic [  PassWidth:0] pass_sum;
          own_grant = (grant_left_i[0][pool] && left_dest_i[0][core]) ||
                      (grant_left_i[1][pool] && left_dest_i[1][core]);
          own_retry = retry_left_i && (int'(retry_pool_i) == pool) && left_dest_i[0][core];
          others    = PassWidth'(grant_left_i[0][pool] && !left_dest_i[0][core]) +
                      PassWidth'(grant_left_i[1][pool] && !left_dest_i[1][core]);
          wait_next = wait_q[pool][core] + SentWidth'(own_retry) - SentWidth'(own_grant);
          pass_sum = {1'b0, pass_q[pool][core]} + {1'b0, others};
          if (disabled_i[core]) begin
            wait_q[pool][core] <= '0;
            pass_q[pool][core] <= '0;
          end else begin
            wait_q[pool][core] <= wait_next;
            if (own_grant || (own_retry && (wait_q[pool][core] == '0))) begin
              pass_q[pool][core] <= (wait_next != '0) ? others : '0;
            end else if (wait_q[pool][core] != '0) begin
              pass_q[pool][core] <= pass_sum[PassWidth] ? '1 : pass_sum[PassWidth-1:0];
            end else begin
              pass_q[pool][core] <= '0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      first_pass_o[pool] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (core_pick_i[pool][core]) begin
          first_pass_o[pool] |= pass_q[pool][core];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_check
    for (genvar core = 0; core < NumCores; core++) begin : g_core_check
      // A Grant never leaves ahead of the Retry it answers
      a_grant_after_retry :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ((grant_left_i[0][pool] && left_dest_i[0][core]) ||
                        (grant_left_i[1][pool] && left_dest_i[1][core])) |->
                       wait_q[pool][core] != '0);
      a_wait_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[pool][core] != '1);
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
