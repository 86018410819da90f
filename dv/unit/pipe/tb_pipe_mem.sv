// =============================================================================
// tb_pipe_mem.sv : Memory master model for the pipeline testbench
// =============================================================================

module tb_pipe_mem
  import crw_pkg::*;
  import tb_pipe_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  int          latency_i,
    input  int          jitter_i,
    input  int          rd_ready_pm_i,
    input  int          err_pm_i,
    input  int          wr_entries_i,
    input  int          wr_latency_i,
    input  int          line_pm_i,
    // reads
    input  logic        rd_valid_i,
    output logic        rd_ready_o,
    input  addr_t       rd_addr_i,
    input  dbid_t       rd_trk_i,
    output logic  [4:0] rd_slot_o,
    output logic        fill_valid_o,
    input  logic        fill_ready_i,
    output logic  [4:0] fill_slot_o,
    output dbid_t       fill_trk_o,
    output logic        fill_poison_o,
    output logic        fill_direct_o,
    output line_t       fill_line_o,
    input  logic        rbuf_rd_valid_i,
    input  logic  [4:0] rbuf_rd_slot_i,
    output logic        rbuf_rd_valid_o,
    output line_t       rbuf_rd_data_o,
    output logic  [1:0] rbuf_rd_poison_o,
    input  logic        rbuf_free_i,
    input  logic  [4:0] rbuf_free_slot_i,
    // writes
    output logic  [4:0] wr_avail_o,
    input  logic        wr_rsv_i,
    input  logic        wr_valid_i,
    input  addr_t       wr_addr_i,
    input  line_t       wr_data_i,
    input  logic        wr_poison_i,
    // statistics
    output int          reads_live_o,
    output int          reads_live_max_o,
    output int          writes_o
);

  localparam int unsigned NumSlots = TbCfg.MemRd;

  typedef struct {
    logic       busy;
    logic       queued;
    logic       delivered;
    line_addr_t line;
    dbid_t      trk;
    line_t      data;
    logic       poison;
    logic       err;
    longint     due;
  } slot_t;

  typedef struct {
    line_t data;
    logic  poison;
  } word_t;

  slot_t        slots        [   NumSlots];
  word_t        mem          [line_addr_t];
  int           fill_queue   [          $];
  longint       wr_retire    [          $];
  longint       now;
  int           avail;
  int           reserved;
  logic         ready_roll_q;
  logic         line_roll_q;
  logic         offer_poison;
  logic   [1:0] rbuf_valid_q;
  int           rbuf_slot_q  [          2];
  int           free_slot;

  function automatic word_t read_word(line_addr_t line);
    if (mem.exists(line)) begin
      return mem[line];
    end
    return '{data: init_line(line), poison: 1'b0};
  endfunction

  function automatic int lowest_free();
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (!slots[slot].busy) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now = 0;
      foreach (slots[slot]) begin
        slots[slot].busy      = 1'b0;
        slots[slot].queued    = 1'b0;
        slots[slot].delivered = 1'b0;
      end
      fill_queue.delete();
      wr_retire.delete();
      mem.delete();
      avail            = wr_entries_i;
      reserved         = 0;
      ready_roll_q     = 1'b0;
      line_roll_q      = 1'b0;
      rbuf_valid_q     = '0;
      rbuf_slot_q[0]   = 0;
      rbuf_slot_q[1]   = 0;
      reads_live_o     = 0;
      reads_live_max_o = 0;
      writes_o         = 0;
    end else begin
      now++;

      // Fill taken: the read-buffer read must come with it
      if (fill_ready_i) begin
        if (fill_queue.size() == 0) begin
          $display("TEST FAILED: fill taken with none offered");
          $error("fill ready");
        end else begin
          if (!(rbuf_rd_valid_i && int'(rbuf_rd_slot_i) == fill_queue[0])) begin
            $display("TEST FAILED: fill of slot %0d taken without its read-buffer read",
                     fill_queue[0]);
            $error("fill read");
          end
          slots[fill_queue[0]].delivered = 1'b1;
          void'(fill_queue.pop_front());
        end
      end
      if (rbuf_rd_valid_i && !slots[rbuf_rd_slot_i].busy) begin
        $display("TEST FAILED: read-buffer read of free slot %0d", rbuf_rd_slot_i);
        $error("rbuf read");
      end
      rbuf_valid_q   = {rbuf_valid_q[0], rbuf_rd_valid_i};
      rbuf_slot_q[1] = rbuf_slot_q[0];
      rbuf_slot_q[0] = int'(rbuf_rd_slot_i);

      if (rbuf_free_i) begin
        if (!slots[rbuf_free_slot_i].busy || !slots[rbuf_free_slot_i].delivered) begin
          $display("TEST FAILED: release of slot %0d that holds no delivered fill",
                   rbuf_free_slot_i);
          $error("rbuf free");
        end
        slots[rbuf_free_slot_i].busy = 1'b0;
        reads_live_o--;
      end

      // New read
      if (rd_valid_i && rd_ready_o) begin
        word_t word;
        free_slot = lowest_free();
        word = read_word(rd_addr_i[AddrWidth-1:LineOffWidth]);
        if (rd_addr_i[LineOffWidth-1:0] != '0) begin
          $display("TEST FAILED: read address %h not line aligned", rd_addr_i);
          $error("read alignment");
        end
        slots[free_slot] = '{
            busy: 1'b1,
            queued: 1'b0,
            delivered: 1'b0,
            line: rd_addr_i[AddrWidth-1:LineOffWidth],
            trk: rd_trk_i,
            data: word.data,
            poison: word.poison,
            err: ($urandom_range(999) < err_pm_i),
            due: now + latency_i + longint'($urandom_range(jitter_i))
        };
        reads_live_o++;
        if (reads_live_o > reads_live_max_o) begin
          reads_live_max_o = reads_live_o;
        end
      end
      foreach (slots[slot]) begin
        if (slots[slot].busy && !slots[slot].queued && slots[slot].due <= now) begin
          slots[slot].queued = 1'b1;
          fill_queue.push_back(slot);
        end
      end
      ready_roll_q = ($urandom_range(999) < rd_ready_pm_i);
      line_roll_q  = ($urandom_range(999) < line_pm_i);

      // Writes hold an entry from the reservation until the write response
      if (wr_rsv_i) begin
        if (avail == 0) begin
          $display("TEST FAILED: write-buffer reservation with no entry available");
          $error("write reservation");
        end
        avail--;
        reserved++;
      end
      if (wr_valid_i) begin
        if (reserved == 0) begin
          $display("TEST FAILED: memory write without a reservation");
          $error("write without reservation");
        end
        reserved--;
        mem[wr_addr_i[AddrWidth-1:LineOffWidth]] = '{data: wr_data_i, poison: wr_poison_i};
        wr_retire.push_back(now + wr_latency_i);
        writes_o++;
      end
      while (wr_retire.size() != 0 && wr_retire[0] <= now) begin
        void'(wr_retire.pop_front());
        avail++;
      end
    end

    // Outputs change only through nonblocking updates, so the design samples settled values.
    // A line offered with its fill carries its RUSER poison in the fill poison, as crw_mem_rd does.
    free_slot = lowest_free();
    offer_poison = (fill_queue.size() != 0) && (slots[fill_queue[0]].err ||
                                                 (line_pm_i != 0 && slots[fill_queue[0]].poison));
    rd_ready_o       <= rst_n && (free_slot >= 0) && ready_roll_q;
    rd_slot_o        <= 5'(free_slot);
    fill_valid_o     <= (fill_queue.size() != 0);
    fill_slot_o      <= (fill_queue.size() != 0) ? 5'(fill_queue[0]) : '0;
    fill_trk_o       <= (fill_queue.size() != 0) ? slots[fill_queue[0]].trk : '0;
    fill_poison_o    <= offer_poison;
    fill_direct_o    <= (fill_queue.size() != 0) && line_roll_q;
    fill_line_o      <= (fill_queue.size() != 0) ? slots[fill_queue[0]].data : '0;
    rbuf_rd_valid_o  <= rbuf_valid_q[1];
    rbuf_rd_data_o   <= slots[rbuf_slot_q[1]].data;
    rbuf_rd_poison_o <= {2{slots[rbuf_slot_q[1]].poison || slots[rbuf_slot_q[1]].err}};
    wr_avail_o       <= 5'(avail);
  end

endmodule
