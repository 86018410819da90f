// =============================================================================
// crw_port_count.sv : Per-port link entry counts and room
// =============================================================================

module crw_port_count
  import crw_pkg::*;
#(
    parameter cfg_t        Cfg        = CrwCfgFull,
    parameter int unsigned Own        = LinkDatOwn,
    parameter int unsigned Cap        = link_dat_cap(Cfg),
    parameter int unsigned Shared     = Cfg.XbarDatDepth,
    parameter int unsigned Need       = 2,
    parameter int unsigned Width      = 6,
    parameter int unsigned SubWidth   = 3,
    parameter int unsigned AddWidth   = 2,
    // Counts that must stay within the link allotment in every cycle
    parameter bit          CheckBound = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic      [SubWidth-1:0] sub_i       [MaxPorts],
    input  port_vec_t                load_i,
    input  logic      [   Width-1:0] load_value_i[MaxPorts],
    input  logic                     a_valid_i,
    input  node_id_t                 a_port_i,
    input  logic      [AddWidth-1:0] a_count_i,
    input  logic                     b_valid_i,
    input  node_id_t                 b_port_i,
    input  logic      [AddWidth-1:0] b_count_i,
    input  port_vec_t                open_i,
    output logic      [   Width-1:0] count_o     [MaxPorts],
    output port_vec_t                room_o
);

  localparam int unsigned Leaves = 32;
  localparam int unsigned SumWidth = Width + $clog2(Leaves) + 1;

  typedef logic [Width-1:0] count_t;
  typedef logic [Width:0] wide_t;
  typedef logic [SumWidth-1:0] sum_t;

  function automatic port_vec_t used_ports();
    port_vec_t used;
    for (int port = 0; port < MaxPorts; port++) begin
      used[port] = (port < int'(Cfg.NumCores)) ||
                   ((port >= int'(NodeIoBase)) && (port < int'(NodeIoBase + Cfg.NumIo)));
    end
    return used;
  endfunction

  localparam port_vec_t Used = used_ports();

  function automatic wide_t excess(wide_t value);
    return (value > wide_t'(Own)) ? value - wide_t'(Own) : '0;
  endfunction

  // ===========================================================================
  // Next counts
  // ===========================================================================

  count_t    count_q[MaxPorts];
  wide_t     mid    [MaxPorts];
  wide_t     next   [MaxPorts];
  wide_t     inc    [MaxPorts];
  port_vec_t a_hot;
  port_vec_t b_hot;

  // Decrements and loads arrive early, so the shared sum is built from them
  // alone. The two late adds touch at most two ports, whose growth is
  // selected and added after the tree.
  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      a_hot[port] = a_valid_i && (a_port_i == node_id_t'(port));
      b_hot[port] = b_valid_i && (b_port_i == node_id_t'(port)) && !a_hot[port];
      if (!Used[port]) begin
        mid[port]  = '0;
        next[port] = '0;
      end else if (load_i[port]) begin
        mid[port]  = wide_t'(load_value_i[port]);
        next[port] = mid[port];
      end else begin
        mid[port] = wide_t'(count_q[port]) - wide_t'(sub_i[port]);
        next[port] = mid[port] + (a_hot[port] ? wide_t'(a_count_i) : '0) +
                     ((b_valid_i && (b_port_i == node_id_t'(port))) ? wide_t'(b_count_i) : '0);
      end
      inc[port] = excess(next[port]) - excess(mid[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < MaxPorts; port++) begin
        count_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < MaxPorts; port++) begin
        count_q[port] <= count_t'(next[port]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      count_o[port] = count_q[port];
    end
  end

  // ===========================================================================
  // Shared part and room
  // ===========================================================================

  sum_t  tree        [2*Leaves-1];
  wide_t grow_a;
  wide_t grow_b;
  sum_t  shared_next;

  always_comb begin
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      tree[Leaves-1+leaf] = (leaf < MaxPorts) ? sum_t'(excess(mid[leaf])) : '0;
    end
    for (int node = Leaves - 2; node >= 0; node--) begin
      tree[node] = tree[2*node+1] + tree[2*node+2];
    end
  end

  always_comb begin
    grow_a = '0;
    grow_b = '0;
    for (int port = 0; port < MaxPorts; port++) begin
      grow_a |= a_hot[port] ? inc[port] : '0;
      grow_b |= b_hot[port] ? inc[port] : '0;
    end
    shared_next = tree[0] + sum_t'(grow_a) + sum_t'(grow_b);
  end

  // Room for Need more entries, from the next counts. The shared sum is
  // compared once for each growth that Need entries can make, and each port
  // selects its own.
  localparam int unsigned GrowWidth = $clog2(Need + 1);

  logic      [       Need:0] shared_ok;
  logic      [GrowWidth-1:0] need_grow [MaxPorts];
  port_vec_t                 fits;
  port_vec_t                 room_q;

  always_comb begin
    for (int grow = 0; grow <= Need; grow++) begin
      shared_ok[grow] = shared_next + sum_t'(grow) <= sum_t'(Shared);
    end
    for (int port = 0; port < MaxPorts; port++) begin
      need_grow[port] = GrowWidth'(excess(next[port] + wide_t'(Need)) - excess(next[port]));
      fits[port] = (next[port] + wide_t'(Need) <= wide_t'(Own)) ||
                   ((next[port] + wide_t'(Need) <= wide_t'(Cap)) && shared_ok[need_grow[port]]);
    end
  end

  // Every count resets to zero, so every port starts with room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= Used;
    end else begin
      room_q <= Used & (fits | open_i);
    end
  end

  assign room_o = room_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  sum_t shared_now;

  always_comb begin
    shared_now = '0;
    for (int port = 0; port < MaxPorts; port++) begin
      shared_now += sum_t'(excess(wide_t'(count_q[port])));
    end
  end

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  for (genvar port = 0; port < MaxPorts; port++) begin : g_check
    if (Used[port]) begin : g_used
      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !load_i[port] |-> wide_t'(count_q[port]) >= wide_t'(sub_i[port]));
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) !next[port][Width]);
      if (CheckBound) begin : g_bound
        a_port_cap :
        assert property (@(posedge clk) disable iff (!rst_n) count_q[port] <= count_t'(Cap));
      end
    end else begin : g_unused
      a_port_absent :
      assert property (@(posedge clk) disable iff (!rst_n) !a_hot[port] && !b_hot[port]);
    end
  end

  if (CheckBound) begin : g_shared_bound
    a_shared_bound :
    assert property (@(posedge clk) disable iff (!rst_n) shared_now <= sum_t'(Shared));
  end

  a_add_port :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_i |-> |a_hot);
  a_add_port_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> b_port_i < node_id_t'(MaxPorts));
  a_shared_sum :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 shared_now == $past(shared_next));
  /* verilator lint_on SYNCASYNCNET */

endmodule
