// =============================================================================
// crw_dat_mbuf.sv : Merge buffer for atomics and partial writes
// =============================================================================

module crw_dat_mbuf
  import crw_pkg::*;
#(
    parameter cfg_t        Cfg     = CrwCfgFull,
    parameter int unsigned Entries = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    // entry taken with the DBID, released when the tracker frees
    output logic                         free_o,
    input  logic                         alloc_i,
    input  dbid_t                        alloc_trk_i,
    input  req_flit_t                    alloc_req_i,
    input  logic                         alloc_poison_i,
    input  dbid_vec_t                    release_i,
    // ingress beats, WriteData of an entry is claimed
    input  logic                         wr_valid_i,
    input  logic                         wr_wdata_i,
    input  dbid_t                        wr_idx_i,
    input  logic                         wr_beat_i,
    input  beat_t                        wr_data_i,
    input  beat_be_t                     wr_be_i,
    input  logic                         wr_poison_i,
    output logic                         wr_claim_o,
    // CompData lines from the pipe, an old line is claimed
    input  logic                         egr_push_i,
    input  egr_line_t                    egr_line_i,
    output logic                         egr_claim_o,
    // ingress line reads from the pipe, a merge result is served here
    input  logic                         rd_valid_i,
    input  dbid_t                        rd_idx_i,
    output logic                         rd_pass_o,
    input  logic                         ibuf_valid_i,
    input  line_t                        ibuf_data_i,
    input  line_be_t                     ibuf_be_i,
    input  logic                         ibuf_poison_i,
    input  logic                         fetch_poison_i,
    output logic                         rd_valid_o,
    output line_t                        rd_data_o,
    output line_be_t                     rd_be_o,
    output logic                         rd_poison_o,
    // atomic CompData, sent by the placement pass
    input  logic                         push_i,
    input  dbid_t                        push_trk_i,
    output egr_line_t                    push_line_o,
    // merge done
    output logic                         done_valid_o,
    output dbid_t                        done_trk_o,
    // buffer error of a row read
    output logic                         err_valid_o,
    output err_evt_t                     err_o
);

  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned WordBits = 64;
  localparam int unsigned InFlight = 2;
  localparam int unsigned InFlightW = $clog2(InFlight + 1);

  typedef logic [EntryWidth-1:0] entry_idx_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [WordBits-1:0] word_t;

  // Row codes. A WriteData word holds 64 data bits and their eight enables
  // under one SECDED(80,72) code, and a line row SECDED(72,64) per word.
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned BeatWords = BeatWidth / WordBits;
  localparam int unsigned WriteWordW = WordBits + WordBytes;
  localparam int unsigned WriteCodeW = WriteWordW + crw_ecc_pkg::secded_check_bits(WriteWordW);
  localparam int unsigned WriteBeatW = BeatWords * WriteCodeW;
  localparam int unsigned LineBeatW = BeatWords * (WordBits + crw_ecc_pkg::secded_check_bits(
      WordBits
  ));
  localparam int unsigned LineCodeW = BeatsPerLine * LineBeatW;

  // ERR_SYND of a merge buffer error, next to the egress buffer's 0x40
  localparam logic [7:0] SyndMerge = 8'hC0;

  function automatic entry_idx_t first_of(entry_vec_t vec);
    entry_idx_t index;
    index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (vec[entry]) index = entry_idx_t'(entry);
    end
    return index;
  endfunction

  function automatic entry_idx_t index_of(entry_vec_t vec);
    entry_idx_t index;
    index = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      index = index | (vec[entry] ? entry_idx_t'(entry) : '0);
    end
    return index;
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================

  entry_vec_t       valid_q;
  entry_vec_t       old_seen_q;
  entry_vec_t       old_valid_q;
  entry_vec_t       busy_q;
  entry_vec_t       done_q;
  entry_vec_t       merge_q;
  entry_vec_t       poison_q;
  entry_vec_t       old_poison_q;
  dbid_t            trk_q        [Entries];
  atom_op_e         op_q         [Entries];
  entry_vec_t       dw_q;
  logic       [5:0] offset_q     [Entries];
  node_id_t         src_q        [Entries];
  txn_id_t          txn_q        [Entries];
  logic       [1:0] wbeat_q      [Entries];
  logic       [1:0] wpoison_q    [Entries];
  word_t            old_q        [Entries];

  entry_vec_t       wr_hit;
  entry_vec_t       old_hit;
  entry_vec_t       rd_hit;
  entry_vec_t       push_hit;
  entry_vec_t       release_hit;
  entry_vec_t       free_vec;
  entry_idx_t       free_idx;
  entry_vec_t       ready_vec;
  entry_idx_t       push_idx;

  // Lookups by tracker
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      wr_hit[entry] = valid_q[entry] && (trk_q[entry] == wr_idx_i);
      old_hit[entry]     = valid_q[entry] && !old_seen_q[entry] &&
                           (trk_q[entry] == egr_line_i.hdr.dbid);
      rd_hit[entry] = valid_q[entry] && (trk_q[entry] == rd_idx_i);
      push_hit[entry] = valid_q[entry] && (trk_q[entry] == push_trk_i);
      release_hit[entry] = valid_q[entry] && release_i[trk_q[entry]];
      free_vec[entry] = !valid_q[entry];
      ready_vec[entry] = valid_q[entry] && old_valid_q[entry] && !busy_q[entry] && !done_q[entry];
    end
  end

  assign free_idx   = first_of(free_vec);
  assign push_idx   = index_of(push_hit);

  // WriteData of a merge never reaches the ingress line, which may hold the old line
  assign wr_claim_o = wr_valid_i && wr_wdata_i && (|wr_hit);

  // ===========================================================================
  // WriteData storage
  // ===========================================================================

  // One file per beat, so that the beat selects a file and no write mask
  logic                                          wram_rd_req;
  entry_idx_t                                    wram_rd_idx;
  entry_idx_t                                    wram_wr_idx;
  logic       [  WriteBeatW-1:0]                 wram_wr_code;
  logic       [BeatsPerLine-1:0][WriteBeatW-1:0] wram_rd_code;

  assign wram_wr_idx = index_of(wr_hit);

  for (genvar word = 0; word < BeatWords; word++) begin : g_wenc
    crw_secded_enc #(
        .DataWidth(WriteWordW)
    ) u_enc (
        .data_i({wr_be_i[word*WordBytes+:WordBytes], wr_data_i[word*WordBits+:WordBits]}),
        .code_o(wram_wr_code[word*WriteCodeW+:WriteCodeW])
    );
  end

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_wram
    crw_ram_1r1w #(
        .Depth      (Entries),
        .Width      (WriteBeatW),
        .ForceMacros(1'b1)
    ) u_wram (
        .clk      (clk),
        .rd_req_i (wram_rd_req),
        .rd_addr_i(wram_rd_idx),
        .rd_data_o(wram_rd_code[beat]),
        .wr_req_i (wr_claim_o && (wr_beat_i == 1'(beat))),
        .wr_addr_i(wram_wr_idx),
        .wr_data_i(wram_wr_code),
        .wr_mask_i('1)
    );
  end

  // ===========================================================================
  // Old line arrival
  // ===========================================================================

  // The old line arrives as the CompData of the merge's read pass, or as the
  // ingress line read by that pass when a snoop collected it
  logic       ibuf_rd_q       [2];
  entry_vec_t ibuf_rd_hit_q   [2];
  logic       redirect_q      [2];
  entry_idx_t redirect_idx_q  [2];
  logic       ibuf_old;
  entry_vec_t ibuf_old_hit;
  logic       egr_old_poison;
  logic       ibuf_old_poison;

  assign egr_claim_o     = egr_push_i && (|old_hit);
  assign ibuf_old_hit    = (ibuf_rd_q[1] && ibuf_valid_i) ? (ibuf_rd_hit_q[1] & ~old_seen_q) : '0;
  assign ibuf_old        = |ibuf_old_hit;
  assign egr_old_poison  = egr_line_i.poison_lo || egr_line_i.poison_hi;
  assign ibuf_old_poison = ibuf_poison_i || fetch_poison_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_rd_q[0]      <= 1'b0;
      ibuf_rd_q[1]      <= 1'b0;
      ibuf_rd_hit_q[0]  <= '0;
      ibuf_rd_hit_q[1]  <= '0;
      redirect_q[0]     <= 1'b0;
      redirect_q[1]     <= 1'b0;
      redirect_idx_q[0] <= '0;
      redirect_idx_q[1] <= '0;
    end else begin
      ibuf_rd_q[0]      <= rd_valid_i && rd_pass_o;
      ibuf_rd_hit_q[0]  <= rd_hit & ~old_seen_q;
      ibuf_rd_q[1]      <= ibuf_rd_q[0];
      ibuf_rd_hit_q[1]  <= ibuf_rd_hit_q[0];
      redirect_q[0]     <= rd_valid_i && !rd_pass_o;
      redirect_idx_q[0] <= index_of(rd_hit);
      redirect_q[1]     <= redirect_q[0];
      redirect_idx_q[1] <= redirect_idx_q[0];
    end
  end

  // ===========================================================================
  // Line storage
  // ===========================================================================

  // One row per entry holds the old line and then the result. The write port
  // serves the egress claim first, then the oldest held line, then an ingress
  // line, then the unit's result. An ingress line that meets an egress claim,
  // or finds a line already held, waits in the hold queue. The result waits
  // in the unit.
  //
  // Each meeting uses up two entries still waiting for their old line, and
  // free_o is held low while a line waits, so no more than Entries / 2 lines
  // are ever held and the queue cannot overflow.
  localparam int unsigned HoldDepth = (Entries > 1) ? Entries / 2 : 1;
  localparam int unsigned HoldIdxW = (HoldDepth > 1) ? $clog2(HoldDepth) : 1;

  typedef logic [HoldDepth-1:0] hold_vec_t;
  typedef logic [HoldIdxW-1:0] hold_slot_t;

  hold_vec_t  hold_q;
  entry_idx_t hold_idx_q          [HoldDepth];
  line_t      hold_line_q         [HoldDepth];
  logic       hold_pop;
  logic       hold_push;
  hold_slot_t hold_slot;

  logic       lram_wr_old;
  logic       lram_wr_req;
  entry_idx_t lram_wr_idx;
  line_t      lram_wr_line;
  logic       lram_rd_req;
  entry_idx_t lram_rd_idx;
  line_t      lram_rd_line;
  logic       lram_ce;
  logic       lram_ue;

  logic       atom_out_valid;
  logic       atom_out_ready;
  logic       atom_out_fire;
  logic       atom_out_merge;
  dbid_t      atom_out_trk;
  line_t      atom_out_line;
  logic       atom_out_poison;
  logic       atom_out_write;
  beat_t      atom_out_old;
  beat_be_t   atom_out_old_be;
  logic       atom_out_old_poison;
  logic       atom_out_misaligned;
  logic       atom_out_bad_op;
  entry_vec_t out_hit;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      out_hit[entry] = valid_q[entry] && (trk_q[entry] == atom_out_trk);
    end
  end

  assign hold_pop  = hold_q[0] && !egr_claim_o;
  assign hold_push = ibuf_old && (egr_claim_o || hold_q[0]);
  assign free_o    = (|free_vec) && !hold_q[0];

  // First empty slot once the pop has shifted the queue
  always_comb begin
    int empty;
    empty = HoldDepth;
    for (int slot = HoldDepth - 1; slot >= 0; slot--) begin
      if (!hold_q[slot]) empty = slot;
    end
    if (hold_pop) empty = empty - 1;
    hold_slot = hold_slot_t'(empty);
  end

  assign atom_out_ready = !lram_wr_old;
  assign atom_out_fire = atom_out_valid && atom_out_ready;

  assign lram_wr_old = egr_claim_o || hold_q[0] || ibuf_old;
  assign lram_wr_req = lram_wr_old || atom_out_fire;

  always_comb begin
    if (egr_claim_o) begin
      lram_wr_idx  = index_of(old_hit);
      lram_wr_line = egr_line_i.data;
    end else if (hold_q[0]) begin
      lram_wr_idx  = hold_idx_q[0];
      lram_wr_line = hold_line_q[0];
    end else if (ibuf_old) begin
      lram_wr_idx  = index_of(ibuf_old_hit);
      lram_wr_line = ibuf_data_i;
    end else begin
      lram_wr_idx  = index_of(out_hit);
      lram_wr_line = atom_out_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      for (int slot = 0; slot < HoldDepth; slot++) begin
        hold_idx_q[slot] <= '0;
      end
    end else begin
      if (hold_pop) begin
        hold_q <= hold_q >> 1;
        for (int slot = 0; slot < HoldDepth - 1; slot++) begin
          hold_idx_q[slot] <= hold_idx_q[slot+1];
        end
      end
      if (hold_push) begin
        hold_q[hold_slot]     <= 1'b1;
        hold_idx_q[hold_slot] <= index_of(ibuf_old_hit);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_pop) begin
      for (int slot = 0; slot < HoldDepth - 1; slot++) begin
        hold_line_q[slot] <= hold_line_q[slot+1];
      end
    end
    if (hold_push) begin
      hold_line_q[hold_slot] <= ibuf_data_i;
    end
  end

  logic [LineCodeW-1:0] lram_wr_code;
  logic [LineCodeW-1:0] lram_rd_code;
  logic [BeatsPerLine-1:0] lram_beat_ce;
  logic [BeatsPerLine-1:0] lram_beat_ue;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_lenc
    crw_beat_enc u_enc (
        .data_i(lram_wr_line[beat*BeatWidth+:BeatWidth]),
        .code_o(lram_wr_code[beat*LineBeatW+:LineBeatW])
    );
  end

  crw_ram_1r1w #(
      .Depth      (Entries),
      .Width      (LineCodeW),
      .ForceMacros(1'b1)
  ) u_lram (
      .clk      (clk),
      .rd_req_i (lram_rd_req),
      .rd_addr_i(lram_rd_idx),
      .rd_data_o(lram_rd_code),
      .wr_req_i (lram_wr_req),
      .wr_addr_i(lram_wr_idx),
      .wr_data_i(lram_wr_code),
      .wr_mask_i('1)
  );

  // Corrected on every read, as a row is never corrected in place
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_ldec
    crw_beat_dec u_dec (
        .code_i   (lram_rd_code[beat*LineBeatW+:LineBeatW]),
        .word_en_i('1),
        .data_o   (lram_rd_line[beat*BeatWidth+:BeatWidth]),
        .ce_o     (lram_beat_ce[beat]),
        .ue_o     (lram_beat_ue[beat])
    );
  end

  assign lram_ce = |lram_beat_ce;
  assign lram_ue = |lram_beat_ue;

  // ===========================================================================
  // Operation issue
  // ===========================================================================

  // The placement read takes the line port first. An operation reads both
  // rows of a ready entry and meets the unit two cycles later. At most two
  // are in flight, so a result held for the write port never blocks one.
  logic                          redirect_rd;
  logic                          issue;
  entry_idx_t                    issue_idx;
  logic                          issue_q       [2];
  entry_idx_t                    issue_idx_q   [2];
  logic       [   InFlightW-1:0] in_flight_q;
  logic                          atom_in_ready;
  entry_idx_t                    in_idx;
  line_t                         in_wdata;
  line_be_t                      in_be;
  logic       [BeatsPerLine-1:0] wram_ce;
  logic       [BeatsPerLine-1:0] wram_ue;
  logic                          in_poison;

  assign redirect_rd = rd_valid_i && !rd_pass_o;
  assign issue_idx   = first_of(ready_vec);
  assign issue       = (|ready_vec) && !redirect_rd && (in_flight_q < InFlightW'(InFlight));

  assign lram_rd_req = redirect_rd || issue;
  assign lram_rd_idx = redirect_rd ? index_of(rd_hit) : issue_idx;
  assign wram_rd_req = issue;
  assign wram_rd_idx = issue_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q[0]     <= 1'b0;
      issue_q[1]     <= 1'b0;
      issue_idx_q[0] <= '0;
      issue_idx_q[1] <= '0;
      in_flight_q    <= '0;
    end else begin
      issue_q[0]     <= issue;
      issue_q[1]     <= issue_q[0];
      issue_idx_q[0] <= issue_idx;
      issue_idx_q[1] <= issue_idx_q[0];
      in_flight_q    <= in_flight_q + InFlightW'(issue) - InFlightW'(atom_out_fire);
    end
  end

  assign in_idx = issue_idx_q[1];

  // A beat that never arrived reads as clear enables, and its code is not
  // checked
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_wdec
    logic [BeatWords-1:0] word_ce;
    logic [BeatWords-1:0] word_ue;

    for (genvar word = 0; word < BeatWords; word++) begin : g_word
      logic [WordBytes-1:0] word_be;
      logic [WriteCodeW-WriteWordW-1:0] syndrome;

      crw_secded_dec #(
          .DataWidth(WriteWordW)
      ) u_dec (
          .code_i    (wram_rd_code[beat][word*WriteCodeW+:WriteCodeW]),
          .data_o    ({word_be, in_wdata[beat*BeatWidth+word*WordBits+:WordBits]}),
          .syndrome_o(syndrome),
          .ce_o      (word_ce[word]),
          .ue_o      (word_ue[word])
      );

      assign in_be[beat*BeatBytes+word*WordBytes+:WordBytes] = wbeat_q[in_idx][beat] ? word_be : '0;

      logic unused_syndrome;
      assign unused_syndrome = ^syndrome;
    end

    assign wram_ce[beat] = wbeat_q[in_idx][beat] && (|word_ce);
    assign wram_ue[beat] = wbeat_q[in_idx][beat] && (|word_ue);
  end

  // A double-bit error in either row poisons the result, and for an atomic
  // the old value too
  assign in_poison = (|wram_ue) || lram_ue || poison_q[in_idx];

  crw_atom #(
      .Cfg(Cfg)
  ) u_atom (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid_i      (issue_q[1]),
      .in_ready_o      (atom_in_ready),
      .in_merge_i      (merge_q[in_idx]),
      .in_trk_i        (trk_q[in_idx]),
      .in_line_i       (lram_rd_line),
      .in_poison_i     (in_poison),
      .in_op_i         (op_q[in_idx]),
      .in_dw_i         (dw_q[in_idx]),
      .in_offset_i     (offset_q[in_idx]),
      .in_wdata_i      (in_wdata),
      .in_be_i         (in_be),
      .in_wpoison_i    (wpoison_q[in_idx]),
      .out_valid_o     (atom_out_valid),
      .out_ready_i     (atom_out_ready),
      .out_merge_o     (atom_out_merge),
      .out_trk_o       (atom_out_trk),
      .out_line_o      (atom_out_line),
      .out_poison_o    (atom_out_poison),
      .out_write_o     (atom_out_write),
      .out_old_o       (atom_out_old),
      .out_old_be_o    (atom_out_old_be),
      .out_old_poison_o(atom_out_old_poison),
      .out_misaligned_o(atom_out_misaligned),
      .out_bad_op_o    (atom_out_bad_op)
  );

  assign done_valid_o = atom_out_fire;
  assign done_trk_o   = atom_out_trk;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      old_seen_q   <= '0;
      old_valid_q  <= '0;
      busy_q       <= '0;
      done_q       <= '0;
      merge_q      <= '0;
      poison_q     <= '0;
      old_poison_q <= '0;
      dw_q         <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        trk_q[entry]     <= '0;
        op_q[entry]      <= AtomAdd;
        offset_q[entry]  <= '0;
        src_q[entry]     <= '0;
        txn_q[entry]     <= '0;
        wbeat_q[entry]   <= '0;
        wpoison_q[entry] <= '0;
        old_q[entry]     <= '0;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (release_hit[entry]) begin
          valid_q[entry] <= 1'b0;
        end

        if (alloc_i && (free_idx == entry_idx_t'(entry))) begin
          valid_q[entry]     <= 1'b1;
          old_seen_q[entry]  <= 1'b0;
          old_valid_q[entry] <= 1'b0;
          busy_q[entry]      <= 1'b0;
          done_q[entry]      <= 1'b0;
          merge_q[entry]     <= (alloc_req_i.op == ReqWriteUniquePtl);
          poison_q[entry]    <= alloc_poison_i;
          trk_q[entry]       <= alloc_trk_i;
          op_q[entry]        <= alloc_req_i.atom_op;
          dw_q[entry]        <= alloc_req_i.atom_dw;
          offset_q[entry]    <= alloc_req_i.addr[5:0];
          src_q[entry]       <= alloc_req_i.src;
          txn_q[entry]       <= alloc_req_i.txn;
          wbeat_q[entry]     <= '0;
          wpoison_q[entry]   <= '0;
        end

        if (wr_claim_o && wr_hit[entry]) begin
          wbeat_q[entry][wr_beat_i]   <= 1'b1;
          wpoison_q[entry][wr_beat_i] <= wr_poison_i;
        end

        // Poison already carried by the entry is kept
        if (egr_claim_o && old_hit[entry]) begin
          old_seen_q[entry] <= 1'b1;
          poison_q[entry]   <= poison_q[entry] || egr_old_poison;
        end else if (ibuf_old_hit[entry]) begin
          old_seen_q[entry] <= 1'b1;
          poison_q[entry]   <= poison_q[entry] || ibuf_old_poison;
        end

        // Ready once the line is in its row, from the cycle after the write
        if (lram_wr_old && (lram_wr_idx == entry_idx_t'(entry))) begin
          old_valid_q[entry] <= 1'b1;
        end

        if (issue && (issue_idx == entry_idx_t'(entry))) begin
          busy_q[entry] <= 1'b1;
        end
        if (atom_out_fire && out_hit[entry]) begin
          busy_q[entry]       <= 1'b0;
          done_q[entry]       <= 1'b1;
          poison_q[entry]     <= atom_out_poison;
          old_poison_q[entry] <= atom_out_old_poison;
          old_q[entry]        <= atom_out_old[WordBits-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Atomic CompData
  // ===========================================================================

  // The old value is 64 bits and leaves in the cycle its pass asks for it, so
  // it is kept in flops
  always_comb begin
    push_line_o           = '0;
    push_line_o.hdr.op    = DatCompData;
    push_line_o.hdr.src   = slice_node(slice_id_i);
    push_line_o.hdr.tgt   = src_q[push_idx];
    push_line_o.hdr.txn   = txn_q[push_idx];
    push_line_o.hdr.dbid  = push_trk_i;
    push_line_o.hdr.state = StI;
    push_line_o.hdr.beat  = 1'b0;
    push_line_o.hdr.last  = 1'b1;
    push_line_o.hdr.err   = RespOk;
    push_line_o.hdr.be    = dw_q[push_idx] ? beat_be_t'(8'hFF) : beat_be_t'(4'hF);
    push_line_o.one_beat  = 1'b1;
    push_line_o.poison_lo = old_poison_q[push_idx];
    push_line_o.poison_hi = old_poison_q[push_idx];
    push_line_o.data      = line_t'(old_q[push_idx]);
  end

  // ===========================================================================
  // Result reads
  // ===========================================================================

  // The placement pass reads the result here, and the ingress line is left idle
  assign rd_pass_o = !(|(rd_hit & done_q));

  always_comb begin
    rd_valid_o  = ibuf_valid_i;
    rd_data_o   = ibuf_data_i;
    rd_be_o     = ibuf_be_i;
    rd_poison_o = ibuf_poison_i;
    if (redirect_q[1]) begin
      rd_valid_o  = 1'b1;
      rd_data_o   = lram_rd_line;
      rd_be_o     = '1;
      rd_poison_o = poison_q[redirect_idx_q[1]] || lram_ue;
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // One row pair is read per cycle, by an operation or by a placement read
  logic row_ce;
  logic row_ue;

  assign row_ce = lram_ce || (issue_q[1] && (|wram_ce));
  assign row_ue = lram_ue || (issue_q[1] && (|wram_ue));

  always_comb begin
    err_o          = '0;
    err_o.src      = ErrSrcDat;
    err_o.sev      = row_ue ? SevContained : SevCorrected;
    err_o.set      = redirect_q[1] ? err_set_t'(redirect_idx_q[1]) : err_set_t'(in_idx);
    err_o.syndrome = SyndMerge;
  end

  assign err_valid_o = (issue_q[1] || redirect_q[1]) && (row_ce || row_ue);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  entry_vec_t alloc_hit;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      alloc_hit[entry] = valid_q[entry] && (trk_q[entry] == alloc_trk_i);
    end
  end

  // Operation errors are answered in the filter pass and never reach the unit
  logic unused_out;
  assign unused_out = ^{atom_out_write, atom_out_misaligned, atom_out_bad_op, alloc_req_i,
                        egr_line_i.one_beat, atom_out_merge, atom_out_old_be,
                        atom_out_old[BeatWidth-1:WordBits]};

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> free_o);
  a_alloc_new_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_i |-> (alloc_hit & ~release_hit) == '0);
  a_out_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) atom_out_valid |-> $onehot(out_hit));
  a_one_entry_per_trk :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_hit) && $onehot0(wr_hit));
  a_no_double_old :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(egr_claim_o && ibuf_old && ((old_hit & ibuf_old_hit) != '0)));
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_push |-> hold_pop || !hold_q[HoldDepth-1]);
  a_unit_takes_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue_q[1] |-> atom_in_ready);
  a_issue_has_old :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> old_seen_q[issue_idx]);
  a_redirect_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(redirect_q[1] && ibuf_valid_i));
  a_redirect_not_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(redirect_q[1] && issue_q[1]));
  a_push_done_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> $onehot(
      push_hit
  ) && ((push_hit & done_q & ~merge_q) == push_hit));
  a_out_old_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   atom_out_fire && !atom_out_merge |->
                   atom_out_old_be == (dw_q[index_of(
      out_hit
  )] ? beat_be_t'(8'hFF) : beat_be_t'(4'hF)));
  a_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   atom_out_valid |-> !atom_out_misaligned && !atom_out_bad_op && atom_out_write);

endmodule
