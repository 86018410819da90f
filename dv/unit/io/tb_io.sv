// =============================================================================
// tb_io.sv : I/O bridge unit test against a home model
// =============================================================================

module tb_io;

  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgFull;
  localparam int unsigned IoIndex = 1;
  localparam node_id_t BridgeNode = node_id_t'(NodeIoBase + IoIndex);
  localparam int unsigned PerSlice = 2;
  localparam int unsigned BridgeRspCredits = 4;
  localparam int unsigned BridgeDatCredits = 8;
  localparam longint unsigned Forever = 64'hFFFF_FFFF_FFFF_FFFF;

  logic                  clk = 1'b0;
  logic                  rst_n;
  longint unsigned       cycle;
  int unsigned           errors;

  always #5 clk = ~clk;

  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;
  port_in_t  port_up;
  port_out_t port_down;
  part_id_t  part;

  crw_io #(
      .Cfg    (Cfg),
      .IoIndex(IoIndex)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .part_i   (part),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .port_o   (port_up),
      .port_i   (port_down)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned num_bursts;
  int unsigned wr_pct;
  int unsigned valid_pct;
  int unsigned r_ready_pct;
  int unsigned b_ready_pct;
  int unsigned poison_pct;
  int unsigned err_pct;
  int unsigned bad_pct;
  int unsigned wlast_bad_pct;
  int unsigned zero_pct;
  int unsigned full_pct;
  int unsigned long_pct;
  int unsigned lat_max;
  int unsigned credit_delay_max;
  int unsigned lines_span;
  int unsigned id_count;
  int unsigned kind_mask;
  int unsigned min_fixed_waiting;
  int unsigned stall_lat;
  int unsigned stall_limit;
  int unsigned stall_pct;
  int unsigned min_b_overtakes;
  int unsigned min_r_overtakes;
  int unsigned slow_slice;
  int unsigned slow_slice_lat;
  int unsigned min_r_streak;
  int unsigned dup_pct;
  int unsigned dup_late_max;
  int unsigned min_dup_reuse;
  int unsigned min_dup_holds;
  longint unsigned reset_at;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Reference AXI rules, written from the AXI4 burst equations
  // ===========================================================================

  typedef struct {
    bit              write;
    int unsigned     seq;
    logic [5:0]      id;
    logic [47:0]     addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    bit              bad;
    bit              wlast_bad;
    logic [255:0]    wdata[$];
    logic [31:0]     wstrb[$];
    bit              wuser[$];
    longint unsigned accepted;
    bit              err;
    int              round;
    bit              slow;
    bit              fence;
  } burst_t;

  function automatic bit is_bad(burst_t b);
    if (b.size > 5) return 1;
    if (b.burst == 3) return 1;
    if (b.burst == 0 && b.len > 15) return 1;
    if (b.burst == 2) begin
      if (!(b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15)) return 1;
      if ((b.addr % (1 << b.size)) != 0) return 1;
    end
    return 0;
  endfunction

  function automatic logic [47:0] beat_addr(burst_t b, int unsigned i);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned lower;
    bytes   = 1 << b.size;
    aligned = (b.addr / bytes) * bytes;
    case (b.burst)
      0: return b.addr;
      2: begin
        wrap_bytes = bytes * (b.len + 1);
        lower      = (b.addr / wrap_bytes) * wrap_bytes;
        return 48'(lower + ((b.addr - lower + i * bytes) % wrap_bytes));
      end
      default: return (i == 0) ? b.addr : 48'(aligned + i * bytes);
    endcase
  endfunction

  // Lanes of beat i: from its address to the end of its size-aligned chunk
  function automatic logic [31:0] beat_lane_mask(burst_t b, int unsigned i);
    longint unsigned bytes;
    longint unsigned address;
    longint unsigned chunk_end;
    logic [31:0] mask;
    bytes     = 1 << b.size;
    address   = beat_addr(b, i);
    chunk_end = (address / bytes) * bytes + bytes;
    mask      = '0;
    for (longint unsigned a = address; a < chunk_end; a++) mask[a%32] = 1'b1;
    return mask;
  endfunction

  // ===========================================================================
  // Home memory, with every version of each line and its start time
  // ===========================================================================

  typedef struct {
    longint unsigned start;
    logic [511:0]    data;
    bit              poison;
  } version_t;

  version_t versions[longint unsigned][$];
  longint unsigned error_times[longint unsigned][$];
  int unsigned     nodata_errors[longint unsigned];

  function automatic logic [511:0] initial_line(longint unsigned line);
    logic [511:0] data;
    longint unsigned state;
    state = line * 64'h9E3779B97F4A7C15 + 64'h1234;
    for (int word = 0; word < 8; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      data[64*word+:64] = state;
    end
    return data;
  endfunction

  function automatic void touch_line(longint unsigned line);
    version_t first;
    if (!versions.exists(line)) begin
      first.start  = 0;
      first.data   = initial_line(line);
      first.poison = ((line * 2654435761) % 100) < poison_pct;
      versions[line].push_back(first);
    end
  endfunction

  function automatic version_t current_line(longint unsigned line);
    touch_line(line);
    return versions[line][versions[line].size()-1];
  endfunction

  // ===========================================================================
  // Expected line writes
  // ===========================================================================

  typedef struct {
    longint unsigned line;
    logic [63:0]     be;
    logic [511:0]    data;
    logic [1:0]      poison;
    int unsigned     seq;
    bit              matched;
    longint unsigned req_time;
    longint unsigned comp_time;
  } line_write_t;

  line_write_t expect_writes[$];
  int unsigned expect_reads[longint unsigned];
  int unsigned seen_reads[longint unsigned];
  burst_t      bursts[int unsigned];
  int unsigned bursts_done;
  int unsigned lines_checked;
  int unsigned beats_checked;
  int unsigned full_writes;
  int unsigned partial_writes;
  int unsigned slverr_beats;
  int unsigned slverr_bs;
  int unsigned nodata_taken;
  int unsigned kinds_seen[3];
  int unsigned w_accepted[int unsigned];
  int unsigned fixed_checked;
  int unsigned fixed_waiting;
  int unsigned b_overtakes;
  int unsigned r_overtakes;

  // A response of another ID that passes an older ID 0 burst still waiting for its own
  function automatic bit passes_id0(burst_t waiting[logic [5:0]][$], burst_t b);
    if (b.id == 0 || !waiting.exists(6'd0)) return 0;
    foreach (waiting[6'd0][k]) if (waiting[6'd0][k].accepted < b.accepted) return 1;
    return 0;
  endfunction

  function automatic void expect_burst(burst_t b);
    line_write_t acc;
    bit          open;
    longint unsigned first_line;
    int unsigned first_index;
    if (b.bad) return;
    if (!b.write) begin
      longint unsigned lines[$];
      for (int unsigned i = 0; i <= b.len; i++) begin
        longint unsigned line;
        line = beat_addr(b, i) >> 6;
        if (b.burst == 0) lines.push_back(line);
        else begin
          bit found;
          found = 0;
          foreach (lines[k]) if (lines[k] == line) found = 1;
          if (!found) lines.push_back(line);
        end
      end
      foreach (lines[k]) begin
        if (!expect_reads.exists(lines[k])) expect_reads[lines[k]] = 0;
        expect_reads[lines[k]]++;
      end
      return;
    end
    // One accumulation per line touched; FIXED beats each stand alone
    begin
      line_write_t per_line[longint unsigned];
      longint unsigned order[$];
      for (int unsigned i = 0; i <= b.len; i++) begin
        longint unsigned address;
        longint unsigned line;
        logic [31:0] eff;
        int unsigned half;
        address = beat_addr(b, i);
        line    = address >> 6;
        half    = (address >> 5) & 1;
        eff     = b.wstrb[i] & beat_lane_mask(b, i);
        if (b.burst == 0) begin
          acc = '{line: line, be: '0, data: '0, poison: '0, seq: b.seq, matched: 0,
                  req_time: 0, comp_time: 0};
          for (int lane = 0; lane < 32; lane++) begin
            if (eff[lane]) begin
              acc.be[32*half+lane] = 1'b1;
              acc.data[256*half+8*lane+:8] = b.wdata[i][8*lane+:8];
            end
          end
          if (b.wuser[i] && eff != 0) acc.poison[half] = 1'b1;
          if (acc.be != 0) expect_writes.push_back(acc);
        end else begin
          if (!per_line.exists(line)) begin
            per_line[line] = '{line: line, be: '0, data: '0, poison: '0, seq: b.seq,
                               matched: 0, req_time: 0, comp_time: 0};
            order.push_back(line);
          end
          for (int lane = 0; lane < 32; lane++) begin
            if (eff[lane]) begin
              per_line[line].be[32*half+lane] = 1'b1;
              per_line[line].data[256*half+8*lane+:8] = b.wdata[i][8*lane+:8];
            end
          end
          if (b.wuser[i] && eff != 0) per_line[line].poison[half] = 1'b1;
        end
      end
      foreach (order[k]) begin
        if (per_line[order[k]].be != 0) expect_writes.push_back(per_line[order[k]]);
      end
    end
  endfunction

  // ===========================================================================
  // Burst generation
  // ===========================================================================

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  burst_t w_queue[$];
  int unsigned next_seq;
  logic [47:0] region_base;

  function automatic burst_t make_burst(bit write);
    burst_t b;
    int unsigned pick;
    b.write     = write;
    b.seq       = next_seq++;
    b.id        = 6'($urandom_range(0, id_count - 1));
    b.err       = 0;
    b.wlast_bad = 0;
    b.round     = -1;
    b.slow      = 0;
    b.fence     = 0;
    do pick = $urandom_range(0, 2); while (!kind_mask[pick]);
    b.burst = pick;
    b.size  = $urandom_range(0, 5);
    case (b.burst)
      0: b.len = $urandom_range(0, 15);
      2: begin
        int unsigned options[4] = '{1, 3, 7, 15};
        b.len = options[$urandom_range(0, 3)];
      end
      default: b.len = ($urandom_range(0, 99) < long_pct) ? $urandom_range(16, 255) :
          $urandom_range(0, 7);
    endcase
    b.addr = region_base + 48'($urandom_range(0, lines_span * 64 - 1));
    if (b.burst == 2) b.addr = (b.addr >> b.size) << b.size;
    // Stall runs: ID 0 reads and writes the one slow line, every other ID stays off the first
    // eight lines, which a WRAP window starting higher never reaches
    if (stall_lat != 0) begin
      if ($urandom_range(0, 99) < stall_pct) begin
        b.id    = 6'd0;
        b.burst = 1;
        b.size  = 5;
        b.len   = $urandom_range(0, 1);
        b.addr  = region_base;
      end else begin
        b.id   = 6'($urandom_range(1, id_count - 1));
        b.addr = b.addr + 48'(8 * 64);
      end
    end
    if ($urandom_range(0, 99) < bad_pct) begin
      case ($urandom_range(0, 4))
        0: b.burst = 3;
        1: b.size = $urandom_range(6, 7);
        2: begin
          b.burst = 2;
          b.len   = 2;
        end
        3: begin
          b.burst = 2;
          b.size  = $urandom_range(1, 5);
          b.len   = 3;
          b.addr  = ((b.addr >> b.size) << b.size) | 48'(1);
        end
        default: begin
          b.burst = 0;
          b.len   = $urandom_range(16, 40);
        end
      endcase
    end
    b.bad = is_bad(b);
    if (write) begin
      bit zero;
      bit full;
      zero = $urandom_range(0, 99) < zero_pct;
      full = $urandom_range(0, 99) < full_pct;
      for (int unsigned i = 0; i <= b.len; i++) begin
        logic [31:0] strb;
        strb = $urandom_range(0, 3) == 0 ? 32'hFFFF_FFFF : $urandom;
        if (full) strb = '1;
        if (zero) strb = '0;
        b.wdata.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                           $urandom});
        b.wstrb.push_back(strb);
        b.wuser.push_back($urandom_range(0, 99) < poison_pct);
      end
      b.wlast_bad = !b.bad && ($urandom_range(0, 99) < wlast_bad_pct);
      b.err = b.bad || b.wlast_bad;
    end
    return b;
  endfunction

  // ===========================================================================
  // Slow slice rounds
  // ===========================================================================

  function automatic bit in_slow_slice(longint unsigned line);
    return slice_hash(addr_t'(line << 6)) == SliceIdWidth'(slow_slice);
  endfunction

  function automatic int unsigned slow_lines_of(burst_t b);
    int unsigned count;
    longint unsigned line;
    longint unsigned previous;
    count = 0;
    for (int unsigned i = 0; i <= b.len; i++) begin
      line = beat_addr(b, i) >> 6;
      if ((i == 0 || line != previous) && in_slow_slice(line)) count++;
      previous = line;
    end
    return count;
  endfunction

  // A round is one ID 0 burst with exactly one line in the slow slice, at a random place in
  // the burst, and one burst on each other ID that stays off that slice. The ID 0 burst waits
  // until every earlier read has completed, so each round starts empty.
  function automatic void make_slow_round(int round);
    burst_t slow;
    int unsigned lines;
    int unsigned place;
    slow       = make_burst(0);
    slow.id    = 6'd0;
    slow.burst = 1;
    slow.size  = 5;
    slow.bad   = 0;
    slow.round = round;
    slow.slow  = 1;
    slow.fence = 1;
    lines      = $urandom_range(2, 4);
    place      = $urandom_range(0, lines - 1);
    slow.len   = 2 * lines - 1;
    do begin
      slow.addr = (region_base + 48'($urandom_range(0, lines_span - 1) * 64));
      slow.addr = slow.addr - 48'(place * 64);
    end while (!in_slow_slice((slow.addr >> 6) + place) || slow_lines_of(slow) != 1);
    expect_burst(slow);
    ar_queue.push_back(slow);
    for (int unsigned id = 1; id < id_count; id++) begin
      burst_t fast;
      do begin
        fast = make_burst(0);
        fast.burst = 1;
        fast.size  = $urandom_range(3, 5);
        fast.len   = $urandom_range(0, 7);
      end while (slow_lines_of(fast) != 0);
      fast.id    = 6'(id);
      fast.bad   = 0;
      fast.round = round;
      expect_burst(fast);
      ar_queue.push_back(fast);
    end
  endfunction

  // ===========================================================================
  // AXI manager
  // ===========================================================================

  burst_t ar_out;
  bit     ar_have;
  burst_t aw_out;
  bit     aw_have;
  int unsigned w_beat;
  burst_t rd_wait[logic [5:0]][$];
  int unsigned rd_beat[logic [5:0]];
  burst_t b_wait[logic [5:0]][$];
  int unsigned issued;
  int unsigned reads_open;

  function automatic axi_ax_t ax_of(burst_t b);
    axi_ax_t ax;
    ax.id    = b.id;
    ax.addr  = b.addr;
    ax.len   = 8'(b.len);
    ax.size  = 3'(b.size);
    ax.burst = axi_burst_e'(b.burst);
    ax.lock  = $urandom_range(0, 9) == 0;
    ax.cache = 4'($urandom);
    ax.prot  = 3'($urandom);
    ax.qos   = 4'($urandom);
    return ax;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_req <= '0;
      ar_have = 0;
      aw_have = 0;
      w_beat  = 0;
    end else begin
      // AR
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_out.accepted = cycle;
        rd_wait[ar_out.id].push_back(ar_out);
        reads_open++;
        ar_have = 0;
        axi_req.ar_valid <= 1'b0;
      end
      if (!ar_have && ar_queue.size() != 0 && (!ar_queue[0].fence || reads_open == 0) &&
          $urandom_range(0, 99) < valid_pct) begin
        ar_out  = ar_queue.pop_front();
        ar_have = 1;
        axi_req.ar_valid <= 1'b1;
        axi_req.ar       <= ax_of(ar_out);
      end

      // AW
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if ($test$plusargs("trace")) $display("%0d AW seq %0d id %0d addr %h len %0d size %0d burst %0d", cycle, aw_out.seq, aw_out.id, aw_out.addr, aw_out.len, aw_out.size, aw_out.burst);
        aw_out.accepted = cycle;
        bursts[aw_out.seq] = aw_out;
        b_wait[aw_out.id].push_back(aw_out);
        aw_have = 0;
        axi_req.aw_valid <= 1'b0;
      end
      if (!aw_have && aw_queue.size() != 0 && $urandom_range(0, 99) < valid_pct) begin
        aw_out  = aw_queue.pop_front();
        aw_have = 1;
        axi_req.aw_valid <= 1'b1;
        axi_req.aw       <= ax_of(aw_out);
      end

      // W, in AW order and possibly ahead of its AW
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if ($test$plusargs("trace")) $display("%0d W seq %0d beat %0d", cycle, w_queue[0].seq, w_beat);
        w_beat++;
        w_accepted[w_queue[0].seq] = w_beat;
        if (w_beat > w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
        axi_req.w_valid <= 1'b0;
      end
      if (w_queue.size() != 0 && (!axi_req.w_valid || axi_rsp.w_ready) &&
          $urandom_range(0, 99) < valid_pct) begin
        axi_w_t beat;
        beat.data = w_queue[0].wdata[w_beat];
        beat.strb = w_queue[0].wstrb[w_beat];
        beat.user = w_queue[0].wuser[w_beat];
        beat.last = (w_beat == w_queue[0].len);
        if (w_queue[0].wlast_bad) beat.last = (w_beat == w_queue[0].len - 1);
        axi_req.w_valid <= 1'b1;
        axi_req.w       <= beat;
      end

      axi_req.r_ready <= $urandom_range(0, 99) < r_ready_pct;
      axi_req.b_ready <= $urandom_range(0, 99) < b_ready_pct;
    end
  end

  // ===========================================================================
  // R and B checks
  // ===========================================================================

  function automatic bit version_matches(longint unsigned line, int unsigned half,
                                         logic [31:0] lanes, logic [255:0] data, bit poison,
                                         longint unsigned window_start, longint unsigned window_end);
    touch_line(line);
    foreach (versions[line][k]) begin
      longint unsigned next_start;
      bit same;
      next_start = (k + 1 < versions[line].size()) ? versions[line][k+1].start : Forever;
      if (versions[line][k].start <= window_end && next_start >= window_start) begin
        same = (versions[line][k].poison == poison);
        for (int lane = 0; lane < 32; lane++) begin
          if (lanes[lane] && versions[line][k].data[256*half+8*lane+:8] != data[8*lane+:8])
            same = 0;
        end
        if (same) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit error_in_window(longint unsigned line, longint unsigned window_start,
                                         longint unsigned window_end);
    if (!error_times.exists(line)) return 0;
    foreach (error_times[line][k]) begin
      if (error_times[line][k] >= window_start && error_times[line][k] <= window_end) return 1;
    end
    return 0;
  endfunction

  int unsigned rounds_done;
  int unsigned round_passes;
  int unsigned r_streak;
  int unsigned r_streak_max;
  longint unsigned r_last_cycle;
  int          fast_done[int];

  // Every other burst of a round must end before the round's slow burst, and the slow burst
  // must really have waited for its slow line
  function automatic void round_done(burst_t b);
    if (!fast_done.exists(b.round)) fast_done[b.round] = 0;
    if (b.slow) begin
      if (fast_done[b.round] != int'(id_count) - 1)
        fail($sformatf("slow burst seq %0d of round %0d ended with %0d of %0d other bursts done",
                       b.seq, b.round, fast_done[b.round], id_count - 1));
      if (cycle - b.accepted < slow_slice_lat)
        fail($sformatf("slow burst seq %0d of round %0d took %0d cycles, under %0d", b.seq,
                       b.round, cycle - b.accepted, slow_slice_lat));
      fast_done[b.round] = -1;
      rounds_done++;
    end else if (fast_done[b.round] < 0) begin
      fail($sformatf("burst seq %0d of ID %0d ended after the slow burst of round %0d", b.seq,
                     b.id, b.round));
    end else begin
      fast_done[b.round]++;
      round_passes++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      axi_r_t r;
      r = axi_rsp.r;
      r_streak = (cycle == r_last_cycle + 1) ? r_streak + 1 : 1;
      r_last_cycle = cycle;
      if (r_streak > r_streak_max) r_streak_max = r_streak;
      if (!rd_wait.exists(r.id) || rd_wait[r.id].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", r.id));
      end else begin
        burst_t b;
        int unsigned i;
        longint unsigned address;
        b = rd_wait[r.id][0];
        if (!rd_beat.exists(r.id)) rd_beat[r.id] = 0;
        i = rd_beat[r.id];
        address = beat_addr(b, i);
        beats_checked++;
        if (r.last != (i == b.len)) fail($sformatf("RLAST wrong on beat %0d of seq %0d", i, b.seq));
        if (b.bad) begin
          if (r.resp != AxiRespSlvErr) fail($sformatf("malformed read seq %0d not SLVERR", b.seq));
        end else if (r.resp == AxiRespSlvErr && !r.user[0]) begin
          fail($sformatf("SLVERR without poison on seq %0d", b.seq));
        end else if (r.resp == AxiRespSlvErr &&
                     error_in_window(address >> 6, b.accepted, cycle)) begin
          // error completion, data undefined
        end else if (r.resp != AxiRespOkay && r.resp != AxiRespSlvErr) begin
          fail($sformatf("RRESP %0d on seq %0d", r.resp, b.seq));
        end else if ((r.resp == AxiRespSlvErr) != r.user[0]) begin
          fail($sformatf("RUSER and RRESP disagree on seq %0d", b.seq));
        end else if (!version_matches(address >> 6, (address >> 5) & 1, beat_lane_mask(b, i),
                                      r.data, r.user[0], b.accepted, cycle)) begin
          fail($sformatf("R data of seq %0d beat %0d addr %h matches no version of the line",
                         b.seq, i, address));
        end
        if (r.resp == AxiRespSlvErr) slverr_beats++;
        rd_beat[r.id] = i + 1;
        if (i == b.len) begin
          if (passes_id0(rd_wait, b)) r_overtakes++;
          if (b.round >= 0) round_done(b);
          void'(rd_wait[r.id].pop_front());
          reads_open--;
          rd_beat[r.id] = 0;
          bursts_done++;
        end
      end
    end

    if (rst_n && axi_rsp.b_valid && axi_req.b_ready) begin
      axi_b_t bresp;
      bresp = axi_rsp.b;
      if ($test$plusargs("trace")) $display("%0d B id %0d resp %0d", cycle, bresp.id, bresp.resp);
      if (!b_wait.exists(bresp.id) || b_wait[bresp.id].size() == 0) begin
        fail($sformatf("B for ID %0d with no write outstanding", bresp.id));
      end else begin
        burst_t b;
        bit err;
        b = b_wait[bresp.id].pop_front();
        if (passes_id0(b_wait, b)) b_overtakes++;
        err = bursts[b.seq].err;
        foreach (expect_writes[k]) begin
          if (expect_writes[k].seq == b.seq && !expect_writes[k].matched &&
              nodata_errors.exists(expect_writes[k].line) && nodata_errors[expect_writes[k].line] != 0) begin
            nodata_errors[expect_writes[k].line]--;
            expect_writes[k].matched   = 1;
            expect_writes[k].req_time  = 0;
            expect_writes[k].comp_time = 0;
            err = 1;
            nodata_taken++;
          end
        end
        foreach (expect_writes[k]) begin
          if (expect_writes[k].seq == b.seq) begin
            if (!expect_writes[k].matched) fail($sformatf("B of seq %0d before its line write", b.seq));
            else if (expect_writes[k].comp_time >= cycle)
              fail($sformatf("B of seq %0d before the Comp of a line", b.seq));
          end
        end
        if (bresp.resp != (err ? AxiRespSlvErr : AxiRespOkay))
          fail($sformatf("BRESP %0d on seq %0d, expected error %0d", bresp.resp, b.seq, err));
        if (bresp.resp == AxiRespSlvErr) slverr_bs++;
        bursts_done++;
      end
    end
  end

  // ===========================================================================
  // Home model
  // ===========================================================================

  typedef struct {
    req_flit_t       req;
    longint unsigned arrived;
    int unsigned     slice;
    int unsigned     beats;
    logic [511:0]    data;
    logic [63:0]     be;
    logic [1:0]      poison;
    int              expect_index;
    int unsigned     ends_left;
  } home_txn_t;

  typedef struct {
    longint unsigned due;
    bit              is_dat;
    bit              spare;
    bit              home_first;
    longint unsigned home_sent;
    rsp_flit_t       rsp;
    dat_flit_t       dat;
  } action_t;

  home_txn_t       home[int unsigned];
  action_t         actions[$];
  int unsigned     slice_count[8];
  int unsigned     req_credits_owed;
  longint unsigned req_credit_due[$];
  longint unsigned dat_credit_due[$];
  int unsigned     dat_credits_owed;
  int unsigned     bridge_rsp_credits;
  int unsigned     bridge_dat_credits;
  int unsigned     home_outstanding;

  // Reads that get both the forward and the home's poisoned copy
  int unsigned     late_txn[int unsigned];
  longint unsigned slot_req_cycle[16];
  int unsigned     dup_fwd_first;
  int unsigned     dup_home_first;
  int unsigned     dup_reuse;
  int unsigned     dup_holds;

  // Reads that kept their slot because the slot had no reservation left
  always @(posedge clk) if (rst_n && (u_dut.u_issue.hold_set != '0)) dup_holds++;

  function automatic int unsigned latency(longint unsigned line);
    if (stall_lat != 0 && line == (region_base >> 6)) return stall_lat;
    if (slow_slice_lat != 0 && in_slow_slice(line)) return slow_slice_lat;
    return $urandom_range(1, lat_max);
  endfunction

  function automatic void schedule_rsp(rsp_op_e op, home_txn_t t, resp_err_e err,
                                       longint unsigned due);
    action_t a;
    a.due       = due;
    a.is_dat    = 0;
    a.spare     = 0;
    a.rsp       = '0;
    a.rsp.op    = op;
    a.rsp.src   = slice_node(3'(t.slice));
    a.rsp.tgt   = BridgeNode;
    a.rsp.txn   = t.req.txn;
    a.rsp.dbid  = dbid_t'(40 + 2 * IoIndex + (t.req.txn & 1));
    a.rsp.state = StI;
    a.rsp.err   = err;
    actions.push_back(a);
  endfunction

  function automatic void home_request(req_flit_t req);
    home_txn_t t;
    longint unsigned line;
    longint unsigned due;
    t.req     = req;
    t.arrived = cycle;
    t.slice   = slice_hash(req.addr);
    t.beats   = 0;
    t.be      = '0;
    t.poison  = '0;
    t.expect_index = -1;
    t.ends_left = 1;
    line      = req.addr >> 6;
    if (req.src != BridgeNode) fail($sformatf("REQ src %0d", req.src));
    if (req.part != part) fail("REQ part is not the bridge partition");
    if (req.addr[5:0] != 0) fail("REQ address not line aligned");
    if (req.granted) fail("REQ with granted set");
    if (!(req.op inside {ReqReadOnce, ReqWriteUniqueFull, ReqWriteUniquePtl}))
      fail($sformatf("REQ op %0d", req.op));
    if (home.exists(req.txn)) fail($sformatf("txn %0d reused while outstanding", req.txn));
    if (late_txn.exists(req.txn))
      fail($sformatf("txn %0d reused while a forward for it may still arrive", req.txn));
    slot_req_cycle[req.txn%16] = cycle;
    foreach (home[k]) if ((home[k].req.addr >> 6) == line) fail($sformatf("second request to line %h", line));
    slice_count[t.slice]++;
    if (slice_count[t.slice] > PerSlice) fail($sformatf("slice %0d has %0d I/O requests", t.slice, slice_count[t.slice]));
    home[req.txn] = t;
    home_outstanding++;
    due = cycle + latency(line);
    if (req.op == ReqReadOnce) begin
      if (!seen_reads.exists(line)) seen_reads[line] = 0;
      seen_reads[line]++;
      kinds_seen[0]++;
      if ($urandom_range(0, 99) < err_pct) begin
        // the error time is taken when the Comp is sent
        schedule_rsp(RspComp, t, RespErr, due);
      end else begin
        version_t v;
        node_id_t sender;
        bit       dup;
        bit       home_first;
        v = current_line(line);
        sender = ($urandom_range(0, 1) == 0) ? slice_node(3'(t.slice)) : node_id_t'($urandom_range(0, 15));
        dup = (sender < NodeIoBase) && ($urandom_range(0, 99) < dup_pct);
        home_first = dup && ($urandom_range(0, 1) == 0);
        if (dup) begin
          // The owner's SnpResp is late, so the home also serves the read and poisons the line.
          // Its copy ends the request at the home, and the forward comes first or up to
          // dup_late_max cycles after it.
          version_t poisoned;
          poisoned.start  = cycle;
          poisoned.data   = v.data;
          poisoned.poison = 1'b1;
          versions[line].push_back(poisoned);
          late_txn[req.txn] = 1;
          if (home_first) dup_home_first++;
          else dup_fwd_first++;
        end else if (sender < NodeIoBase) begin
          // A forwarded ReadOnce also ends with a Comp from the home, which may
          // arrive before or after the data
          home[req.txn].ends_left = 2;
          schedule_rsp(RspComp, t, RespOk, due + $urandom_range(0, 6));
        end
        for (int copy = 0; copy < (dup ? 2 : 1); copy++) begin
          bit              forward;
          longint unsigned start;
          forward = dup ? (home_first ? (copy == 1) : (copy == 0)) : (sender < NodeIoBase);
          start   = due;
          if (dup && copy == 1) start = due + (home_first ? $urandom_range(4, dup_late_max) :
                                               $urandom_range(2, 40));
          for (int beat = 0; beat < 2; beat++) begin
            action_t a;
            a.due        = start + beat * $urandom_range(0, 3);
            a.is_dat     = 1;
            a.spare      = dup && forward;
            a.home_first = home_first;
            a.home_sent  = Forever;
            a.dat        = '0;
            a.dat.op     = DatCompData;
            a.dat.src    = forward ? sender : slice_node(3'(t.slice));
            a.dat.tgt    = BridgeNode;
            a.dat.txn    = req.txn;
            a.dat.dbid   = dbid_t'($urandom);
            a.dat.state  = StI;
            a.dat.beat   = beat[0];
            a.dat.last   = beat[0];
            a.dat.poison = (dup && !forward) ? 1'b1 : v.poison;
            a.dat.be     = '1;
            a.dat.data   = v.data[256*beat+:256];
            actions.push_back(a);
          end
        end
      end
    end else begin
      if ($urandom_range(0, 199) < err_pct) begin
        // error completion with no DBID, so no data is sent
        schedule_rsp(RspComp, t, RespErr, due);
        if (!nodata_errors.exists(line)) nodata_errors[line] = 0;
        nodata_errors[line]++;
      end else begin
        schedule_rsp(RspDbid, t, RespOk, due);
      end
      if (req.op == ReqWriteUniqueFull) begin
        full_writes++;
        kinds_seen[1]++;
      end else begin
        partial_writes++;
        kinds_seen[2]++;
      end
    end
  endfunction

  function automatic void home_write_data(dat_flit_t dat);
    int unsigned txn;
    txn = dat.txn;
    if (dat.op != DatWriteData) fail($sformatf("DAT op %0d from bridge", dat.op));
    if (!home.exists(txn) || home[txn].req.op == ReqReadOnce) begin
      fail($sformatf("WriteData for txn %0d with no write", txn));
      return;
    end
    if (dat.tgt != slice_node(3'(home[txn].slice))) fail("WriteData to the wrong slice");
    if (dat.src != BridgeNode) fail("WriteData src");
    if (dat.beat != home[txn].beats[0]) fail("WriteData beats out of order");
    if (dat.last != dat.beat) fail("WriteData last");
    if (dat.cancel) fail("WriteData cancelled");
    if (dat.dbid != dbid_t'(40 + 2 * IoIndex + (txn & 1))) fail("WriteData dbid");
    home[txn].data[256*dat.beat+:256] = dat.data;
    home[txn].be[32*dat.beat+:32]     = dat.be;
    home[txn].poison[dat.beat]        = dat.poison;
    home[txn].beats++;
    if (home[txn].beats == 2) begin
      home_txn_t t;
      longint unsigned line;
      int found;
      version_t old;
      version_t merged;
      bit err;
      t    = home[txn];
      line = t.req.addr >> 6;
      if ((t.req.op == ReqWriteUniqueFull) != (t.be == '1)) fail("Full/Ptl choice does not match the byte enables");
      found = -1;
      foreach (expect_writes[k]) begin
        if (found < 0 && !expect_writes[k].matched && expect_writes[k].line == line &&
            bursts.exists(expect_writes[k].seq)) begin
          if (expect_writes[k].be == t.be && expect_writes[k].poison == t.poison) begin
            bit same;
            same = 1;
            for (int byte_index = 0; byte_index < 64; byte_index++) begin
              if (t.be[byte_index] && expect_writes[k].data[8*byte_index+:8] != t.data[8*byte_index+:8]) same = 0;
            end
            if (same) found = k;
          end
        end
      end
      if (found < 0) begin
        fail($sformatf("line write to %h matches no expected write", line));
      end else begin
        begin
          int unsigned position;
          position = 0;
          foreach (expect_writes[k]) begin
            if (k < found && expect_writes[k].seq == expect_writes[found].seq) position++;
            // a beat whose request ended in an error Comp without data is never matched here
            if (k < found && !expect_writes[k].matched && expect_writes[k].line == line &&
                expect_writes[k].seq == expect_writes[found].seq && !nodata_errors.exists(line))
              fail($sformatf("FIXED beats of seq %0d written out of order", expect_writes[k].seq));
          end
          // Beats of a FIXED burst that were accepted behind this one and still wait show that
          // the run reached the case where an issue order could differ from beat order
          if (bursts[expect_writes[found].seq].burst == 0) begin
            fixed_checked++;
            if (w_accepted[expect_writes[found].seq] > position + 1) fixed_waiting++;
          end
        end
        expect_writes[found].matched  = 1;
        expect_writes[found].req_time = t.arrived;
        expect_writes[found].comp_time = Forever;
        home[txn].expect_index = found;
        lines_checked++;
      end
      err = $urandom_range(0, 99) < err_pct;
      if (!err) begin
        old           = current_line(line);
        merged.start  = cycle;
        merged.data   = old.data;
        merged.poison = (t.req.op == ReqWriteUniquePtl && old.poison) || (t.poison != 0);
        for (int byte_index = 0; byte_index < 64; byte_index++) begin
          if (t.be[byte_index]) merged.data[8*byte_index+:8] = t.data[8*byte_index+:8];
        end
        versions[line].push_back(merged);
      end else if (found >= 0) begin
        bursts[expect_writes[found].seq].err = 1;
      end
      begin
        schedule_rsp(RspComp, t, err ? RespErr : RespOk, cycle + latency(line));
      end
    end
  endfunction

  // Home ports: credits, REQ and WriteData in, RSP and DAT out
  always @(posedge clk) begin
    if (!rst_n) begin
      port_down        <= '0;
      req_credits_owed = Cfg.XbarReqDepth;
      dat_credits_owed = Cfg.XbarDatDepth;
      bridge_rsp_credits = 0;
      bridge_dat_credits = 0;
    end else begin
      port_out_t out;
      out = '0;

      if (port_up.rsp_credit) bridge_rsp_credits++;
      if (port_up.dat_credit) bridge_dat_credits++;
      if (port_up.snp_credit) fail("bridge returned an SNP credit");
      if (port_up.rsp_valid) fail("bridge sent RSP");

      if (port_up.req_valid) begin
        home_request(port_up.req);
        req_credit_due.push_back(cycle + $urandom_range(1, credit_delay_max));
      end
      if (port_up.dat_valid) begin
        home_write_data(port_up.dat);
        dat_credit_due.push_back(cycle + $urandom_range(1, credit_delay_max));
      end

      if (req_credit_due.size() != 0 && req_credit_due[0] <= cycle) begin
        void'(req_credit_due.pop_front());
        req_credits_owed++;
      end
      if (dat_credit_due.size() != 0 && dat_credit_due[0] <= cycle) begin
        void'(dat_credit_due.pop_front());
        dat_credits_owed++;
      end
      if (req_credits_owed != 0) begin
        out.req_credit = 1'b1;
        req_credits_owed--;
      end
      if (dat_credits_owed != 0) begin
        out.dat_credit = 1'b1;
        dat_credits_owed--;
      end

      // One RSP and one DAT beat per cycle, any due action, beats of a message in order
      begin
        bit rsp_sent;
        bit dat_sent;
        bit spare_sent;
        bit spare_late;
        longint unsigned spare_home_sent;
        int pick_order[$];
        rsp_sent = 0;
        dat_sent = 0;
        spare_sent = 0;
        spare_late = 0;
        spare_home_sent = Forever;
        pick_order.delete();
        for (int k = 0; k < actions.size(); k++) pick_order.push_back(k);
        pick_order.shuffle();
        foreach (pick_order[n]) begin
          int k;
          k = pick_order[n];
          if (actions[k].due <= cycle) begin
            if (!actions[k].is_dat && !rsp_sent && bridge_rsp_credits != 0) begin
              bit ahead;
              ahead = 0;
              for (int j = 0; j < k; j++) if (!actions[j].is_dat && actions[j].rsp.txn == actions[k].rsp.txn) ahead = 1;
              if (!ahead) begin
                out.rsp_valid = 1'b1;
                out.rsp       = actions[k].rsp;
                rsp_sent      = 1;
                actions[k].due = Forever;
              end
            end else if (actions[k].is_dat && !dat_sent && bridge_dat_credits != 0) begin
              bit ahead;
              ahead = 0;
              for (int j = 0; j < k; j++) if (actions[j].is_dat && actions[j].dat.txn == actions[k].dat.txn) ahead = 1;
              if (!ahead) begin
                out.dat_valid = 1'b1;
                out.dat       = actions[k].dat;
                dat_sent      = 1;
                spare_sent    = actions[k].spare;
                spare_late    = actions[k].home_first;
                spare_home_sent = actions[k].home_sent;
                actions[k].due = Forever;
              end
            end
          end
        end
        if (rsp_sent) begin
          bridge_rsp_credits--;
          if (out.rsp.op == RspComp) begin
            int unsigned txn;
            txn = out.rsp.txn;
            if (home[txn].req.op == ReqReadOnce && out.rsp.err != RespOk) begin
              longint unsigned line;
              line = home[txn].req.addr >> 6;
              error_times[line].push_back(cycle);
            end else if (home[txn].expect_index >= 0) begin
              expect_writes[home[txn].expect_index].comp_time = cycle;
            end
            home[txn].ends_left--;
            if (home[txn].ends_left == 0) begin
              slice_count[home[txn].slice]--;
              home.delete(txn);
              home_outstanding--;
            end
          end
        end
        if (dat_sent && spare_sent) begin
          bridge_dat_credits--;
          if (out.dat.last) begin
            int unsigned txn;
            txn = out.dat.txn;
            late_txn.delete(txn);
            if (spare_late && slot_req_cycle[txn%16] > spare_home_sent) dup_reuse++;
          end
        end else if (dat_sent) begin
          bridge_dat_credits--;
          if (out.dat.last) begin
            int unsigned txn;
            txn = out.dat.txn;
            // the forward that follows the home's copy of this read learns when the copy left
            foreach (actions[k]) begin
              if (actions[k].spare && actions[k].dat.txn == out.dat.txn) actions[k].home_sent = cycle;
            end
            home[txn].ends_left--;
            if (home[txn].ends_left == 0) begin
              slice_count[home[txn].slice]--;
              home.delete(txn);
              home_outstanding--;
            end
          end
        end
        for (int k = actions.size() - 1; k >= 0; k--) if (actions[k].due == Forever) actions.delete(k);
      end

      if (out.rsp_valid && $test$plusargs("trace")) $display("%0d RSP op %0d txn %0d err %0d", cycle, out.rsp.op, out.rsp.txn, out.rsp.err);
      if (port_up.req_valid && $test$plusargs("trace")) $display("%0d REQ op %0d txn %0d addr %h", cycle, port_up.req.op, port_up.req.txn, port_up.req.addr);
      if (out.dat_valid && $test$plusargs("trace")) $display("%0d DAT txn %0d beat %0d", cycle, out.dat.txn, out.dat.beat);
      port_down <= out;
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  always @(posedge clk) cycle <= cycle + 1;


  initial begin
    longint unsigned watchdog;
    int unsigned total;
    errors      = 0;
    cycle       = 0;
    next_seq    = 0;
    bursts_done = 0;
    lines_checked = 0;
    beats_checked = 0;
    full_writes = 0;
    partial_writes = 0;
    slverr_beats = 0;
    slverr_bs = 0;
    nodata_taken = 0;
    fixed_checked = 0;
    fixed_waiting = 0;
    b_overtakes = 0;
    r_overtakes = 0;
    reads_open  = 0;
    rounds_done = 0;
    round_passes = 0;
    r_streak    = 0;
    r_streak_max = 0;
    r_last_cycle = 0;
    kinds_seen = '{0, 0, 0};
    home_outstanding = 0;
    dup_fwd_first = 0;
    dup_home_first = 0;
    dup_reuse   = 0;
    dup_holds   = 0;
    foreach (slot_req_cycle[slot]) slot_req_cycle[slot] = 0;
    part        = 3'd5;
    region_base = 48'h0000_1234_0000;
    if (!$value$plusargs("bursts=%d", num_bursts)) num_bursts = 2000;
    if (!$value$plusargs("wr_pct=%d", wr_pct)) wr_pct = 50;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("r_ready_pct=%d", r_ready_pct)) r_ready_pct = 70;
    if (!$value$plusargs("b_ready_pct=%d", b_ready_pct)) b_ready_pct = 70;
    if (!$value$plusargs("poison_pct=%d", poison_pct)) poison_pct = 0;
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("bad_pct=%d", bad_pct)) bad_pct = 0;
    if (!$value$plusargs("wlast_bad_pct=%d", wlast_bad_pct)) wlast_bad_pct = 0;
    if (!$value$plusargs("zero_pct=%d", zero_pct)) zero_pct = 5;
    if (!$value$plusargs("full_pct=%d", full_pct)) full_pct = 30;
    if (!$value$plusargs("long_pct=%d", long_pct)) long_pct = 10;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 30;
    if (!$value$plusargs("credit_delay_max=%d", credit_delay_max)) credit_delay_max = 4;
    if (!$value$plusargs("lines=%d", lines_span)) lines_span = 128;
    if (!$value$plusargs("ids=%d", id_count)) id_count = 8;
    if (!$value$plusargs("kinds=%d", kind_mask)) kind_mask = 7;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("min_fixed_waiting=%d", min_fixed_waiting)) min_fixed_waiting = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 20000;
    if (!$value$plusargs("stall_lat=%d", stall_lat)) stall_lat = 0;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 10;
    if (!$value$plusargs("min_b_overtakes=%d", min_b_overtakes)) min_b_overtakes = 0;
    if (!$value$plusargs("min_r_overtakes=%d", min_r_overtakes)) min_r_overtakes = 0;
    if (!$value$plusargs("slow_slice=%d", slow_slice)) slow_slice = 0;
    if (!$value$plusargs("slow_slice_lat=%d", slow_slice_lat)) slow_slice_lat = 0;
    if (!$value$plusargs("min_r_streak=%d", min_r_streak)) min_r_streak = 0;
    if (!$value$plusargs("dup_pct=%d", dup_pct)) dup_pct = 0;
    if (!$value$plusargs("dup_late_max=%d", dup_late_max)) dup_late_max = 200;
    if (!$value$plusargs("min_dup_reuse=%d", min_dup_reuse)) min_dup_reuse = 0;
    if (!$value$plusargs("min_dup_holds=%d", min_dup_holds)) min_dup_holds = 0;

    if (slow_slice_lat != 0) begin
      for (int round = 0; round < num_bursts / id_count; round++) make_slow_round(round);
      total = ar_queue.size();
    end else begin
      for (int unsigned n = 0; n < num_bursts; n++) begin
        burst_t b;
        b = make_burst($urandom_range(0, 99) < wr_pct);
        expect_burst(b);
        if (b.write) begin
          aw_queue.push_back(b);
          w_queue.push_back(b);
        end else begin
          ar_queue.push_back(b);
        end
      end
      total = num_bursts;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #2 rst_n = 1'b1;

    // Reset under traffic: everything in flight is lost, then a fresh set of bursts runs
    if (reset_at != 0) begin
      while (cycle < reset_at && bursts_done < total) @(posedge clk);
      #2 rst_n = 1'b0;
      $display("reset at cycle %0d with %0d of %0d bursts done", cycle, bursts_done, total);
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      rd_wait.delete();
      rd_beat.delete();
      reads_open = 0;
      b_wait.delete();
      bursts.delete();
      expect_writes.delete();
      w_accepted.delete();
      expect_reads.delete();
      seen_reads.delete();
      nodata_errors.delete();
      home.delete();
      late_txn.delete();
      actions.delete();
      req_credit_due.delete();
      dat_credit_due.delete();
      foreach (slice_count[slice]) slice_count[slice] = 0;
      home_outstanding = 0;
      repeat (3) @(posedge clk);
      for (int unsigned n = 0; n < num_bursts; n++) begin
        burst_t b;
        b = make_burst($urandom_range(0, 99) < wr_pct);
        expect_burst(b);
        if (b.write) begin
          aw_queue.push_back(b);
          w_queue.push_back(b);
        end else begin
          ar_queue.push_back(b);
        end
      end
      bursts_done = 0;
      #2 rst_n = 1'b1;
    end

    // The run ends at the first error, and the stall watchdog ends a run in which no burst
    // has completed for stall_limit cycles
    begin
      int unsigned     done_before;
      longint unsigned progress;
      done_before = bursts_done;
      progress    = cycle;
      while (bursts_done < total && cycle < watchdog && cycle - progress < stall_limit &&
             errors == 0) begin
        @(posedge clk);
        if (bursts_done != done_before) begin
          done_before = bursts_done;
          progress    = cycle;
        end
      end
      if (errors == 0 && bursts_done < total && cycle - progress >= stall_limit)
        fail($sformatf("stall watchdog: no burst completed in %0d cycles, %0d of %0d done, %0d home requests open",
                       stall_limit, bursts_done, total, home_outstanding));
    end
    repeat (50) @(posedge clk);

    // Forwards that follow the home's copy of a read may still be on their way
    for (int unsigned idle = 0; idle < dup_late_max + 100 && late_txn.size() != 0; idle++) begin
      @(posedge clk);
    end

    if (cycle >= watchdog) fail($sformatf("watchdog: %0d of %0d bursts done, %0d home requests open", bursts_done, total, home_outstanding));
    foreach (expect_writes[k]) begin
      if (!expect_writes[k].matched) fail($sformatf("line write to %h of seq %0d never arrived", expect_writes[k].line, expect_writes[k].seq));
    end
    foreach (expect_reads[line]) begin
      int unsigned seen;
      seen = seen_reads.exists(line) ? seen_reads[line] : 0;
      if (seen != expect_reads[line]) fail($sformatf("line %h got %0d ReadOnce, expected %0d", line, seen, expect_reads[line]));
    end
    foreach (seen_reads[line]) begin
      if (!expect_reads.exists(line)) fail($sformatf("ReadOnce to line %h that no burst reads", line));
    end
    // Writes with one ID: each burst's lines start after every Comp of the previous one
    begin
      longint unsigned last_comp[logic [5:0]];
      int unsigned seqs[$];
      foreach (bursts[seq]) seqs.push_back(seq);
      seqs.sort();
      foreach (seqs[n]) begin
        longint unsigned first_req;
        longint unsigned final_comp;
        burst_t b;
        b = bursts[seqs[n]];
        first_req = Forever;
        final_comp = 0;
        foreach (expect_writes[k]) begin
          if (expect_writes[k].seq == b.seq && expect_writes[k].matched && expect_writes[k].req_time != 0) begin
            if (expect_writes[k].req_time < first_req) first_req = expect_writes[k].req_time;
            if (expect_writes[k].comp_time > final_comp) final_comp = expect_writes[k].comp_time;
          end
        end
        if (first_req != Forever) begin
          if (last_comp.exists(b.id) && first_req <= last_comp[b.id])
            fail($sformatf("write seq %0d on ID %0d started before the previous burst completed", b.seq, b.id));
          last_comp[b.id] = final_comp;
        end
      end
    end
    foreach (nodata_errors[line]) begin
      if (nodata_errors[line] != 0) fail($sformatf("error completion for line %h matched no burst", line));
    end
    if (home_outstanding != 0) fail($sformatf("%0d home requests still open", home_outstanding));
    if (u_dut.u_wr.free_q != '1) fail("write slots not all free at the end");

    $display("bursts %0d, R beats %0d, line writes %0d (full %0d, partial %0d), ReadOnce %0d, SLVERR beats %0d, SLVERR B %0d, errors without data %0d, cycles %0d",
             bursts_done, beats_checked, lines_checked, full_writes, partial_writes, kinds_seen[0],
             slverr_beats, slverr_bs, nodata_taken, cycle);
    $display("FIXED line writes %0d, of which %0d with a later beat of the burst waiting",
             fixed_checked, fixed_waiting);
    if (fixed_waiting < min_fixed_waiting)
      fail($sformatf("only %0d FIXED line writes had a later beat waiting, %0d needed",
                     fixed_waiting, min_fixed_waiting));
    $display("B %0d and R bursts %0d that passed an older ID 0 burst", b_overtakes, r_overtakes);
    if (b_overtakes < min_b_overtakes || r_overtakes < min_r_overtakes)
      fail($sformatf("%0d B and %0d R bursts passed a stalled ID, %0d and %0d needed", b_overtakes,
                     r_overtakes, min_b_overtakes, min_r_overtakes));
    if (slow_slice_lat != 0) begin
      $display("slow slice %0d: %0d rounds, %0d bursts ended before their round's slow burst",
               slow_slice, rounds_done, round_passes);
      if (rounds_done != total / id_count || round_passes != rounds_done * (id_count - 1))
        fail($sformatf("%0d of %0d rounds and %0d of %0d other bursts done", rounds_done,
                       total / id_count, round_passes, total / id_count * (id_count - 1)));
    end
    $display("longest run of R beats in consecutive cycles %0d", r_streak_max);
    $display("reads with two CompData: forward first %0d, home first %0d, forward after its slot was reissued %0d, slot kept %0d",
             dup_fwd_first, dup_home_first, dup_reuse, dup_holds);
    if (dup_pct != 0 && (dup_fwd_first == 0 || dup_home_first == 0 || dup_reuse < min_dup_reuse ||
                         dup_holds < min_dup_holds))
      fail($sformatf("two-CompData reads: %0d forward first, %0d home first, %0d reissued, %0d kept, %0d and %0d needed",
                     dup_fwd_first, dup_home_first, dup_reuse, dup_holds, min_dup_reuse,
                     min_dup_holds));
    if (late_txn.size() != 0) fail($sformatf("%0d forwards never sent", late_txn.size()));
    if (r_streak_max < min_r_streak)
      fail($sformatf("longest run of R beats %0d, under %0d", r_streak_max, min_r_streak));
    if (bursts_done != total) fail("not every burst completed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
