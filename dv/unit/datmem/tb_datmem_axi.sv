// =============================================================================
// tb_datmem_axi.sv : AXI4 memory model with errors and reordering
// =============================================================================

module tb_datmem_axi
  import crw_pkg::*;
#(
    parameter int unsigned MaxReads  = 32,
    parameter int unsigned MaxWrites = 16
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  // ===========================================================================
  // Knobs, set by the bench before reset is released
  // ===========================================================================

  int unsigned     latency = 48;
  int unsigned     jitter = 16;
  int unsigned     ar_ready_pct = 100;
  int unsigned     aw_ready_pct = 100;
  int unsigned     w_ready_pct = 100;
  int unsigned     rd_err_pct = 0;
  int unsigned     wr_err_pct = 0;
  bit              interleave = 1;
  bit              first_beats = 0;
  int unsigned     stall_pct = 0;
  int unsigned     stall_len = 0;
  bit              ar_hold = 0;
  longint unsigned pattern_seed = 64'h5eed_0000_da7a_0001;

  // ===========================================================================
  // Memory and bookkeeping
  // ===========================================================================

  typedef struct packed {
    axi_id_t         id;
    line_addr_t      line;
    line_t           data;
    logic [1:0]      poison;
    axi_resp_e       resp_lo;
    axi_resp_e       resp_hi;
    logic            beat;
    longint unsigned due;
  } rd_burst_t;

  typedef struct packed {
    axi_id_t         id;
    line_addr_t      line;
    line_t           data;
    logic [1:0]      poison;
    longint unsigned due;
  } wr_burst_t;

  line_t                 mem_data       [line_addr_t];
  logic            [1:0] mem_poison     [line_addr_t];
  int unsigned           pending_wr     [line_addr_t];

  rd_burst_t             reads          [          $];
  wr_burst_t             writes         [          $];
  axi_ax_t               aw_order       [          $];
  axi_w_t                w_beats        [          $];

  bit                    rd_busy        [   MaxReads];
  bit                    wr_busy        [  MaxWrites];
  line_addr_t            wr_line_of     [  MaxWrites];

  // Injected read error of the last burst on each ID, for the bench
  axi_resp_e             rd_resp_lo     [   MaxReads];
  axi_resp_e             rd_resp_hi     [   MaxReads];

  longint unsigned       now;
  longint unsigned       stall_until;
  int unsigned           rd_out;
  int unsigned           rd_out_max;
  int unsigned           wr_out;
  int unsigned           wr_out_max;
  int unsigned           rd_bursts;
  int unsigned           wr_bursts;
  int unsigned           rd_errors_sent;
  int unsigned           wr_errors_sent;
  int unsigned           reorders;
  int unsigned           errors = 0;

  axi_req_t              last_req;
  axi_rsp_t              last_rsp;

  // ===========================================================================
  // Expected error events, counted per severity and address
  // ===========================================================================

  int                    exp_events     [logic         [49:0]];

  function automatic logic [49:0] event_key(err_sev_e sev, addr_t addr);
    return {sev, addr};
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned mixed;
    mixed = value + 64'h9E3779B97F4A7C15;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58476D1CE4E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D049BB133111EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Contents of a line that was never written
  function automatic line_t pattern(line_addr_t line);
    line_t value;
    for (int word = 0; word < WordsPerLine; word++) begin
      value[word*WordWidth+:WordWidth] =
          mix64(pattern_seed ^ (longint'(line) << 3) ^ longint'(word));
    end
    return value;
  endfunction

  function automatic line_t read_line(line_addr_t line);
    return mem_data.exists(line) ? mem_data[line] : pattern(line);
  endfunction

  function automatic logic [1:0] read_poison(line_addr_t line);
    return mem_poison.exists(line) ? mem_poison[line] : 2'b00;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic axi_resp_e error_resp();
    return chance(50) ? AxiRespSlvErr : AxiRespDecErr;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED: axi model: %s", message);
    $error("%s", message);
  endtask

  task automatic check_ax(axi_ax_t ax, string channel);
    if (ax.len != 8'd1 || ax.size != 3'd5 || ax.burst != AxiBurstIncr) begin
      fail($sformatf("%s burst len %0d size %0d burst %0d", channel, ax.len, ax.size, ax.burst));
    end
    if (ax.addr[LineOffWidth-1:0] != '0) begin
      fail($sformatf("%s address %h is not line-aligned", channel, ax.addr));
    end
  endtask

  // ===========================================================================
  // Channel process
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    axi_rsp_t next;
    int       pick;
    int       candidates[$];
    if (!rst_n) begin
      rsp_o <= '0;
      reads.delete();
      writes.delete();
      aw_order.delete();
      w_beats.delete();
      pending_wr.delete();
      exp_events.delete();
      for (int id = 0; id < MaxReads; id++) begin
        rd_busy[id]    = 1'b0;
        rd_resp_lo[id] = AxiRespOkay;
        rd_resp_hi[id] = AxiRespOkay;
      end
      for (int id = 0; id < MaxWrites; id++) begin
        wr_busy[id] = 1'b0;
      end
      now            = 0;
      stall_until    = 0;
      rd_out         = 0;
      rd_out_max     = 0;
      wr_out         = 0;
      wr_out_max     = 0;
      rd_bursts      = 0;
      wr_bursts      = 0;
      rd_errors_sent = 0;
      wr_errors_sent = 0;
      reorders       = 0;
      last_req       = '0;
      last_rsp       = '0;
    end else begin
      now++;
      next = rsp_o;

      // Response stalls let R and B pile up and then leave back to back
      if (stall_pct != 0 && now >= stall_until && chance(stall_pct)) begin
        stall_until = now + stall_len;
      end

      // Master stability
      if (last_req.ar_valid && !last_rsp.ar_ready &&
          (!req_i.ar_valid || req_i.ar != last_req.ar)) begin
        fail("AR dropped or changed before ready");
      end
      if (last_req.aw_valid && !last_rsp.aw_ready &&
          (!req_i.aw_valid || req_i.aw != last_req.aw)) begin
        fail("AW dropped or changed before ready");
      end
      if (last_req.w_valid && !last_rsp.w_ready && (!req_i.w_valid || req_i.w != last_req.w)) begin
        fail("W dropped or changed before ready");
      end
      last_req = req_i;
      last_rsp = rsp_o;

      // AR
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        rd_burst_t burst;
        check_ax(req_i.ar, "AR");
        if (int'(req_i.ar.id) >= MaxReads) begin
          fail($sformatf("AR id %0d out of range", req_i.ar.id));
        end else if (rd_busy[req_i.ar.id]) begin
          fail($sformatf("AR id %0d reused while outstanding", req_i.ar.id));
        end else begin
          burst.id   = req_i.ar.id;
          burst.line = req_i.ar.addr[AddrWidth-1:LineOffWidth];
          if (pending_wr.exists(burst.line) && pending_wr[burst.line] != 0) begin
            fail($sformatf("AR to line %h while its write has no response", burst.line));
          end
          burst.data    = read_line(burst.line);
          burst.poison  = read_poison(burst.line);
          burst.resp_lo = AxiRespOkay;
          burst.resp_hi = AxiRespOkay;
          if (chance(rd_err_pct)) begin
            case ($urandom_range(
                2
            ))
              0: burst.resp_lo = error_resp();
              1: burst.resp_hi = error_resp();
              default: begin
                burst.resp_lo = error_resp();
                burst.resp_hi = error_resp();
              end
            endcase
            exp_events[event_key(SevContained, crw_line(burst.line))]++;
            rd_errors_sent++;
          end
          burst.beat = 1'b0;
          burst.due  = now + latency + $urandom_range(jitter);
          rd_resp_lo[burst.id] = burst.resp_lo;
          rd_resp_hi[burst.id] = burst.resp_hi;
          rd_busy[burst.id]    = 1'b1;
          reads.push_back(burst);
          rd_out++;
          rd_bursts++;
          if (rd_out > rd_out_max) rd_out_max = rd_out;
          if (rd_out > MaxReads) fail("more reads outstanding than allowed");
        end
      end

      // R beat taken
      if (rsp_o.r_valid && req_i.r_ready) begin
        int index;
        index = -1;
        foreach (reads[i]) begin
          if (reads[i].id == rsp_o.r.id) index = i;
        end
        if (index < 0) begin
          fail("R beat for an unknown burst");
        end else if (!reads[index].beat) begin
          reads[index].beat = 1'b1;
        end else begin
          rd_busy[reads[index].id] = 1'b0;
          reads.delete(index);
          rd_out--;
        end
        next.r_valid = 1'b0;
      end

      // R beat offered; any due burst may go, which reorders across IDs
      if ((!rsp_o.r_valid || req_i.r_ready) && now >= stall_until) begin
        candidates.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= now) candidates.push_back(i);
        end
        // First beats ahead of second beats, so that bursts finish back to back
        if (interleave && first_beats) begin
          int fresh[$];
          fresh.delete();
          foreach (candidates[i]) begin
            if (!reads[candidates[i]].beat) fresh.push_back(candidates[i]);
          end
          if (fresh.size() != 0) candidates = fresh;
        end
        // Without interleaving a started burst finishes first
        if (!interleave) begin
          foreach (reads[i]) begin
            if (reads[i].beat) begin
              candidates.delete();
              candidates.push_back(i);
              break;
            end
          end
        end
        if (candidates.size() != 0) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
          if (pick != 0) reorders++;
          next.r_valid = 1'b1;
          next.r.id = reads[pick].id;
          next.r.data    = reads[pick].beat ? reads[pick].data[BeatWidth+:BeatWidth] :
              reads[pick].data[0+:BeatWidth];
          next.r.resp = reads[pick].beat ? reads[pick].resp_hi : reads[pick].resp_lo;
          next.r.last = reads[pick].beat;
          next.r.user[0] = reads[pick].beat ? reads[pick].poison[1] : reads[pick].poison[0];
        end
      end

      // AW
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        line_addr_t line;
        check_ax(req_i.aw, "AW");
        line = req_i.aw.addr[AddrWidth-1:LineOffWidth];
        if (int'(req_i.aw.id) >= MaxWrites) begin
          fail($sformatf("AW id %0d out of range", req_i.aw.id));
        end else if (wr_busy[req_i.aw.id]) begin
          fail($sformatf("AW id %0d reused while outstanding", req_i.aw.id));
        end else begin
          if (pending_wr.exists(line) && pending_wr[line] != 0) begin
            fail($sformatf("AW to line %h while an earlier write has no response", line));
          end
          pending_wr[line]++;
          wr_busy[req_i.aw.id]    = 1'b1;
          wr_line_of[req_i.aw.id] = line;
          aw_order.push_back(req_i.aw);
          wr_out++;
          wr_bursts++;
          if (wr_out > wr_out_max) wr_out_max = wr_out;
          if (wr_out > MaxWrites) fail("more writes outstanding than allowed");
        end
      end

      // W
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (req_i.w.strb != '1) fail("W strobes not all set");
        w_beats.push_back(req_i.w);
      end

      // A burst is complete once its AW and both beats have arrived
      while (aw_order.size() != 0 && w_beats.size() >= 2) begin
        wr_burst_t burst;
        if (w_beats[0].last || !w_beats[1].last) fail("W last not on the second beat");
        burst.id     = aw_order[0].id;
        burst.line   = aw_order[0].addr[AddrWidth-1:LineOffWidth];
        burst.data   = {w_beats[1].data, w_beats[0].data};
        burst.poison = {w_beats[1].user[0], w_beats[0].user[0]};
        burst.due    = now + latency + $urandom_range(jitter);
        writes.push_back(burst);
        void'(aw_order.pop_front());
        void'(w_beats.pop_front());
        void'(w_beats.pop_front());
      end

      // B taken; the write lands in memory when its response is accepted
      if (rsp_o.b_valid && req_i.b_ready) begin
        int index;
        index = -1;
        foreach (writes[i]) begin
          if (writes[i].id == rsp_o.b.id) index = i;
        end
        if (index < 0) begin
          fail("B for an unknown burst");
        end else begin
          mem_data[writes[index].line]   = writes[index].data;
          mem_poison[writes[index].line] = writes[index].poison;
          pending_wr[writes[index].line]--;
          wr_busy[writes[index].id] = 1'b0;
          writes.delete(index);
          wr_out--;
        end
        next.b_valid = 1'b0;
      end

      // B offered
      if ((!rsp_o.b_valid || req_i.b_ready) && now >= stall_until) begin
        candidates.delete();
        foreach (writes[i]) begin
          if (writes[i].due <= now) candidates.push_back(i);
        end
        if (candidates.size() != 0) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
          if (pick != 0) reorders++;
          next.b_valid = 1'b1;
          next.b.id    = writes[pick].id;
          next.b.resp  = AxiRespOkay;
          if (chance(wr_err_pct)) begin
            next.b.resp = error_resp();
            exp_events[event_key(SevUncontained, crw_line(writes[pick].line))]++;
            wr_errors_sent++;
          end
        end
      end

      next.ar_ready = !ar_hold && chance(ar_ready_pct);
      next.aw_ready = chance(aw_ready_pct);
      next.w_ready  = chance(w_ready_pct);
      rsp_o <= next;
    end
  end

  function automatic addr_t crw_line(line_addr_t line);
    return {line, LineOffWidth'(0)};
  endfunction

endmodule
