// =============================================================================
// crw_slice_egress.sv : Slice link output queues and per-port room
// =============================================================================

module crw_slice_egress
  import crw_pkg::*;
#(
    parameter cfg_t        Cfg        = CrwCfgFull,
    parameter type         rsp_t      = crw_pkg::rsp_flit_t,
    parameter type         dat_t      = crw_pkg::dat_flit_t,
    parameter type         pass_req_t = crw_pkg::pass_req_t,
    parameter type         pass_res_t = crw_pkg::pass_res_t,
    // Cycles from P0 to the pass outcome out of P4, and to the P8 push
    parameter int unsigned PassResult = 5,
    parameter int unsigned PassHold   = 8
) (
    input  logic      clk,
    input  logic      rst_n,
    input  core_vec_t disabled_i,
    // CompData commitments and pushes into the data egress
    input  logic      pass_valid_i,
    input  pass_req_t pass_i,
    input  logic      res_valid_i,
    input  pass_res_t res_i,
    input  logic      fill_take_i,
    input  node_id_t  fill_src_i,
    input  logic      push_valid_i,
    input  logic      push_claim_i,
    input  node_id_t  push_tgt_i,
    input  logic      push_one_beat_i,
    output port_vec_t dat_room_o,
    output port_vec_t rsp_room_o,
    // pipe completions, reserved in P0
    input  logic      pipe_rsv_i,
    input  logic      pipe_cancel_i,
    output logic      pipe_rsv_ok_o,
    input  logic      pipe_valid_i,
    input  rsp_t      pipe_rsp_i,
    // tracker responses
    input  logic      trk_valid_i,
    input  rsp_t      trk_rsp_i,
    output logic      trk_ready_o,
    // CompData beats from the data egress
    input  logic      egr_valid_i,
    input  dat_t      egr_beat_i,
    output logic      egr_ready_o,
    // link
    input  port_vec_t rsp_credit_i,
    input  port_vec_t dat_credit_i,
    output logic      rsp_valid_o,
    output rsp_t      rsp_o,
    output logic      dat_valid_o,
    output dat_t      dat_o
);

  localparam int unsigned RspDepth = 4;
  localparam int unsigned CountWidth = $clog2(RspDepth + 1);
  localparam int unsigned SumWidth = CountWidth + 1;
  localparam int unsigned LineBeats = 2;
  localparam int unsigned DatWidth = $clog2(link_dat_cap(Cfg) + 2 * LineBeats + 1);
  localparam int unsigned RspWidth = $clog2(link_rsp_cap(Cfg) + 2);
  localparam int unsigned SubWidth = 3;

  typedef logic [DatWidth-1:0] dat_count_t;
  typedef logic [RspWidth-1:0] rsp_count_t;
  typedef logic [SubWidth-1:0] sub_t;

  function automatic logic to_disabled(node_id_t tgt, core_vec_t off);
    return (tgt < node_id_t'(MaxCores)) && off[tgt[CoreIdxWidth-1:0]];
  endfunction

  function automatic logic port_bit(port_vec_t vec, node_id_t port);
    return (port < node_id_t'(MaxPorts)) && vec[port];
  endfunction

  function automatic port_vec_t port_hot(logic valid, node_id_t port);
    port_vec_t hot;
    for (int index = 0; index < MaxPorts; index++) begin
      hot[index] = valid && (port == node_id_t'(index));
    end
    return hot;
  endfunction

  // A disabled core is sent nothing more, so its owed counts follow what its
  // link holds and its room stays set. The counts are loaded from the next
  // cycle on, to keep the disable off the sum of the shared part.
  port_vec_t disabled_ports;
  port_vec_t disabled_q;

  assign disabled_ports = port_vec_t'(disabled_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q <= '0;
    end else begin
      disabled_q <= disabled_ports;
    end
  end

  // ===========================================================================
  // Line reservations
  // ===========================================================================

  typedef struct packed {
    logic     valid;
    node_id_t port;
  } hold_t;

  logic       phase_odd_q;
  pass_kind_t pass_kind;
  logic       pass_egr;
  logic       pass_no_dlv;
  logic       dat_commit;
  node_id_t   dat_commit_port;
  hold_t      pass_hold_q     [PassHold];
  hold_t      pass_drop_q;
  hold_t      pass_end_q;
  hold_t      fill_hold_q     [       2];
  hold_t      fill_head;
  logic       fill_end;
  hold_t      fill_end_q;
  port_vec_t  pass_release;
  port_vec_t  fill_release;

  // Passes issue in even cycles and fills are taken in odd cycles. This phase
  // starts even at reset, as the pipe's does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
    end else begin
      phase_odd_q <= !phase_odd_q;
    end
  end

  // Passes and fills take turns by phase, so the flop of the phase picks the
  // port of the commit
  assign pass_kind       = pass_kind_of(pass_i);
  assign pass_egr        = pass_valid_i && pass_kind.egr;
  assign dat_commit      = pass_egr || fill_take_i;
  assign dat_commit_port = phase_odd_q ? fill_src_i : pass_i.req.src;

  // A pass holds its line until its P8 push, or until its outcome shows that
  // it delivers nothing in P8. Every release reaches the owed count one cycle
  // after its cause, from flops, because the outcome and the push come late
  // in the cycle. The line is then given back one cycle late, which only
  // costs room.
  assign pass_no_dlv     = !((res_i.status == PassDone) && res_i.exp_dlv && !res_i.exp_fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PassHold; stage++) begin
        pass_hold_q[stage] <= '0;
      end
      pass_drop_q <= '0;
      pass_end_q  <= '0;
    end else begin
      pass_hold_q[0] <= '{valid: pass_egr, port: pass_egr ? pass_i.req.src : '0};
      for (int stage = 1; stage < PassHold; stage++) begin
        pass_hold_q[stage] <= pass_hold_q[stage-1];
      end
      pass_hold_q[PassResult].valid <= pass_hold_q[PassResult-1].valid && !pass_no_dlv;
      pass_drop_q <= '{
          valid: pass_hold_q[PassResult-1].valid && pass_no_dlv,
          port: pass_hold_q[PassResult-1].port
      };
      pass_end_q <= pass_hold_q[PassHold-1];
    end
  end

  assign pass_release = port_hot(
      pass_drop_q.valid, pass_drop_q.port
  ) | port_hot(
      pass_end_q.valid, pass_end_q.port
  );

  // Fills are pushed in take order, in their take cycle or two cycles later, so
  // every push in an odd cycle ends the oldest fill reservation, claimed by
  // the merge buffer or not
  assign fill_end = push_valid_i && phase_odd_q;
  assign fill_head = fill_hold_q[0].valid ? fill_hold_q[0] : '{
          valid: fill_take_i,
          port: fill_src_i
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_hold_q[0] <= '0;
      fill_hold_q[1] <= '0;
      fill_end_q     <= '0;
    end else begin
      hold_t fill_next[2];
      fill_next = fill_hold_q;
      if (fill_take_i) begin
        fill_next[fill_hold_q[0].valid] = '{valid: 1'b1, port: fill_src_i};
      end
      if (fill_end) begin
        fill_next[0] = fill_next[1];
        fill_next[1] = '0;
      end
      fill_hold_q <= fill_next;
      fill_end_q  <= '{valid: fill_end, port: fill_head.port};
    end
  end

  // A fill pushed in its take cycle is counted as a line too, and released
  // with the others
  assign fill_release = port_hot(fill_end_q.valid, fill_end_q.port);

  // Pushed beats are added with the release of their line, one cycle late
  typedef struct packed {
    logic     valid;
    node_id_t port;
    logic     one_beat;
  } push_t;

  push_t push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= '0;
    end else begin
      push_q <= '{
          valid: push_valid_i && !push_claim_i,
          port: push_tgt_i,
          one_beat: push_one_beat_i
      };
    end
  end

  // ===========================================================================
  // DAT beats
  // ===========================================================================

  logic       dat_sent_open_q;
  logic       dat_drop_open_q;
  node_id_t   dat_open_tgt_q;
  logic       dat_drop;
  port_vec_t  dat_link_room;
  dat_count_t dat_link_count  [MaxPorts];
  dat_count_t dat_owe_count   [MaxPorts];
  sub_t       dat_link_sub    [MaxPorts];
  sub_t       dat_owe_sub     [MaxPorts];

  // A CompData to a snoop-disabled core is dropped whole. One whose first beat
  // has left is finished, because the crossbar holds its route until the last beat.
  assign dat_drop = dat_drop_open_q || (!dat_sent_open_q && to_disabled(
      egr_beat_i.tgt, disabled_i
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_sent_open_q <= 1'b0;
      dat_drop_open_q <= 1'b0;
      dat_open_tgt_q  <= '0;
    end else if (egr_valid_i) begin
      dat_sent_open_q <= !dat_drop && !egr_beat_i.last;
      dat_drop_open_q <= dat_drop && !egr_beat_i.last;
      dat_open_tgt_q  <= egr_beat_i.tgt;
    end
  end

  // The owed counts leave room in the link for every beat of the data egress
  assign egr_ready_o = 1'b1;
  assign dat_valid_o = egr_valid_i && !dat_drop;
  assign dat_o       = egr_beat_i;

  // The owed count of a disabled core is loaded from flops only, with the
  // one beat that a started line can still send it, to keep the send off the
  // room path
  dat_count_t dat_disabled_owe[MaxPorts];
  port_vec_t  dat_open_hot;

  assign dat_open_hot = port_hot(dat_sent_open_q, dat_open_tgt_q);

  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      dat_disabled_owe[port] = dat_link_count[port] + dat_count_t'(dat_open_hot[port]);
      dat_link_sub[port] = '0;
      dat_owe_sub[port]  = (pass_release[port] ? sub_t'(LineBeats) : '0) +
                           (fill_release[port] ? sub_t'(LineBeats) : '0);
    end
  end

  // Beats in the link, not yet credited
  crw_port_count #(
      .Cfg       (Cfg),
      .Own       (LinkDatOwn),
      .Cap       (link_dat_cap(Cfg)),
      .Shared    (Cfg.XbarDatDepth),
      .Need      (1),
      .Width     (DatWidth),
      .SubWidth  (SubWidth),
      .AddWidth  (2),
      .CheckBound(1'b1),
      .RoomOut   (1'b0)
  ) u_dat_link (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_i       (dat_link_sub),
      .credit_i    (dat_credit_i),
      .load_i      ('0),
      .load_value_i(dat_link_count),
      .a_valid_i   (dat_valid_o),
      .a_port_i    (egr_beat_i.tgt),
      .a_count_i   (2'd1),
      .b_valid_i   (1'b0),
      .b_port_i    ('0),
      .b_count_i   ('0),
      .open_i      ('0),
      .count_o     (dat_link_count),
      .room_o      (dat_link_room)
  );

  // Beats owed to each port: reserved lines, the data egress and the link
  crw_port_count #(
      .Cfg       (Cfg),
      .Own       (LinkDatOwn),
      .Cap       (link_dat_cap(Cfg)),
      .Shared    (Cfg.XbarDatDepth),
      .Need      (LineBeats),
      .Width     (DatWidth),
      .SubWidth  (SubWidth),
      .AddWidth  (2),
      .CheckBound(1'b0)
  ) u_dat_owe (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_i       (dat_owe_sub),
      .credit_i    (dat_credit_i),
      .load_i      (disabled_q),
      .load_value_i(dat_disabled_owe),
      .a_valid_i   (dat_commit),
      .a_port_i    (dat_commit_port),
      .a_count_i   (2'(LineBeats)),
      .b_valid_i   (push_q.valid),
      .b_port_i    (push_q.port),
      .b_count_i   (push_q.one_beat ? 2'd1 : 2'(LineBeats)),
      .open_i      (disabled_ports),
      .count_o     (dat_owe_count),
      .room_o      (dat_room_o)
  );

  // ===========================================================================
  // RSP queue
  // ===========================================================================

  port_vec_t                  rsp_link_room;
  logic                       rspq_push;
  rsp_t                       rspq_push_data;
  logic                       rspq_pop;
  logic                       rspq_empty;
  logic                       rspq_full;
  logic      [CountWidth-1:0] rspq_count;
  logic      [CountWidth-1:0] rsv_q;
  logic                       trk_accept;

  // The tracker leaves one entry for a reservation made in the same cycle
  logic      [  SumWidth-1:0] rspq_claimed;

  assign rspq_claimed = SumWidth'(rspq_count) + SumWidth'(rsv_q);
  assign pipe_rsv_ok_o = rspq_claimed < SumWidth'(RspDepth);
  assign trk_ready_o = !pipe_valid_i && (rspq_claimed < SumWidth'(RspDepth - 1)) && port_bit(
      rsp_room_o, trk_rsp_i.tgt
  );
  assign trk_accept = trk_valid_i && trk_ready_o;

  assign rspq_push = pipe_valid_i || trk_accept;
  assign rspq_push_data = pipe_valid_i ? pipe_rsp_i : trk_rsp_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_q <= '0;
    end else begin
      rsv_q <= rsv_q + CountWidth'(pipe_rsv_i) - CountWidth'(pipe_cancel_i) -
               CountWidth'(pipe_valid_i);
    end
  end

  crw_fifo #(
      .data_t(rsp_t),
      .Depth (RspDepth)
  ) u_rspq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (rspq_push),
      .push_data_i(rspq_push_data),
      .full_o     (rspq_full),
      .pop_i      (rspq_pop),
      .pop_data_o (rsp_o),
      .empty_o    (rspq_empty),
      .count_o    (rspq_count)
  );

  // Destinations of the pipe reservations, in pass order
  logic                      rsv_end;
  node_id_t                  rsv_head;
  logic                      rsv_dest_full;
  logic                      rsv_dest_empty;
  logic     [CountWidth-1:0] unused_rsv_dest_count;

  assign rsv_end = pipe_valid_i || pipe_cancel_i;

  crw_fifo #(
      .data_t(node_id_t),
      .Depth (RspDepth)
  ) u_rsv_dest (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (pipe_rsv_i),
      .push_data_i(pass_i.req.src),
      .full_o     (rsv_dest_full),
      .pop_i      (rsv_end),
      .pop_data_o (rsv_head),
      .empty_o    (rsv_dest_empty),
      .count_o    (unused_rsv_dest_count)
  );

  // A response to a snoop-disabled core is dropped at the head. The owed
  // counts leave link room for every queued response, so the head pops
  // without looking at the link room.
  logic rsp_drop;

  assign rsp_drop    = !rspq_empty && to_disabled(rsp_o.tgt, disabled_i);
  assign rspq_pop    = !rspq_empty;
  assign rsp_valid_o = rspq_pop && !rsp_drop;

  // ===========================================================================
  // RSP room
  // ===========================================================================

  port_vec_t  rsp_cancel_q;
  rsp_count_t rsp_link_count[MaxPorts];
  rsp_count_t rsp_owe_count [MaxPorts];
  sub_t       rsp_link_sub  [MaxPorts];
  sub_t       rsp_owe_sub   [MaxPorts];

  // A cancelled reservation is given back one cycle late, from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_cancel_q <= '0;
    end else begin
      rsp_cancel_q <= port_hot(pipe_cancel_i, rsv_head);
    end
  end

  always_comb begin
    for (int port = 0; port < MaxPorts; port++) begin
      rsp_link_sub[port] = '0;
      rsp_owe_sub[port]  = sub_t'(rsp_cancel_q[port]);
    end
  end

  // Messages in the link, not yet credited
  crw_port_count #(
      .Cfg       (Cfg),
      .Own       (LinkRspOwn),
      .Cap       (link_rsp_cap(Cfg)),
      .Shared    (Cfg.XbarRspDepth),
      .Need      (1),
      .Width     (RspWidth),
      .SubWidth  (SubWidth),
      .AddWidth  (1),
      .CheckBound(1'b1),
      .RoomOut   (1'b0)
  ) u_rsp_link (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_i       (rsp_link_sub),
      .credit_i    (rsp_credit_i),
      .load_i      ('0),
      .load_value_i(rsp_link_count),
      .a_valid_i   (rsp_valid_o),
      .a_port_i    (rsp_o.tgt),
      .a_count_i   (1'b1),
      .b_valid_i   (1'b0),
      .b_port_i    ('0),
      .b_count_i   ('0),
      .open_i      ('0),
      .count_o     (rsp_link_count),
      .room_o      (rsp_link_room)
  );

  // Messages owed to each port: pipe reservations, the queue and the link.
  // A pipe reservation and a tracker response can both commit in one cycle,
  // so the room is for two.
  crw_port_count #(
      .Cfg       (Cfg),
      .Own       (LinkRspOwn),
      .Cap       (link_rsp_cap(Cfg)),
      .Shared    (Cfg.XbarRspDepth),
      .Need      (2),
      .Width     (RspWidth),
      .SubWidth  (SubWidth),
      .AddWidth  (1),
      .CheckBound(1'b0)
  ) u_rsp_owe (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_i       (rsp_owe_sub),
      .credit_i    (rsp_credit_i),
      .load_i      (disabled_q),
      .load_value_i(rsp_link_count),
      .a_valid_i   (pipe_rsv_i),
      .a_port_i    (pass_i.req.src),
      .a_count_i   (1'b1),
      .b_valid_i   (trk_accept),
      .b_port_i    (trk_rsp_i.tgt),
      .b_count_i   (1'b1),
      .open_i      (disabled_ports),
      .count_o     (rsp_owe_count),
      .room_o      (rsp_room_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_signals;
  assign unused_signals = ^{
    rsv_dest_full, unused_rsv_dest_count, pass_kind, res_i, dat_link_room, rsp_link_room
  };

  logic pass_push;
  logic fill_push;

  assign pass_push = push_valid_i && !push_claim_i && !phase_odd_q;
  assign fill_push = push_valid_i && !push_claim_i && phase_odd_q;

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_pipe_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_i |-> rsv_q != '0);
  a_cancel_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_cancel_i |-> rsv_q != '0);
  a_reserve_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_rsv_i |-> pipe_rsv_ok_o);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_claimed <= SumWidth'(RspDepth));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_push |-> !rspq_full);
  a_open_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_sent_open_q && dat_drop_open_q));

  // Link room from the link counts, read by the checks only
  int unsigned dat_link_shared;
  int unsigned rsp_link_shared;
  logic        dat_link_fits;
  logic        rsp_link_fits;

  always_comb begin
    dat_link_shared = 0;
    rsp_link_shared = 0;
    for (int port = 0; port < MaxPorts; port++) begin
      if (int'(dat_link_count[port]) > LinkDatOwn) begin
        dat_link_shared += int'(dat_link_count[port]) - LinkDatOwn;
      end
      if (int'(rsp_link_count[port]) > LinkRspOwn) begin
        rsp_link_shared += int'(rsp_link_count[port]) - LinkRspOwn;
      end
    end
    dat_link_fits = (egr_beat_i.tgt < node_id_t'(MaxPorts)) && link_entries_fit(
      32'(dat_link_count[egr_beat_i.tgt]),
      1,
      LinkDatOwn,
      link_dat_cap(
        Cfg
      ),
      dat_link_shared < Cfg.XbarDatDepth
    );
    rsp_link_fits = (rsp_o.tgt < node_id_t'(MaxPorts)) && link_entries_fit(
      32'(rsp_link_count[rsp_o.tgt]),
      1,
      LinkRspOwn,
      link_rsp_cap(
        Cfg
      ),
      rsp_link_shared < Cfg.XbarRspDepth
    );
  end

  // The in-order queues never wait on a destination
  a_beat_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid_o |-> dat_link_fits);
  a_rsp_head_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o |-> rsp_link_fits);

  // Commitments only with room, at most one line per cycle
  a_pass_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_rsv_i == (pass_valid_i && pass_kind.rsp));
  a_one_line_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_egr && fill_take_i));
  a_pass_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_egr |-> port_bit(
      dat_room_o, pass_i.req.src
  ));
  a_fill_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take_i |-> port_bit(
      dat_room_o, fill_src_i
  ));
  a_pass_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_rsv_i |-> port_bit(
      rsp_room_o, pass_i.req.src
  ));

  // A push finds a live reservation of its port
  a_pass_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid_i |-> !phase_odd_q);
  a_fill_phase :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take_i |-> phase_odd_q);
  a_pass_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_hold_q[PassResult-1].valid |-> res_valid_i);
  a_pass_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_push |-> pass_hold_q[PassHold-1].valid &&
                   (pass_hold_q[PassHold-1].port == push_tgt_i));
  a_fill_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) fill_end |-> fill_head.valid);
  a_fill_push_port :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_head.port == push_tgt_i);
  a_fill_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take_i |-> !fill_hold_q[1].valid);
  a_push_port :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_i |-> push_tgt_i < node_id_t'(MaxPorts));

  // Reservations end in pass order, and a completion goes where it was reserved
  a_rsv_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_valid_i && pipe_cancel_i));
  a_rsv_dest_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_end |-> !rsv_dest_empty);
  a_rsv_dest :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_i |-> pipe_rsp_i.tgt == rsv_head);

  // What a port is owed includes what its link holds
  for (genvar port = 0; port < MaxPorts; port++) begin : g_owe
    a_dat_owe_covers :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dat_owe_count[port] >= dat_link_count[port]);
    a_rsp_owe_covers :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rsp_owe_count[port] >= rsp_link_count[port]);
  end

  // Snoop-disable is cleared only by reset
  a_disabled_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(disabled_i) & ~disabled_i) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
