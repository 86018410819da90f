// =============================================================================
// crw_io_queue.sv : Per-slice line queues with oldest-ready pick
// =============================================================================

module crw_io_queue
  import crw_pkg::*;
#(
    parameter  int unsigned Entries    = 16,
    parameter  int unsigned Queues     = 8,
    parameter  int unsigned Slots      = 16,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned QueueWidth = $clog2(Queues),
    localparam int unsigned SlotWidth  = $clog2(Slots)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // push, one entry per cycle
    input  logic                        push_valid_i,
    input  logic       [QueueWidth-1:0] push_queue_i,
    input  logic       [EntryWidth-1:0] push_entry_i,
    input  line_addr_t                  push_line_i,
    input  logic                        push_wait_i,
    input  logic       [ SlotWidth-1:0] push_wait_slot_i,
    // lines of queued entries and entries held back by their owner
    input  line_addr_t                  entry_line_i    [Entries],
    input  logic       [   Entries-1:0] hold_i,
    // requests issued from either side, and slots freed
    input  logic                        issue_valid_i,
    input  line_addr_t                  issue_line_i,
    input  logic       [ SlotWidth-1:0] issue_slot_i,
    input  logic       [     Slots-1:0] free_i,
    // oldest entry of each queue that may issue, and its pop
    output logic       [    Queues-1:0] pick_valid_o,
    output logic       [EntryWidth-1:0] pick_entry_o    [ Queues],
    input  logic                        pop_valid_i,
    input  logic       [QueueWidth-1:0] pop_queue_i
);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [Entries-1:0] entry_vec_t;

  entry_vec_t                  queued_q;
  logic       [QueueWidth-1:0] queue_q     [Entries];
  entry_vec_t                  ahead_q     [Entries];
  entry_vec_t                  wait_q;
  logic       [ SlotWidth-1:0] wait_slot_q [Entries];

  entry_vec_t                  push_here;
  entry_vec_t                  pop_here;
  entry_vec_t                  same_queue;
  entry_vec_t                  eligible;
  entry_vec_t                  first;
  entry_vec_t                  line_issued;
  logic                        push_issued;
  entry_t                      pop_entry;

  // ===========================================================================
  // Pick
  // ===========================================================================

  // An entry waits while a request for its line is outstanding in any slot. The lines of one
  // queue leave oldest first among those that may go, which keeps the beats of a FIXED burst,
  // which share one line, in beat order.
  assign eligible = queued_q & ~wait_q & ~hold_i;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      first[entry] = eligible[entry] && ((ahead_q[entry] & eligible) == '0);
    end
    for (int queue = 0; queue < Queues; queue++) begin
      pick_valid_o[queue] = 1'b0;
      pick_entry_o[queue] = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (first[entry] && (queue_q[entry] == QueueWidth'(queue))) begin
          pick_valid_o[queue] = 1'b1;
          pick_entry_o[queue] |= entry_t'(entry);
        end
      end
    end
  end

  assign pop_entry = pick_entry_o[pop_queue_i];

  // ===========================================================================
  // Queue membership and age
  // ===========================================================================

  always_comb begin
    push_here = push_valid_i ? (entry_vec_t'(1) << push_entry_i) : '0;
    pop_here  = pop_valid_i ? (entry_vec_t'(1) << pop_entry) : '0;
    for (int entry = 0; entry < Entries; entry++) begin
      same_queue[entry] = queued_q[entry] && !pop_here[entry] && (queue_q[entry] == push_queue_i);
    end
  end

  // A pushed entry is younger than every entry of its queue, so its column is cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        queue_q[entry] <= '0;
        ahead_q[entry] <= '0;
      end
    end else begin
      queued_q <= (queued_q & ~pop_here) | push_here;
      for (int entry = 0; entry < Entries; entry++) begin
        if (push_here[entry]) begin
          queue_q[entry] <= push_queue_i;
          ahead_q[entry] <= same_queue;
        end else begin
          ahead_q[entry] <= ahead_q[entry] & ~push_here;
        end
      end
    end
  end

  // ===========================================================================
  // Line waits
  // ===========================================================================

  // An issue sets the wait of every other queued entry of its line, and wins over a free of
  // the slot that the entry waited on, because the new request is then the one outstanding
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      line_issued[entry] = issue_valid_i && queued_q[entry] && !pop_here[entry] &&
          (entry_line_i[entry] == issue_line_i);
    end
  end

  assign push_issued = issue_valid_i && (push_line_i == issue_line_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        wait_slot_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (push_here[entry]) begin
          wait_q[entry]      <= push_wait_i || push_issued;
          wait_slot_q[entry] <= push_issued ? issue_slot_i : push_wait_slot_i;
        end else if (line_issued[entry]) begin
          wait_q[entry]      <= 1'b1;
          wait_slot_q[entry] <= issue_slot_i;
        end else if (free_i[wait_slot_q[entry]]) begin
          wait_q[entry] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_picked :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_i |-> pick_valid_o[pop_queue_i]);
  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> !queued_q[push_entry_i]);
  a_push_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> !(push_wait_i && push_issued));
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(push_queue_i) < Queues && int'(pop_queue_i) < Queues);
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_check
    a_not_ahead_of_self :
    assert property (@(posedge clk) disable iff (!rst_n) !ahead_q[entry][entry]);
    for (genvar other = entry + 1; other < Entries; other++) begin : g_pair
      a_one_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          queued_q[entry] && queued_q[other] && (queue_q[entry] == queue_q[other]) |->
          ahead_q[entry][other] != ahead_q[other][entry]);
    end
  end

  if (Entries != 2 ** EntryWidth || Queues != 2 ** QueueWidth || Slots != 2 ** SlotWidth)
  begin : g_bad_size
    $error("crw_io_queue: entry, queue and slot counts must be powers of two");
  end

endmodule
