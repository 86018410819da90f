// =============================================================================
// tb_datmem_mem.sv : crw_mem bench with requester and scoreboard
// =============================================================================

module tb_datmem_mem
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run_i,
    output logic done_o
);

  localparam int unsigned Slots = Cfg.MemRd;
  localparam int unsigned Entries = Cfg.MemWr;
  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int unsigned MaxLines = 256;
  localparam int unsigned DrainMax = 20000;
  localparam logic [7:0] SyndSlotTable = 8'h48;
  localparam logic [7:0] SyndLost = 8'h80;

  // Cycles from an error at the unit's output to its counter, and the limit
  // from its detection to the counter
  localparam int unsigned CountDelay = 3;
  localparam int unsigned LatencyLimit = 32;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned                  rd_pct = 40;
  int unsigned                  wr_pct = 20;
  int unsigned                  rsv_max = 4;
  int unsigned                  lines = 64;
  int unsigned                  fill_ready_pct = 80;
  int unsigned                  poison_pct = 10;
  int unsigned                  free_delay = 4;
  longint unsigned              cycles = 6000;
  int unsigned                  min_reads = 100;
  int unsigned                  min_writes = 0;
  int unsigned                  min_raw = 0;
  int unsigned                  min_waw = 0;
  int unsigned                  min_rd_err = 0;
  int unsigned                  min_wr_err = 0;
  int unsigned                  min_reorders = 10;
  int unsigned                  rbuf_now_pct = 0;
  int unsigned                  min_rbuf_now = 0;
  int unsigned                  min_direct = 0;
  bit                           expect_full = 0;
  int unsigned                  table_bits = 0;
  int unsigned                  table_slot = 5;
  int unsigned                  table_hold = 8;
  bit                           table_storm = 0;
  int unsigned                  min_table_lost = 0;
  int unsigned                  room_pct = 100;
  int unsigned                  room_stall_pct = 0;
  int unsigned                  room_stall_len = 0;
  int unsigned                  min_withdrawn = 0;
  int unsigned                  min_withdrawn_direct = 0;
  int unsigned                  min_room_bypass = 0;

  // ===========================================================================
  // Device under test and memory model
  // ===========================================================================

  logic                         rd_valid;
  logic                         rd_ready;
  addr_t                        rd_addr;
  dbid_t                        rd_trk;
  logic            [       4:0] rd_slot;
  logic                         fill_valid;
  logic                         fill_ready;
  logic            [       4:0] fill_slot;
  dbid_t                        fill_trk;
  logic                         fill_poison;
  logic                         fill_direct;
  line_t                        fill_line;
  logic            [NumTrk-1:0] fill_room;
  logic                         rbuf_rd_valid;
  logic            [       4:0] rbuf_rd_slot;
  logic                         rbuf_now_roll;
  logic                         rbuf_now;
  logic                         rbuf_rd_valid_in;
  logic            [       4:0] rbuf_rd_slot_in;
  logic                         rbuf_rd_valid_out;
  line_t                        rbuf_rd_data;
  logic            [       1:0] rbuf_rd_poison;
  logic                         rbuf_free;
  logic            [       4:0] rbuf_free_slot;
  logic            [       4:0] wr_avail;
  logic                         wr_rsv;
  logic                         wr_valid;
  addr_t                        wr_addr;
  line_t                        wr_data;
  logic                         wr_poison;
  axi_req_t                     axi_req;
  axi_rsp_t                     axi_rsp;
  logic                         err_valid;
  err_evt_t                     err;
  err_lost_t                    err_lost;

  crw_mem #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_addr_i       (rd_addr),
      .rd_trk_i        (rd_trk),
      .rd_slot_o       (rd_slot),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready),
      .fill_slot_o     (fill_slot),
      .fill_trk_o      (fill_trk),
      .fill_poison_o   (fill_poison),
      .fill_direct_o   (fill_direct),
      .fill_line_o     (fill_line),
      .fill_room_i     (fill_room),
      .rbuf_rd_valid_i (rbuf_rd_valid_in),
      .rbuf_rd_slot_i  (rbuf_rd_slot_in),
      .rbuf_rd_valid_o (rbuf_rd_valid_out),
      .rbuf_rd_data_o  (rbuf_rd_data),
      .rbuf_rd_poison_o(rbuf_rd_poison),
      .rbuf_free_i     (rbuf_free),
      .rbuf_free_slot_i(rbuf_free_slot),
      .wr_avail_o      (wr_avail),
      .wr_rsv_i        (wr_rsv),
      .wr_valid_i      (wr_valid),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .wr_poison_i     (wr_poison),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .err_lost_o      (err_lost)
  );

  tb_datmem_axi #(
      .MaxReads (Slots),
      .MaxWrites(Entries)
  ) u_axi (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(axi_req),
      .rsp_o(axi_rsp)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct packed {
    logic [4:0]      slot;
    longint unsigned due;
  } action_t;

  line_addr_t            pool              [   MaxLines];
  line_t                 ref_data          [line_addr_t];
  logic                  ref_poison        [line_addr_t];
  int                    rd_pending        [line_addr_t];
  int                    wr_inflight       [line_addr_t];
  line_addr_t            aw_line           [    Entries];

  bit                    slot_busy         [      Slots];
  bit                    slot_filled       [      Slots];
  line_addr_t            slot_line         [      Slots];
  dbid_t                 slot_trk          [      Slots];
  line_t                 slot_data         [      Slots];
  logic                  slot_poison       [      Slots];
  logic                  slot_error        [      Slots];
  bit                    slot_table        [      Slots];

  line_addr_t            cur_line;
  line_t                 cur_data;
  logic                  cur_poison;

  action_t               rbuf_reads        [          $];
  action_t               rbuf_checks       [          $];
  action_t               frees             [          $];

  longint unsigned       now;
  int unsigned           rsv_held;
  int unsigned           busy_slots;
  bit                    stopping;
  bit                    saw_full;
  int unsigned           reads_done;
  int unsigned           writes_done;
  int unsigned           raw_hazards;
  int unsigned           waw_hazards;
  int unsigned           events_seen;
  int unsigned           now_reads;
  int unsigned           line_fills;
  int unsigned           errors = 0;

  // Slot table flips planted in one slot's row while AR is stalled
  string                 bench_path;
  bit                    planted;
  line_addr_t            table_line;
  longint unsigned       table_release;
  int unsigned           table_reads;
  int unsigned           table_ars;
  int unsigned           table_fills;
  int unsigned           table_events;
  int unsigned           table_lost;
  longint unsigned       table_detect      [          $];
  longint unsigned       table_latency_max;
  int unsigned           table_late;

  // Lines read in a storm, whose events can reach the lane after their slot
  // was taken again
  bit                    storm_lines       [line_addr_t];

  // Fill room of each tracker, and the offers that lost it before their take
  longint unsigned       room_stall_until  [     NumTrk];
  bit                    slot_arrived      [      Slots];
  int unsigned           slot_withdrawn    [      Slots];
  bit                    offer_held;
  logic            [4:0] offer_slot;
  dbid_t                 offer_trk;
  logic                  offer_direct;
  int unsigned           withdrawn;
  int unsigned           withdrawn_direct;
  int unsigned           reoffered;
  int unsigned           room_bypass;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED: mem: %s", message);
    $error("%s", message);
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Flips in the low bits of the line address, bits 0 and 1 of the row
  task automatic plant_table(int unsigned slot);
    if (!axi_req.ar_valid || axi_rsp.ar_ready) begin
      fail($sformatf("slot %0d accepted while AR is not stalled", slot));
    end
    crw_ram_fault_pkg::plant("buf", -1, {bench_path, ".u_dut.u_rd.u_tab.u_slot_line."}, slot, 0, 1,
                             table_bits);
    planted       = 1;
    table_line    = cur_line;
    table_release = now + table_hold;
  endtask

  // A single flip is corrected and logged with the line on every lookup. A
  // double flip poisons the line and is logged once, without address.
  task automatic check_table_event();
    table_events++;
    if (table_storm) begin
      bit known_line;
      known_line = err.addr_valid && storm_lines.exists(err.addr[AddrWidth-1:LineOffWidth]);
      if (err.src != ErrSrcMem || err.sev != SevCorrected || !err.addr_valid || !known_line) begin
        fail($sformatf(
             "slot table event src %0d sev %0d addr_valid %0d addr %h of no slot",
             err.src,
             err.sev,
             err.addr_valid,
             err.addr
             ));
      end
    end else if (!planted || err.src != ErrSrcMem) begin
      fail($sformatf("slot table event src %0d with no flip planted", err.src));
    end else if (table_bits == 1) begin
      if (err.sev != SevCorrected || !err.addr_valid ||
          err.addr != {table_line, LineOffWidth'(0)} || err.set != llc_set_of(
              err.addr
          )) begin
        fail($sformatf(
             "slot table event sev %0d addr_valid %0d addr %h, expected line %h",
             err.sev,
             err.addr_valid,
             err.addr,
             table_line
             ));
      end
    end else if (err.sev != SevContained || err.addr_valid) begin
      fail($sformatf(
           "slot table event sev %0d addr_valid %0d, expected sev 1 without address",
           err.sev,
           err.addr_valid
           ));
    end
  endtask

  // Slot table errors leave in the order of their detection, as events or
  // as counts past the queue
  task automatic table_out(int unsigned count);
    repeat (count) begin
      longint unsigned latency;
      if (table_detect.size() == 0) begin
        fail("slot table error out before its detection");
        return;
      end
      latency = now - table_detect.pop_front() + CountDelay;
      if (latency > table_latency_max) table_latency_max = latency;
      if (latency > LatencyLimit) begin
        table_late++;
        if (table_late <= 5) begin
          fail($sformatf(
               "slot table error reached its counter %0d cycles after its detection", latency));
        end
      end
    end
  endtask

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < LineWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  // A block with declarations adds a scope to %m, so the path is taken here
  initial bench_path = $sformatf("%m");

  initial begin
    int unsigned value;
    longint unsigned long_value;
    if ($value$plusargs("rd_pct=%d", value)) rd_pct = value;
    if ($value$plusargs("wr_pct=%d", value)) wr_pct = value;
    if ($value$plusargs("rsv_max=%d", value)) rsv_max = value;
    if ($value$plusargs("lines=%d", value)) lines = (value > MaxLines) ? MaxLines : value;
    if ($value$plusargs("fill_ready_pct=%d", value)) fill_ready_pct = value;
    if ($value$plusargs("poison_pct=%d", value)) poison_pct = value;
    if ($value$plusargs("free_delay=%d", value)) free_delay = value;
    if ($value$plusargs("cycles=%d", long_value)) cycles = long_value;
    if ($value$plusargs("min_reads=%d", value)) min_reads = value;
    if ($value$plusargs("min_writes=%d", value)) min_writes = value;
    if ($value$plusargs("min_raw=%d", value)) min_raw = value;
    if ($value$plusargs("min_waw=%d", value)) min_waw = value;
    if ($value$plusargs("min_rd_err=%d", value)) min_rd_err = value;
    if ($value$plusargs("min_wr_err=%d", value)) min_wr_err = value;
    if ($value$plusargs("min_reorders=%d", value)) min_reorders = value;
    if ($value$plusargs("rbuf_now_pct=%d", value)) rbuf_now_pct = value;
    if ($value$plusargs("min_rbuf_now=%d", value)) min_rbuf_now = value;
    if ($value$plusargs("min_direct=%d", value)) min_direct = value;
    if ($test$plusargs("expect_full")) expect_full = 1;
    if ($value$plusargs("table_bits=%d", value)) table_bits = value;
    if ($value$plusargs("table_slot=%d", value)) table_slot = value;
    if ($value$plusargs("table_hold=%d", value)) table_hold = value;
    if ($test$plusargs("table_storm")) table_storm = 1;
    if ($value$plusargs("min_table_lost=%d", value)) min_table_lost = value;
    if ($value$plusargs("room_pct=%d", value)) room_pct = value;
    if ($value$plusargs("room_stall_pct=%d", value)) room_stall_pct = value;
    if ($value$plusargs("room_stall_len=%d", value)) room_stall_len = value;
    if ($value$plusargs("min_withdrawn=%d", value)) min_withdrawn = value;
    if ($value$plusargs("min_withdrawn_direct=%d", value)) min_withdrawn_direct = value;
    if ($value$plusargs("min_room_bypass=%d", value)) min_room_bypass = value;
    if ($value$plusargs("mem_latency=%d", value)) u_axi.latency = value;
    if ($value$plusargs("mem_jitter=%d", value)) u_axi.jitter = value;
    if ($value$plusargs("mem_ready_pct=%d", value)) begin
      u_axi.ar_ready_pct = value;
      u_axi.aw_ready_pct = value;
      u_axi.w_ready_pct  = value;
    end
    if ($value$plusargs("mem_rd_err=%d", value)) u_axi.rd_err_pct = value;
    if ($value$plusargs("mem_wr_err=%d", value)) u_axi.wr_err_pct = value;
    if ($value$plusargs("mem_interleave=%d", value)) u_axi.interleave = value[0];
    if ($test$plusargs("mem_first_beats")) u_axi.first_beats = 1;
    if ($value$plusargs("mem_stall_pct=%d", value)) u_axi.stall_pct = value;
    if ($value$plusargs("mem_stall_len=%d", value)) u_axi.stall_len = value;

    // Pool lines get known contents in memory and in the reference
    for (int i = 0; i < MaxLines; i++) begin
      pool[i] = {$urandom(), $urandom()};
      if (i < int'(lines)) begin
        ref_data[pool[i]]         = random_line();
        ref_poison[pool[i]]       = 1'b0;
        rd_pending[pool[i]]       = 0;
        wr_inflight[pool[i]]      = 0;
        u_axi.mem_data[pool[i]]   = ref_data[pool[i]];
        u_axi.mem_poison[pool[i]] = 2'b00;
      end
    end
  end

  // ===========================================================================
  // Requester and scoreboard
  // ===========================================================================

  // A fill may read its line in the cycle it is taken, as the slice pipe does,
  // when no queued read holds the port
  assign rbuf_now         = rbuf_now_roll && fill_valid && fill_ready && !rbuf_rd_valid;
  assign rbuf_rd_valid_in = rbuf_rd_valid || rbuf_now;
  assign rbuf_rd_slot_in  = rbuf_now ? fill_slot : rbuf_rd_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid       <= 1'b0;
      rd_addr        <= '0;
      rd_trk         <= '0;
      fill_ready     <= 1'b0;
      rbuf_rd_valid  <= 1'b0;
      rbuf_rd_slot   <= '0;
      rbuf_now_roll  <= 1'b0;
      rbuf_free      <= 1'b0;
      rbuf_free_slot <= '0;
      wr_rsv         <= 1'b0;
      wr_valid       <= 1'b0;
      wr_addr        <= '0;
      wr_data        <= '0;
      wr_poison      <= 1'b0;
      done_o         <= 1'b0;
      fill_room      <= '1;
      offer_held       = 0;
      withdrawn        = 0;
      withdrawn_direct = 0;
      reoffered        = 0;
      room_bypass      = 0;
      for (int trk = 0; trk < NumTrk; trk++) room_stall_until[trk] = 0;
      now               = 0;
      rsv_held          = 0;
      busy_slots        = 0;
      stopping          = 0;
      saw_full          = 0;
      reads_done        = 0;
      writes_done       = 0;
      raw_hazards       = 0;
      waw_hazards       = 0;
      events_seen       = 0;
      now_reads         = 0;
      line_fills        = 0;
      planted           = 0;
      table_reads       = 0;
      table_ars         = 0;
      table_fills       = 0;
      table_events      = 0;
      table_lost        = 0;
      table_late        = 0;
      table_latency_max = 0;
      table_detect.delete();
      u_axi.ar_hold = (table_bits != 0);
      for (int slot = 0; slot < Slots; slot++) begin
        slot_busy[slot] = 0;
        slot_filled[slot] = 0;
        slot_table[slot] = 0;
        slot_arrived[slot] = 0;
        slot_withdrawn[slot] = 0;
      end
      rbuf_reads.delete();
      rbuf_checks.delete();
      frees.delete();

      // Writes without a response are lost, so the reference takes memory back
      for (int i = 0; i < int'(lines); i++) begin
        if (u_axi.mem_data.exists(pool[i])) begin
          ref_data[pool[i]]   = u_axi.mem_data[pool[i]];
          ref_poison[pool[i]] = u_axi.mem_poison[pool[i]][0];
        end
        rd_pending[pool[i]]  = 0;
        wr_inflight[pool[i]] = 0;
      end
    end else if (run_i && !done_o) begin
      bit rd_taken;
      now++;

      // Slot availability seen by the pipe
      if (rd_ready != (busy_slots < Slots)) begin
        fail($sformatf("rd_ready %0d with %0d slots busy", rd_ready, busy_slots));
      end
      if (busy_slots == Slots) saw_full = 1;

      // Flip requests are served at the falling edge after the plant
      if (planted && (now == table_release - table_hold + 1) &&
          (crw_ram_fault_pkg::pending() != 0)) begin
        fail($sformatf("slot table flips reached no RAM model under %s", bench_path));
      end

      // Read buffer reads of a flipped row, each a lookup of the table
      if (rbuf_rd_valid_in && int'(rbuf_rd_slot_in) < Slots && slot_table[rbuf_rd_slot_in]) begin
        table_reads++;
      end

      // Slot table errors detected in the cycle
      if (table_storm && u_dut.u_rd.u_tab.tab_err_push) table_detect.push_back(now);

      // Read accepted
      rd_taken = rd_valid && rd_ready;
      if (rd_taken) begin
        if (int'(rd_slot) >= Slots || slot_busy[rd_slot]) begin
          fail($sformatf("read given slot %0d which is not free", rd_slot));
        end else begin
          slot_busy[rd_slot]   = 1;
          slot_filled[rd_slot] = 0;
          slot_line[rd_slot]   = cur_line;
          slot_trk[rd_slot]    = rd_trk;
          slot_data[rd_slot]   = cur_data;
          slot_poison[rd_slot] = cur_poison;
          slot_table[rd_slot]  = 0;
          slot_arrived[rd_slot]   = 0;
          slot_withdrawn[rd_slot] = 0;
          busy_slots++;
          // Every slot row of a storm gets a single flip, so that every
          // lookup reports an error
          if (table_storm) begin
            storm_lines[cur_line] = 1;
            crw_ram_fault_pkg::plant("buf", -1, {bench_path, ".u_dut.u_rd.u_tab.u_slot_line."},
                                     int'(rd_slot), 0);
          end
          if (table_bits != 0 && !planted && int'(rd_slot) == int'(table_slot)) begin
            plant_table(rd_slot);
            slot_table[rd_slot] = 1;
          end
        end
      end

      // Fill room. An offer is made only for a tracker with room, and a held
      // offer goes away only at its take or when its tracker loses its room.
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last && int'(axi_rsp.r.id) < Slots) begin
        slot_arrived[axi_rsp.r.id] = 1;
      end
      if (fill_valid && !fill_room[fill_trk]) begin
        fail($sformatf(
             "fill of slot %0d offered for tracker %0d, which has no room", fill_slot, fill_trk));
      end
      if (offer_held && !(fill_valid && fill_slot == offer_slot)) begin
        if (fill_room[offer_trk]) begin
          fail($sformatf(
               "offer of slot %0d withdrawn while tracker %0d has room", offer_slot, offer_trk));
        end
        slot_withdrawn[offer_slot]++;
        withdrawn++;
        if (offer_direct) withdrawn_direct++;
      end
      offer_held   = fill_valid && !fill_ready;
      offer_slot   = fill_slot;
      offer_trk    = fill_trk;
      offer_direct = fill_direct;

      // Fill notification
      if (fill_valid && fill_ready) begin
        if (int'(fill_slot) < Slots) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (slot != int'(fill_slot) && slot_busy[slot] && !slot_filled[slot] &&
                slot_arrived[slot] && !fill_room[slot_trk[slot]]) begin
              room_bypass++;
              break;
            end
          end
          if (slot_withdrawn[fill_slot] != 0) begin
            reoffered += slot_withdrawn[fill_slot];
            if (fill_direct) begin
              fail($sformatf("withdrawn fill of slot %0d offered again with its line", fill_slot));
            end
          end
          slot_arrived[fill_slot]   = 0;
          slot_withdrawn[fill_slot] = 0;
        end
        if (int'(fill_slot) >= Slots || !slot_busy[fill_slot] || slot_filled[fill_slot]) begin
          fail($sformatf("fill for slot %0d which waits for no fill", fill_slot));
        end else begin
          slot_filled[fill_slot] = 1;
          slot_error[fill_slot]  = u_axi.rd_resp_lo[fill_slot][1] || u_axi.rd_resp_hi[fill_slot][1];
          if (slot_table[fill_slot]) table_fills++;

          // A double flip in the row loses the line, which is then read from elsewhere
          if (slot_table[fill_slot] && table_bits >= 2) slot_error[fill_slot] = 1;
          if (fill_trk != slot_trk[fill_slot]) begin
            fail($sformatf(
                 "fill slot %0d trk %0d, expected %0d", fill_slot, fill_trk, slot_trk[fill_slot]));
          end
          if (fill_poison != (slot_poison[fill_slot] || slot_error[fill_slot])) begin
            fail($sformatf(
                 "fill slot %0d poison %0d, expected %0d",
                 fill_slot,
                 fill_poison,
                 slot_poison[fill_slot] || slot_error[fill_slot]
                 ));
          end
          if (fill_direct && !slot_error[fill_slot] && fill_line != slot_data[fill_slot]) begin
            fail($sformatf(
                 "slot %0d line %h offered with wrong data", fill_slot, slot_line[fill_slot]));
          end
          if (fill_direct) line_fills++;
          rd_pending[slot_line[fill_slot]]--;
          if (rbuf_now) begin
            rbuf_checks.push_back('{slot: fill_slot, due: now + 2});
            now_reads++;
          end else begin
            rbuf_reads.push_back('{slot: fill_slot, due: now + $urandom_range(3)});
          end
        end
      end

      // Read buffer data
      if (rbuf_rd_valid_out) begin
        action_t check;
        logic    line_poison;
        if (rbuf_checks.size() == 0 || rbuf_checks[0].due != now) begin
          fail("read buffer data without a read two cycles earlier");
        end else begin
          check       = rbuf_checks.pop_front();
          line_poison = slot_poison[check.slot] || slot_error[check.slot];
          if (rbuf_rd_poison != {2{line_poison}}) begin
            fail($sformatf(
                 "slot %0d poison %b, expected %b", check.slot, rbuf_rd_poison, {2{line_poison}}));
          end
          if (!slot_error[check.slot] && rbuf_rd_data != slot_data[check.slot]) begin
            fail($sformatf("slot %0d line %h data mismatch", check.slot, slot_line[check.slot]));
          end
          reads_done++;
          frees.push_back('{slot: check.slot, due: now + $urandom_range(free_delay)});
        end
      end else if (rbuf_checks.size() != 0 && rbuf_checks[0].due == now) begin
        fail("read buffer data missing two cycles after its read");
        void'(rbuf_checks.pop_front());
      end

      // Release seen by the device
      if (rbuf_free) begin
        slot_busy[rbuf_free_slot] = 0;
        busy_slots--;
      end

      // AR of the slot with the flipped row, which a single flip leaves on its line
      if (axi_req.ar_valid && axi_rsp.ar_ready && int'(axi_req.ar.id) < Slots &&
          slot_table[axi_req.ar.id]) begin
        table_ars++;
        if (table_bits == 1 && axi_req.ar.addr[AddrWidth-1:LineOffWidth] != table_line) begin
          fail($sformatf(
               "slot %0d AR to %h, expected line %h",
               axi_req.ar.id,
               axi_req.ar.addr[AddrWidth-1:LineOffWidth],
               table_line
               ));
        end
      end

      // Write monitor on the bus
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_line[int'(axi_req.aw.id)%Entries] = axi_req.aw.addr[AddrWidth-1:LineOffWidth];
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        wr_inflight[aw_line[int'(axi_rsp.b.id)%Entries]]--;
      end

      // Error events
      if (err_valid) begin
        logic [49:0] key;
        events_seen++;
        key = {err.sev, err.addr};
        if (err.syndrome == SyndSlotTable) begin
          check_table_event();
          if (table_storm) table_out(1);
        end else if (err.syndrome == SyndLost) begin
          fail($sformatf("lost-error event on the lane, src %0d sev %0d", err.src, err.sev));
        end else begin
          if (err.src != ErrSrcMem || !err.addr_valid || err.set != llc_set_of(err.addr)) begin
            fail($sformatf("malformed event src %0d addr_valid %0d", err.src, err.addr_valid));
          end
          if (!u_axi.exp_events.exists(key) || u_axi.exp_events[key] == 0) begin
            fail($sformatf("unexpected event sev %0d addr %h", err.sev, err.addr));
          end else begin
            u_axi.exp_events[key]--;
          end
        end
      end

      // Slot table errors that found the queue full, single flips of a storm only
      if (err_lost.ce != '0 || err_lost.ue != '0) begin
        table_lost += int'(err_lost.ce) + int'(err_lost.ue);
        if (!table_storm || err_lost.ce != 1 || err_lost.ue != 0 || err_lost.contained ||
            err_lost.uncontained) begin
          fail($sformatf(
               "errors past the queue ce %0d ue %0d contained %0d uncontained %0d",
               err_lost.ce,
               err_lost.ue,
               err_lost.contained,
               err_lost.uncontained
               ));
        end
        if (table_storm) table_out(int'(err_lost.ce) + int'(err_lost.ue));
      end

      // -----------------------------------------------------------------------
      // Inputs of the next cycle
      // -----------------------------------------------------------------------

      stopping = (now >= cycles);

      // AR stays stalled until some cycles after the flips are planted
      u_axi.ar_hold = (table_bits != 0) && (!planted || now < table_release);

      // Reservation, ignoring releases that the pipe cannot see yet
      if (wr_rsv) rsv_held++;
      wr_rsv <= !stopping && (rsv_held < rsv_max) && (int'(wr_avail) - int'(wr_rsv) > 0) && chance(
          50
      );

      // Write with a held reservation, never to a line with a read in flight
      wr_valid <= 1'b0;
      if (rsv_held > 0 && chance(wr_pct)) begin
        line_addr_t line;
        line = pool[$urandom_range(lines-1)];
        if (rd_pending[line] == 0) begin
          line_t data;
          logic  poison;
          data   = random_line();
          poison = chance(poison_pct);
          if (wr_inflight[line] != 0) waw_hazards++;
          wr_inflight[line]++;
          ref_data[line]   = data;
          ref_poison[line] = poison;
          rsv_held--;
          writes_done++;
          wr_valid  <= 1'b1;
          wr_addr   <= {line, LineOffWidth'(0)};
          wr_data   <= data;
          wr_poison <= poison;
        end
      end

      // Read; a write of this cycle to the same line is older
      if (rd_taken || !rd_valid) begin
        rd_valid <= 1'b0;
        if (!stopping && chance(rd_pct)) begin
          cur_line   = pool[$urandom_range(lines-1)];
          cur_data   = ref_data[cur_line];
          cur_poison = ref_poison[cur_line];
          if (wr_inflight[cur_line] != 0) raw_hazards++;
          rd_pending[cur_line]++;
          rd_valid <= 1'b1;
          rd_addr  <= {cur_line, LineOffWidth'(0)};
          rd_trk   <= dbid_t'($urandom_range(NumTrk - 1));
        end
      end

      fill_ready <= chance(fill_ready_pct);
      for (int trk = 0; trk < NumTrk; trk++) begin
        if (room_stall_until[trk] <= now && chance(room_stall_pct)) begin
          room_stall_until[trk] = now + room_stall_len;
        end
        fill_room[trk] <= (room_stall_until[trk] <= now) && chance(room_pct);
      end
      rbuf_now_roll <= chance(rbuf_now_pct);

      rbuf_rd_valid <= 1'b0;
      if (rbuf_reads.size() != 0 && rbuf_reads[0].due <= now) begin
        action_t action;
        action = rbuf_reads.pop_front();
        rbuf_rd_valid <= 1'b1;
        rbuf_rd_slot  <= action.slot;
        rbuf_checks.push_back('{slot: action.slot, due: now + 3});
      end

      rbuf_free <= 1'b0;
      if (frees.size() != 0 && frees[0].due <= now) begin
        action_t action;
        action = frees.pop_front();
        rbuf_free      <= 1'b1;
        rbuf_free_slot <= action.slot;
      end

      // -----------------------------------------------------------------------
      // Drain and final checks
      // -----------------------------------------------------------------------

      if (stopping && !rd_valid && !wr_rsv && rsv_held == 0 && busy_slots == 0 &&
          !rbuf_free && u_axi.reads.size() == 0 && u_axi.writes.size() == 0 &&
          u_axi.aw_order.size() == 0 && !axi_rsp.b_valid && !err_valid && err_lost == '0 &&
          wr_avail == 5'(Entries)) begin
        int unsigned missing;
        missing = 0;
        foreach (u_axi.exp_events[key]) missing += u_axi.exp_events[key];
        if (missing != 0) fail($sformatf("%0d error events never reported", missing));
        if (reads_done < min_reads) fail($sformatf("only %0d reads checked", reads_done));
        if (writes_done < min_writes) fail($sformatf("only %0d writes", writes_done));
        if (raw_hazards < min_raw) fail($sformatf("only %0d reads behind writes", raw_hazards));
        if (waw_hazards < min_waw) fail($sformatf("only %0d writes behind writes", waw_hazards));
        if (u_axi.rd_errors_sent < min_rd_err) fail("too few read errors injected");
        if (u_axi.wr_errors_sent < min_wr_err) fail("too few write errors injected");
        if (u_axi.reorders < min_reorders) fail("too few reordered responses");
        if (now_reads < min_rbuf_now) fail($sformatf("only %0d same-cycle fill reads", now_reads));
        if (line_fills < min_direct)
          fail($sformatf("only %0d fills offered with their line", line_fills));
        if (withdrawn < min_withdrawn || withdrawn_direct < min_withdrawn_direct) begin
          fail($sformatf(
               "only %0d offers withdrawn, %0d of them with their line", withdrawn, withdrawn_direct
               ));
        end
        if (reoffered != withdrawn) begin
          fail($sformatf("%0d withdrawn fills taken later, %0d withdrawn", reoffered, withdrawn));
        end
        if (room_bypass < min_room_bypass) begin
          fail($sformatf("only %0d fills taken past a filled slot without room", room_bypass));
        end
        if (room_pct != 100 || room_stall_pct != 0) begin
          $display(
              "mem: %0d offers withdrawn, %0d with their line, %0d fills past a slot without room",
              withdrawn, withdrawn_direct, room_bypass);
        end
        if (expect_full && (u_axi.rd_out_max != Slots || !saw_full)) begin
          fail($sformatf("at most %0d reads in flight", u_axi.rd_out_max));
        end
        if (u_axi.errors != 0) fail("memory model saw protocol errors");
        if (table_bits != 0) begin
          int unsigned expected;
          expected = (table_bits == 1) ? 1 + table_reads : 1;
          if (!planted) fail("slot table flips never planted");
          if (table_ars != 1 || table_fills != 1 || table_reads == 0) begin
            fail($sformatf(
                 "flipped slot saw %0d AR, %0d fills and %0d buffer reads",
                 table_ars,
                 table_fills,
                 table_reads
                 ));
          end
          if (table_events != expected) begin
            fail($sformatf("%0d slot table events, expected %0d", table_events, expected));
          end
        end
        // Each read of a flipped table row is one lookup error, which leaves
        // as its own event or is counted past the queue
        if (table_storm) begin
          int unsigned lookups;
          lookups = crw_ram_fault_pkg::rereads_of("buf", -1);
          if (table_events + table_lost != lookups) begin
            fail($sformatf(
                 "%0d slot table events and %0d errors past the queue for %0d lookups of flipped rows",
                 table_events,
                 table_lost,
                 lookups
                 ));
          end
          if (table_lost < min_table_lost) begin
            fail($sformatf("only %0d errors counted past the queue", table_lost));
          end
          if (table_events == 0) fail("no slot table error was logged with its address");
          if (table_detect.size() != 0) begin
            fail($sformatf("%0d slot table errors never left the unit", table_detect.size()));
          end
          if (table_late != 0) begin
            fail($sformatf(
                 "%0d slot table errors reached their counters after %0d cycles",
                 table_late,
                 LatencyLimit
                 ));
          end
          $display(
              "mem: %0d slot table events, %0d errors past the queue, %0d lookups of flipped rows, worst latency %0d cycles",
              table_events, table_lost, lookups, table_latency_max);
        end
        $display("mem: %0d reads, %0d writes, %0d raw, %0d waw, %0d events, max %0d/%0d in flight",
                 reads_done, writes_done, raw_hazards, waw_hazards, events_seen, u_axi.rd_out_max,
                 u_axi.wr_out_max);
        done_o <= 1'b1;
      end else if (now > cycles + DrainMax) begin
        fail("did not drain");
        done_o <= 1'b1;
      end
    end
  end

endmodule
