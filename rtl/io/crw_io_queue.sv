// =============================================================================
// crw_io_queue.sv : Linked line queues with registered heads
// =============================================================================

module crw_io_queue #(
    parameter  type         data_t     = logic,
    parameter  int unsigned Entries    = 16,
    parameter  int unsigned Queues     = 8,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned QueueWidth = $clog2(Queues)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // push, one entry per cycle
    input  logic                   push_valid_i,
    input  logic  [QueueWidth-1:0] push_queue_i,
    input  logic  [EntryWidth-1:0] push_entry_i,
    input  data_t                  push_data_i,
    // pop of one head per cycle, with the payload of the entry behind it
    input  logic                   pop_valid_i,
    input  logic  [QueueWidth-1:0] pop_queue_i,
    output logic  [EntryWidth-1:0] pop_next_entry_o,
    input  data_t                  pop_next_data_i,
    // heads
    output logic  [    Queues-1:0] head_valid_o,
    output logic  [EntryWidth-1:0] head_entry_o    [Queues],
    output data_t                  head_data_o     [Queues]
);

  typedef logic [EntryWidth-1:0] entry_t;

  entry_t              next_q         [Entries];
  entry_t              head_q         [ Queues];
  entry_t              tail_q         [ Queues];
  data_t               head_data_q    [ Queues];
  logic   [Queues-1:0] busy_q;
  logic   [Queues-1:0] single;
  logic   [Queues-1:0] push_here;
  logic   [Queues-1:0] pop_here;
  logic   [Queues-1:0] head_from_push;

  // ===========================================================================
  // Links
  // ===========================================================================

  assign pop_next_entry_o = next_q[head_q[pop_queue_i]];

  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      single[queue] = busy_q[queue] && (head_q[queue] == tail_q[queue]);
      push_here[queue] = push_valid_i && (push_queue_i == QueueWidth'(queue));
      pop_here[queue] = pop_valid_i && (pop_queue_i == QueueWidth'(queue));
      head_from_push[queue] = push_here[queue] &&
          (!busy_q[queue] || (pop_here[queue] && single[queue]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        next_q[entry] <= '0;
      end
    end else if (push_valid_i && busy_q[push_queue_i]) begin
      next_q[tail_q[push_queue_i]] <= push_entry_i;
    end
  end

  // ===========================================================================
  // Heads and tails
  // ===========================================================================

  // A push into a queue whose only entry leaves in the same cycle becomes its head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      for (int queue = 0; queue < Queues; queue++) begin
        head_q[queue] <= '0;
        tail_q[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < Queues; queue++) begin
        if (push_here[queue]) begin
          tail_q[queue] <= push_entry_i;
        end
        if (head_from_push[queue]) begin
          head_q[queue] <= push_entry_i;
        end else if (pop_here[queue]) begin
          head_q[queue] <= pop_next_entry_o;
        end
        busy_q[queue] <= push_here[queue] || (busy_q[queue] && !(pop_here[queue] && single[queue]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < Queues; queue++) begin
      if (head_from_push[queue]) begin
        head_data_q[queue] <= push_data_i;
      end else if (pop_here[queue]) begin
        head_data_q[queue] <= pop_next_data_i;
      end
    end
  end

  assign head_valid_o = busy_q;
  assign head_entry_o = head_q;
  assign head_data_o  = head_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [Entries-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      queued_q <= (queued_q & ~(pop_valid_i ? (Entries'(1) << head_q[pop_queue_i]) : '0)) |
          (push_valid_i ? (Entries'(1) << push_entry_i) : '0);
    end
  end

  a_pop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_i |-> busy_q[pop_queue_i]);
  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> !queued_q[push_entry_i]);
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(push_queue_i) < Queues && int'(pop_queue_i) < Queues);
  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue_check
    a_head_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[queue] |-> queued_q[head_q[queue]] && queued_q[tail_q[queue]]);
  end

  if (Entries != 2 ** EntryWidth || Queues != 2 ** QueueWidth) begin : g_bad_size
    $error("crw_io_queue: entry and queue counts must be powers of two");
  end

endmodule
