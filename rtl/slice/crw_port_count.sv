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
    parameter bit          CheckBound = 1'b0,
    // Build the room output, which a counter read only for its counts leaves out
    parameter bit          RoomOut    = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic      [SubWidth-1:0] sub_i       [MaxPorts],
    input  port_vec_t                credit_i,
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

  localparam int unsigned SumWidth = Width + $clog2(MaxPorts) + 1;
  localparam int unsigned Leaves = 1 << $clog2(MaxPorts);
  localparam int unsigned Cases = 4;
  localparam int unsigned GrowMax = 2 * ((1 << AddWidth) - 1);
  localparam int unsigned GrowWidth = $clog2(GrowMax + 1);
  localparam int unsigned NeedWidth = $clog2(Need + 1);
  localparam int unsigned GrowCodes = 1 << GrowWidth;
  localparam int unsigned NeedCodes = 1 << NeedWidth;
  localparam int unsigned Steps = GrowCodes + NeedCodes - 1;

  // Port cases, indexed by {b add, a add}
  localparam int unsigned CaseNone = 0;
  localparam int unsigned CaseA = 1;
  localparam int unsigned CaseB = 2;
  localparam int unsigned CaseBoth = 3;

  typedef logic [Width-1:0] count_t;
  typedef logic [Width:0] wide_t;
  typedef logic signed [Width+1:0] delta_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [GrowWidth-1:0] grow_t;
  typedef logic [NeedWidth-1:0] need_t;
  typedef logic [1:0] case_t;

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

  // Growth of the shared part when Need more entries are added to a count
  function automatic need_t need_growth(wide_t value);
    return need_t'(excess(value + wide_t'(Need)) - excess(value));
  endfunction

  // ===========================================================================
  // Early values of every port case
  // ===========================================================================

  // The adds and the credits arrive late in the cycle, so every count, growth
  // and fit that they can lead to is built here from the registered counts,
  // the early decrements and the loads. The add valids and ports and the
  // credits then only select among them.
  count_t    count_q  [MaxPorts];
  port_vec_t credit;
  wide_t     mid      [MaxPorts];
  wide_t     amount   [   Cases];
  wide_t     next_case[MaxPorts] [Cases];

  always_comb begin
    amount[CaseNone] = '0;
    amount[CaseA]    = wide_t'(a_count_i);
    amount[CaseB]    = wide_t'(b_count_i);
    amount[CaseBoth] = wide_t'(a_count_i) + wide_t'(b_count_i);

    for (int port = 0; port < MaxPorts; port++) begin
      credit[port] = Used[port] && !load_i[port] && credit_i[port];
      if (!Used[port]) begin
        mid[port] = '0;
      end else if (load_i[port]) begin
        mid[port] = wide_t'(load_value_i[port]);
      end else begin
        mid[port] = wide_t'(count_q[port]) - wide_t'(sub_i[port]);
      end

      for (int index = 0; index < Cases; index++) begin
        next_case[port][index] = (Used[port] && !load_i[port]) ? mid[port] + amount[index] :
                                                                   mid[port];
      end
    end
  end

  // ===========================================================================
  // Next counts
  // ===========================================================================

  port_vec_t a_hot;
  port_vec_t b_at;
  case_t     port_case[MaxPorts];
  wide_t     next_add [MaxPorts];
  wide_t     next     [MaxPorts];

  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      a_hot[port]     = a_valid_i && (a_port_i == node_id_t'(port));
      b_at[port]      = b_valid_i && (b_port_i == node_id_t'(port));
      port_case[port] = {b_at[port], a_hot[port]};
      next_add[port]  = next_case[port][port_case[port]];
      next[port]      = next_add[port] - wide_t'(credit[port]);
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

  if (RoomOut) begin : g_room

    grow_t     inc_case [MaxPorts][Cases];
    need_t     need_case[MaxPorts][Cases];
    port_vec_t b_hot;

    always_comb begin
      for (int port = 0; port < MaxPorts; port++) begin
        b_hot[port] = b_at[port] && !a_hot[port];
        for (int index = 0; index < Cases; index++) begin
          inc_case[port][index]  = grow_t'(excess(next_case[port][index]) - excess(mid[port]));
          need_case[port][index] = need_growth(next_case[port][index]);
        end
      end
    end

    // ===========================================================================
    // Shared part
    // ===========================================================================

    // The running count is kept as a base, the growth of the late adds and the
    // shrink of the late credits, the last two summed one cycle later from
    // flops. The room of a cycle tests the shared part as it stands before
    // that cycle's credits, which gives a credited entry of the shared part
    // back one cycle late and keeps the credits off the sum.
    sum_t   base_q;
    grow_t  grow_q;
    sum_t   shrink_q;
    sum_t   shared_count;
    delta_t delta        [  MaxPorts];
    sum_t   tree         [2*Leaves-1];
    sum_t   shared_early;

    assign shared_count = base_q + sum_t'(grow_q) - shrink_q;

    always_comb begin
      for (int port = 0; port < MaxPorts; port++) begin
        delta[port] = Used[port] ?
            delta_t'(excess(mid[port])) - delta_t'(excess(wide_t'(count_q[port]))) : '0;
      end
      for (int leaf = 0; leaf < Leaves; leaf++) begin
        tree[Leaves-1+leaf] = (leaf < MaxPorts) ? sum_t'(delta[leaf]) : '0;
      end
      for (int node = Leaves - 2; node >= 0; node--) begin
        tree[node] = tree[2*node+1] + tree[2*node+2];
      end
      shared_early = shared_count + tree[0];
    end

    // Growth of the two adds, at most two ports
    grow_t grow_a;
    grow_t grow_b;
    grow_t grow;

    always_comb begin
      grow_a = '0;
      grow_b = '0;
      for (int port = 0; port < MaxPorts; port++) begin
        if (Used[port]) begin
          grow_a |= a_hot[port] ? inc_case[port][port_case[port]] : '0;
          grow_b |= b_hot[port] ? inc_case[port][CaseB] : '0;
        end
      end
      grow = grow_a + grow_b;
    end

    // A credit shrinks the shared part when it takes a count down from above Own
    port_vec_t shrink_at;
    sum_t      shrink_tree[2*Leaves-1];

    always_comb begin
      for (int port = 0; port < MaxPorts; port++) begin
        shrink_at[port] = credit[port] && (next_add[port] > wide_t'(Own));
      end
      for (int leaf = 0; leaf < Leaves; leaf++) begin
        shrink_tree[Leaves-1+leaf] = (leaf < MaxPorts) ? sum_t'(shrink_at[leaf]) : '0;
      end
      for (int node = Leaves - 2; node >= 0; node--) begin
        shrink_tree[node] = shrink_tree[2*node+1] + shrink_tree[2*node+2];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base_q   <= '0;
        grow_q   <= '0;
        shrink_q <= '0;
      end else begin
        base_q   <= shared_early;
        grow_q   <= grow;
        shrink_q <= shrink_tree[0];
      end
    end

    // ===========================================================================
    // Room
    // ===========================================================================

    // Room for Need more entries. The shared part is compared once for every
    // growth code, the growth of the adds picks a row, and each port picks the
    // entry of its own added need. The own part and the cap are tested with
    // the credit of the port, the shared part without.
    logic      [    Steps-1:0] shared_ok;
    logic      [NeedCodes-1:0] shared_fits;
    logic      [    Cases-1:0] fits_case   [MaxPorts][2];
    port_vec_t                 fits;
    port_vec_t                 room_q;

    always_comb begin
      wide_t held;

      for (int step = 0; step < Steps; step++) begin
        shared_ok[step] = shared_early + sum_t'(step) <= sum_t'(Shared);
      end

      shared_fits = '0;
      for (int code = 0; code < GrowCodes; code++) begin
        if (grow == grow_t'(code)) begin
          shared_fits = shared_ok[code+:NeedCodes];
        end
      end

      for (int port = 0; port < MaxPorts; port++) begin
        for (int taken = 0; taken < 2; taken++) begin
          for (int index = 0; index < Cases; index++) begin
            held = next_case[port][index] - wide_t'(taken);
            fits_case[port][taken][index] =
                link_entries_fit(32'(held), Need, Own, Cap, shared_fits[need_case[port][index]]);
          end
        end
        fits[port] = fits_case[port][credit[port]][port_case[port]];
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

  end else begin : g_no_room

    logic unused_open;

    assign unused_open = ^open_i;
    assign room_o      = '0;

  end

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
                       !load_i[port] |-> wide_t'(count_q[port]) >=
                       wide_t'(sub_i[port]) + wide_t'(credit_i[port]));
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) !next[port][Width]);
      if (CheckBound) begin : g_bound
        a_port_cap :
        assert property (@(posedge clk) disable iff (!rst_n) count_q[port] <= count_t'(Cap));
      end
    end else begin : g_unused
      a_port_absent :
      assert property (@(posedge clk) disable iff (!rst_n) !a_hot[port] && !b_at[port]);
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

  if (RoomOut) begin : g_room_check
    sum_t shared_next;

    assign shared_next = g_room.shared_early + sum_t'(g_room.grow) - g_room.shrink_tree[0];

    a_grow_range :
    assert property (@(posedge clk) disable iff (!rst_n) g_room.grow <= grow_t'(GrowMax));
    a_shared_count :
    assert property (@(posedge clk) disable iff (!rst_n) g_room.shared_count == shared_now);
    a_shared_sum :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 shared_now == $past(shared_next));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
