// =============================================================================
// tb_count_bench.sv : One port counter against its reference model
// =============================================================================

module tb_count_bench
  import crw_pkg::*;
#(
    parameter cfg_t        Cfg      = CrwCfgFull,
    parameter string       Name     = "dat_owe",
    parameter int unsigned Own      = LinkDatOwn,
    parameter int unsigned Cap      = link_dat_cap(Cfg),
    parameter int unsigned Shared   = Cfg.XbarDatDepth,
    parameter int unsigned Need     = 2,
    parameter int unsigned Width    = 4,
    parameter int unsigned SubWidth = 3,
    parameter int unsigned AddWidth = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycles,
    input  int   add_pct,
    input  int   sub_pct,
    input  int   load_pct,
    input  int   open_pct,
    input  int   same_pct,
    input  int   obey_pct,
    output int   errors,
    output int   checks,
    output logic done
);

  localparam int CountMax = (1 << Width) - 1;
  localparam int SubMax = (1 << SubWidth) - 1;
  localparam int AddMax = (1 << AddWidth) - 1;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit port_used(int port);
    return (port < int'(Cfg.NumCores)) ||
           ((port >= int'(NodeIoBase)) && (port < int'(NodeIoBase + Cfg.NumIo)));
  endfunction

  function automatic int random_port();
    int port;
    do port = $urandom_range(MaxPorts - 1); while (!port_used(port));
    return port;
  endfunction

  function automatic int excess(int value);
    return (value > int'(Own)) ? value - int'(Own) : 0;
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic      [SubWidth-1:0] sub       [MaxPorts];
  port_vec_t                credit;
  port_vec_t                load;
  logic      [   Width-1:0] load_value[MaxPorts];
  logic                     a_valid;
  node_id_t                 a_port;
  logic      [AddWidth-1:0] a_count;
  logic                     b_valid;
  node_id_t                 b_port;
  logic      [AddWidth-1:0] b_count;
  port_vec_t                open;
  logic      [   Width-1:0] count     [MaxPorts];
  port_vec_t                room;

  crw_port_count #(
      .Cfg       (Cfg),
      .Own       (Own),
      .Cap       (Cap),
      .Shared    (Shared),
      .Need      (Need),
      .Width     (Width),
      .SubWidth  (SubWidth),
      .AddWidth  (AddWidth),
      .CheckBound(1'b0)
  ) u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_i       (sub),
      .credit_i    (credit),
      .load_i      (load),
      .load_value_i(load_value),
      .a_valid_i   (a_valid),
      .a_port_i    (a_port),
      .a_count_i   (a_count),
      .b_valid_i   (b_valid),
      .b_port_i    (b_port),
      .b_count_i   (b_count),
      .open_i      (open),
      .count_o     (count),
      .room_o      (room)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Each port holds a count, and its excess over Own is taken from the shared
  // part. A port has room when Need more entries fit in its own part, or fit
  // under Cap with the shared part, after this cycle's changes, or when it is
  // held open. The shared part is tested on the counts before this cycle's
  // credits, so a credit gives shared room back one cycle late.
  int        model_count     [MaxPorts];
  port_vec_t model_room;

  // Event counts that every run must reach
  int        shared_decided;
  int        shared_refused;
  int        credit_deferred;
  int        both_same;
  int        both_other;
  int        loads_seen;
  int        room_changes;

  function automatic void model_step();
    int next[MaxPorts];
    int uncredited[MaxPorts];
    int shared;
    int shared_uncredited;

    shared = 0;
    shared_uncredited = 0;
    for (int port = 0; port < MaxPorts; port++) begin
      if (!port_used(port)) begin
        uncredited[port] = 0;
        next[port] = 0;
      end else if (load[port]) begin
        uncredited[port] = int'(load_value[port]);
        next[port] = uncredited[port];
      end else begin
        uncredited[port] = model_count[port] - int'(sub[port]);
        if (a_valid && int'(a_port) == port) uncredited[port] += int'(a_count);
        if (b_valid && int'(b_port) == port) uncredited[port] += int'(b_count);
        next[port] = uncredited[port] - int'(credit[port]);
      end
      shared += excess(next[port]);
      shared_uncredited += excess(uncredited[port]);
    end

    for (int port = 0; port < MaxPorts; port++) begin
      bit own_fit;
      bit cap_fit;
      bit shared_fit;
      bit exact_fit;
      own_fit = next[port] + int'(Need) <= int'(Own);
      cap_fit = next[port] + int'(Need) <= int'(Cap);
      shared_fit = shared_uncredited - excess(uncredited[port]) +
          excess(uncredited[port] + int'(Need)) <= int'(Shared);
      exact_fit = shared - excess(next[port]) + excess(next[port] + int'(Need)) <= int'(Shared);
      model_room[port] = port_used(port) && (open[port] || own_fit || (cap_fit && shared_fit));
      model_count[port] = next[port];
      if (port_used(port) && !open[port] && !own_fit && cap_fit) begin
        shared_decided++;
        if (!shared_fit) shared_refused++;
        if (exact_fit && !shared_fit) credit_deferred++;
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Every input stays in the range that the assertions of the counter allow:
  // no decrement below zero, no count past its width, adds to used ports only.
  // Counts are steered between zero and a little past Cap, so the own part,
  // the cap and the shared part all decide the room.
  localparam int Ceiling = (int'(Cap) + 2 < CountMax) ? int'(Cap) + 2 : CountMax;

  port_vec_t held;

  task automatic drive();
    int mid[MaxPorts];

    credit = '0;
    for (int port = 0; port < MaxPorts; port++) begin
      sub[port] = '0;
      load_value[port] = '0;
      mid[port] = 0;
      if (!port_used(port)) continue;
      if (held[port] ? chance(5) : ($urandom_range(999) < load_pct)) held[port] = !held[port];
      load[port] = held[port] && !chance(10);
      if (load[port]) begin
        load_value[port] = Width'($urandom_range(Ceiling));
        mid[port] = int'(load_value[port]);
        loads_seen++;

        // a loaded count ignores its credit
        credit[port] = chance(sub_pct);
      end else begin
        if (chance(sub_pct) || model_count[port] > Ceiling) begin
          int most;
          most = (model_count[port] < SubMax) ? model_count[port] : SubMax;
          sub[port] = SubWidth'($urandom_range(most));

          // half the time one entry of the decrement comes as the late credit
          if (sub[port] != 0 && chance(50)) begin
            sub[port]--;
            credit[port] = 1'b1;
          end
        end
        mid[port] = model_count[port] - int'(sub[port]) - int'(credit[port]);
      end
      open[port] = chance(open_pct);
    end

    a_valid = chance(add_pct);
    a_port  = node_id_t'(random_port());
    a_count = AddWidth'($urandom_range(AddMax));
    b_valid = chance(add_pct);
    b_port  = chance(same_pct) ? a_port : node_id_t'(random_port());
    b_count = AddWidth'($urandom_range(AddMax));

    // Most adds wait for room, as the users of the counter do
    if (!model_room[a_port] && chance(obey_pct)) a_valid = 1'b0;
    if (!model_room[b_port] && chance(obey_pct)) b_valid = 1'b0;

    // Adds that would overflow the count are withdrawn
    if (a_valid && !load[a_port] && mid[a_port] + int'(a_count) > CountMax) a_valid = 1'b0;
    if (b_valid && !load[b_port]) begin
      int total;
      total = mid[b_port] + int'(b_count);
      if (a_valid && a_port == b_port) total += int'(a_count);
      if (total > CountMax) b_valid = 1'b0;
    end

    if (a_valid && b_valid && !load[a_port]) begin
      if (a_port == b_port) both_same++;
      else both_other++;
    end
  endtask

  // ===========================================================================
  // Sequence and check
  // ===========================================================================

  initial begin
    errors = 0;
    checks = 0;
    done = 1'b0;
    held = '0;
    credit = '0;
    load = '0;
    open = '0;
    a_valid = 1'b0;
    b_valid = 1'b0;
    a_port = '0;
    b_port = '0;
    a_count = '0;
    b_count = '0;
    shared_decided = 0;
    shared_refused = 0;
    credit_deferred = 0;
    both_same = 0;
    both_other = 0;
    loads_seen = 0;
    room_changes = 0;
    for (int port = 0; port < MaxPorts; port++) begin
      sub[port] = '0;
      load_value[port] = '0;
      model_count[port] = 0;
    end
    model_room = '0;
    for (int port = 0; port < MaxPorts; port++) model_room[port] = port_used(port);

    wait (rst_n);
    @(negedge clk);

    for (int step = 0; step < cycles; step++) begin
      port_vec_t last_room;

      // Compare, then drive the next cycle
      for (int port = 0; port < MaxPorts; port++) begin
        if (int'(count[port]) != model_count[port]) begin
          errors++;
          if (errors <= 10)
            $display(
                "TEST FAILED %s cycle %0d port %0d: count %0d, model %0d",
                Name,
                step,
                port,
                count[port],
                model_count[port]
            );
        end
      end
      if (room != model_room) begin
        errors++;
        if (errors <= 10)
          $display("TEST FAILED %s cycle %0d: room %h, model %h", Name, step, room, model_room);
      end
      checks++;
      last_room = room;

      drive();
      @(posedge clk);
      model_step();
      @(negedge clk);
      if (room != last_room) room_changes++;
    end

    $display(
        "%s: %0d checks, %0d errors, %0d shared decisions (%0d refused, %0d of them for a credit of the cycle), %0d same-port and %0d two-port double adds, %0d loads, %0d room changes",
        Name, checks, errors, shared_decided, shared_refused, credit_deferred, both_same,
        both_other, loads_seen, room_changes);

    // A run that never reached the shared decision, the double adds or a
    // refusal for a credit of the cycle proves nothing about them
    if (shared_decided < cycles / 20 || shared_refused < cycles / 100 ||
        shared_decided - shared_refused < cycles / 100 || both_same < cycles / 100 ||
        both_other < cycles / 100 || loads_seen == 0 || room_changes < cycles / 20 ||
        credit_deferred == 0) begin
      errors++;
      $display("TEST FAILED %s: stimulus too weak", Name);
    end
    done = 1'b1;
  end

endmodule
