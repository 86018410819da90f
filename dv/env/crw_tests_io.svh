// =============================================================================
// crw_tests_io.svh : Top-level tests of the I/O ports and atomics
// =============================================================================

  // Included in the body of crw_tests

  typedef struct {
    addr_t       addr;
    atom_op_e    op;
    logic        dw;
    logic [63:0] operand;
    logic [63:0] compare;
  } atom_step_t;

  typedef struct {
    atom_op_e    op;
    logic        dw;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] result;
  } alu_vector_t;

  typedef struct {
    axi_burst_e  burst;
    logic [2:0]  size;
    int unsigned beats;
    int unsigned offset;
  } burst_t;

  atom_step_t  atom_plan       [MaxCores] [$];
  addr_t       io_regions      [       $];
  int unsigned io_region_lines;
  int unsigned io_issue_pct;
  int unsigned io_max_open;
  int unsigned io_write_pct;
  int unsigned io_full_pct;
  int unsigned io_poison_pct;
  bit          io_ids_used     [axi_id_t];

  function bit io_has_test(string name);
    return name inside {"atomic_edges", "atomic_misaligned", "atomic_undefined_op", "atomic_race", "atomic_poisoned",
                        "atomic_twins", "atomic_commuting_race", "atomic_memory_result", "io_read_atomic_race",
                        "io_bursts", "io_many_ids", "io_partial_race", "io_full_over_dirty",
                        "io_read_dirty_owner", "io_errors", "io_reset_traffic", "io_random_mixed", "io_malformed"};
  endfunction

  task io_run_test(string name);
    int unsigned value;
    io_issue_pct  = 30;
    io_max_open   = 12;
    io_write_pct  = 50;
    io_full_pct   = 40;
    io_poison_pct = 0;
    if ($value$plusargs("io_issue_pct=%d", value)) io_issue_pct = value;
    if ($value$plusargs("io_max_open=%d", value)) io_max_open = value;
    case (name)
      "atomic_edges":        atomic_edges();
      "atomic_misaligned":   atomic_misaligned(1'b0);
      "atomic_undefined_op": atomic_misaligned(1'b1);
      "atomic_race":         atomic_race();
      "atomic_poisoned":     atomic_poisoned();
      "atomic_twins":        atomic_twins();
      "atomic_commuting_race": atomic_commuting_race();
      "atomic_memory_result": atomic_memory_result();
      "io_read_atomic_race": io_read_atomic_race();
      "io_bursts":           io_bursts();
      "io_many_ids":         io_many_ids();
      "io_partial_race":     io_partial_race();
      "io_full_over_dirty":  io_full_over_dirty();
      "io_read_dirty_owner": io_read_dirty_owner();
      "io_errors":           io_errors();
      "io_reset_traffic":    io_reset_traffic();
      "io_random_mixed":     io_random_mixed();
      "io_malformed":        io_malformed();
      default:               ;
    endcase
    io_summary();
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task io_wait();
    do @(posedge env.vif.clk); while (!env.ios[0].idle() || !env.ios[1].idle());
  endtask

  // Fresh line-aligned region of whole lines, never crossing 64 KiB
  function addr_t io_region(int unsigned lines);
    line_addr_t base;
    bit         clash;
    do begin
      base  = line_addr_t'({rng.next64() [21:0], 10'b0});
      clash = 0;
      for (int index = 0; index < lines; index++)
      if (env.used_lines.exists(base + line_addr_t'(index))) clash = 1;
    end while (clash);
    for (int index = 0; index < lines; index++) env.used_lines[base+line_addr_t'(index)] = 1;
    return crw_line_addr(base);
  endfunction

  function void io_beats(int unsigned beats, int unsigned full_pct, output beat_t data[$],
                         output beat_be_t strb[$]);
    data.delete();
    strb.delete();
    for (int beat = 0; beat < beats; beat++) begin
      data.push_back(rng.line_value() [BeatWidth-1:0]);
      if (rng.percent(full_pct)) strb.push_back('1);
      else strb.push_back(beat_be_t'(rng.next64()) & beat_be_t'(rng.next64() | rng.next64()));
    end
  endfunction

  function void io_lines_of(addr_t addr, int unsigned beats, logic [2:0] size, axi_burst_e burst,
                            output line_addr_t lines[$]);
    bit seen[line_addr_t];
    lines.delete();
    for (int beat = 0; beat < beats; beat++) begin
      addr_t address;
      int unsigned low;
      int unsigned high;
      crw_axi_master::beat_lanes(addr, beats, size, burst, beat, address, low, high);
      if (!seen.exists(address[AddrWidth-1:LineOffWidth])) begin
        seen[address[AddrWidth-1:LineOffWidth]] = 1;
        lines.push_back(address[AddrWidth-1:LineOffWidth]);
      end
    end
  endfunction

  function bit io_write_clear(int unsigned port, axi_id_t id, line_addr_t lines[$]);
    longint stream;
    stream = env.ios[port].stream_of(id);
    foreach (lines[index]) begin
      foreach (env.ios[other]) if (env.ios[other].written_by_other(lines[index], stream)) return 0;
    end
    return 1;
  endfunction

  // Full-line INCR write of two beats, every strobe set
  function void io_write_line(int unsigned port, axi_id_t id, line_addr_t line);
    beat_t    data[$];
    beat_be_t strb[$];
    io_beats(2, 100, data, strb);
    env.ios[port].write(id, crw_line_addr(line), data, strb);
  endfunction

  function void io_summary();
    foreach (env.ios[port]) begin
      sb.info($sformatf(
              "io%0d: %0d AR, %0d AW, %0d W, %0d R, %0d B, %0d R beats checked, %0d SLVERR",
              port,
              env.ios[port].ar_accepted,
              env.ios[port].aw_accepted,
              env.ios[port].w_accepted,
              env.ios[port].r_seen,
              env.ios[port].b_seen,
              env.ios[port].beats_checked,
              env.ios[port].slverr_beats
              ));
    end
    sb.info($sformatf(
            "I/O reference: %0d writes and atomics applied, %0d placed by a delivery, %0d atomics, %0d writes whose place was still open at their B",
            env.ref_model.io_commits,
            env.ref_model.io_commits_early,
            env.ref_model.io_atomics,
            env.ref_model.io_writes_open
            ));
    sb.info($sformatf(
            "I/O reference: %0d batches with several orders, %0d settled on another order by a CompData",
            env.ref_model.io_batches,
            env.ref_model.io_batch_reorders
            ));
  endfunction

  function void expect_state(int unsigned core, line_addr_t line, moesi_e state, string what);
    if (env.cores[core].state_of(line) != state) begin
      sb.fail("test", $sformatf(
              "%s: core%0d holds line %h in %s, expected %s",
              what,
              core,
              line,
              crw_state_name(
                  env.cores[core].state_of(line)
              ),
              crw_state_name(
                  state
              )
              ));
    end
  endfunction

  function void expect_at_least(longint unsigned seen, longint unsigned least, string what);
    if (seen < least)
      sb.fail("test", $sformatf("%s: %0d, expected at least %0d", what, seen, least));
  endfunction

  // ===========================================================================
  // Random AXI bursts
  // ===========================================================================

  // One burst inside one region: INCR of any length, WRAP of 2 to 16 beats
  // with a size-aligned start, FIXED of 1 to 16 beats
  function void io_random_burst(output addr_t addr, output int unsigned beats,
                                output logic [2:0] size, output axi_burst_e burst);
    addr_t       base;
    int unsigned span;
    int unsigned bytes;
    int unsigned offset;
    int unsigned roll;
    base  = io_regions[rng.below(io_regions.size())];
    span  = io_region_lines * LineBytes;
    size  = rng.percent(50) ? 3'd5 : 3'(rng.below(5));
    bytes = 1 << size;
    roll  = rng.below(100);
    if (roll < 60) begin
      int unsigned room;
      burst  = AxiBurstIncr;
      offset = rng.below(span);
      room   = (span - (offset / bytes) * bytes) / bytes;
      if (room > 256) room = 256;
      roll = rng.below(100);
      if (roll < 70) beats = rng.between(1, 4);
      else if (roll < 95) beats = rng.between(5, 32);
      else beats = rng.between(33, 256);
      if (beats > room) beats = room;
    end else if (roll < 80) begin
      burst  = AxiBurstWrap;
      beats  = 2 << rng.below(4);
      offset = (rng.below(span) / bytes) * bytes;
    end else begin
      burst  = AxiBurstFixed;
      beats  = rng.between(1, 16);
      offset = rng.below(span - bytes + 1);
    end
    addr = base + addr_t'(offset);
  endfunction

  // One cycle of the random I/O traffic of both ports
  function void io_traffic_step();
    foreach (env.ios[port]) begin
      addr_t             addr;
      int unsigned       beats;
      logic        [2:0] size;
      axi_burst_e        burst;
      axi_id_t           id;
      if (!rng.percent(io_issue_pct) || env.ios[port].open_ops >= io_max_open) continue;
      io_random_burst(addr, beats, size, burst);
      id = axi_id_t'(rng.below(64));
      io_ids_used[id] = 1;
      if (rng.percent(io_write_pct)) begin
        line_addr_t lines[$];
        beat_t      data [$];
        beat_be_t   strb [$];
        bit         user [$];
        io_lines_of(addr, beats, size, burst, lines);
        if (!io_write_clear(port, id, lines)) continue;
        io_beats(beats, io_full_pct, data, strb);
        for (int beat = 0; beat < beats; beat++) user.push_back(rng.percent(io_poison_pct));
        env.ios[port].write_burst(id, addr, size, burst, rng.percent(5), data, strb, user);
      end else begin
        env.ios[port].read_burst(id, addr, beats, size, burst, rng.percent(5));
      end
    end
  endfunction

  // Whole-line reads of every region after the traffic, with nothing racing
  task io_read_regions();
    foreach (io_regions[index]) begin
      for (int line = 0; line < io_region_lines; line += 8) begin
        env.ios[index%2].read(axi_id_t'(line), io_regions[index] + addr_t'(line * LineBytes), 16,
                              1'b1);
      end
    end
    io_wait();
  endtask

  task io_random_run(longint unsigned cycles);
    longint unsigned stop;
    stop = sb.cycle + cycles;
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      io_traffic_step();
    end
  endtask

  // ===========================================================================
  // Atomics
  // ===========================================================================

  // Each core runs its own list, one atomic at a time
  task run_atom_plan();
    bit left;
    do begin
      @(posedge env.vif.clk);
      left = 0;
      foreach (atom_plan[core]) begin
        if (atom_plan[core].size() == 0) begin
          if (!env.cores[core].idle()) left = 1;
          continue;
        end
        left = 1;
        if (env.cores[core].idle()) begin
          atom_step_t step;
          step = atom_plan[core].pop_front();
          issue(env.cores[core].atomic(step.addr, step.op, step.dw, step.operand, step.compare
                ) >= 0, "Atomic");
        end
      end
    end while (left);
  endtask

  function atom_step_t atom_step(addr_t addr, atom_op_e op, logic dw, logic [63:0] operand,
                                 logic [63:0] compare);
    atom_step_t step;
    step.addr = addr;
    step.op = op;
    step.dw = dw;
    step.operand = operand;
    step.compare = compare;
    return step;
  endfunction

  function alu_vector_t alu_vector(atom_op_e op, logic dw, logic [63:0] old_value,
                                   logic [63:0] operand, logic [63:0] compare, logic [63:0] result);
    alu_vector_t vector;
    vector.op = op;
    vector.dw = dw;
    vector.old_value = old_value;
    vector.operand = operand;
    vector.compare = compare;
    vector.result = result;
    return vector;
  endfunction

  // Hand-worked results that the reference ALU must reproduce
  function void atom_alu_vectors();
    alu_vector_t vectors[$];
    vectors.push_back(alu_vector(AtomAdd, 1'b0, 64'hFFFF_FFFF, 64'h1, 64'h0, 64'h0));
    vectors.push_back(
        alu_vector(AtomAdd, 1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h1, 64'h0, 64'h8000_0000_0000_0000));
    vectors.push_back(alu_vector(AtomAdd, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h2, 64'h0, 64'h1));
    vectors.push_back(alu_vector(AtomAnd, 1'b0, 64'hF0F0_F0F0, 64'h0FF0_0FF0, 64'h0, 64'h00F0_00F0
                      ));
    vectors.push_back(alu_vector(AtomOr, 1'b0, 64'hF0F0_F0F0, 64'h0FF0_0FF0, 64'h0, 64'hFFF0_FFF0));
    vectors.push_back(alu_vector(
                      AtomXor,
                      1'b1,
                      64'hFFFF_0000_F0F0_0FF0,
                      64'hFFFF_FFFF_0FF0_0FF0,
                      64'h0,
                      64'h0000_FFFF_FF00_0000
                      ));
    vectors.push_back(alu_vector(AtomSwap, 1'b0, 64'h1234_5678, 64'h9ABC_DEF0, 64'h0, 64'h9ABC_DEF0
                      ));
    vectors.push_back(alu_vector(AtomCas, 1'b0, 64'h5, 64'h9, 64'h5, 64'h9));
    vectors.push_back(alu_vector(AtomCas, 1'b0, 64'h5, 64'h9, 64'h4, 64'h5));
    vectors.push_back(
        alu_vector(AtomCas, 1'b1, 64'h8000_0000_0000_0000, 64'h1, 64'h8000_0000_0000_0000, 64'h1));
    vectors.push_back(alu_vector(AtomSmin, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'h0, 64'h8000_0000
                      ));
    vectors.push_back(alu_vector(AtomSmax, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'h0, 64'h7FFF_FFFF
                      ));
    vectors.push_back(alu_vector(AtomUmin, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'h0, 64'h7FFF_FFFF
                      ));
    vectors.push_back(alu_vector(AtomUmax, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'h0, 64'h8000_0000
                      ));
    vectors.push_back(
        alu_vector(AtomSmin, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF));
    vectors.push_back(alu_vector(AtomSmax, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0, 64'h0, 64'h0));
    vectors.push_back(alu_vector(AtomUmin, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0, 64'h0, 64'h0));
    vectors.push_back(alu_vector(
                      AtomUmax,
                      1'b1,
                      64'h8000_0000_0000_0000,
                      64'h7FFF_FFFF_FFFF_FFFF,
                      64'h0,
                      64'h8000_0000_0000_0000
                      ));
    vectors.push_back(alu_vector(
                      AtomSmin,
                      1'b1,
                      64'h8000_0000_0000_0000,
                      64'h7FFF_FFFF_FFFF_FFFF,
                      64'h0,
                      64'h8000_0000_0000_0000
                      ));
    vectors.push_back(alu_vector(AtomSmax, 1'b0, 64'hFFFF_FFFE, 64'hFFFF_FFFF, 64'h0, 64'hFFFF_FFFF
                      ));
    foreach (vectors[index]) begin
      logic [63:0] result;
      result = crw_ref_model::atom_alu(
          vectors[index].op,
          vectors[index].dw,
          vectors[index].old_value,
          vectors[index].operand,
          vectors[index].compare
      );
      if (result !== vectors[index].result) begin
        sb.fail("reference", $sformatf(
                "ALU vector %0d (%s, %0d bits): %h, expected %h",
                index,
                vectors[index].op.name(),
                vectors[index].dw ? 64 : 32,
                result,
                vectors[index].result
                ));
      end
    end
  endfunction

  // Every operation at both widths over edge values. A swap first sets the
  // old value, and the next swap returns the result, so every result is
  // checked through the old value that the home returns.
  task atomic_edges();
    atom_op_e    ops[$];
    logic [63:0] olds[$];
    logic [63:0] operands[$];
    int unsigned combo;
    int unsigned offsets32[$];
    int unsigned offsets64[$];
    env.start();
    atom_alu_vectors();
    ops = '{
        AtomAdd,
        AtomAnd,
        AtomOr,
        AtomXor,
        AtomSwap,
        AtomCas,
        AtomSmin,
        AtomSmax,
        AtomUmin,
        AtomUmax
    };
    offsets32 = '{0, 4, 28, 32, 60};
    offsets64 = '{0, 8, 24, 32, 56};
    combo = 0;
    foreach (ops[index]) begin
      for (int width = 0; width < 2; width++) begin
        logic [63:0] ones;
        logic [63:0] sign;
        logic [63:0] max;
        line_addr_t line;
        int unsigned core;
        int unsigned step_count;
        ones = width ? '1 : 64'hFFFF_FFFF;
        sign = width ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
        max  = ones >> 1;
        olds.delete();
        operands.delete();
        olds.push_back(64'h0);
        operands.push_back(64'h0);
        olds.push_back(64'h0);
        operands.push_back(ones);
        olds.push_back(ones);
        operands.push_back(64'h1);
        olds.push_back(max);
        operands.push_back(64'h1);
        olds.push_back(sign);
        operands.push_back(max);
        olds.push_back(max);
        operands.push_back(sign);
        olds.push_back(ones);
        operands.push_back(64'h0);
        olds.push_back(sign);
        operands.push_back(sign);
        olds.push_back(64'h1);
        operands.push_back(ones);
        olds.push_back(sign);
        operands.push_back(64'h1);
        olds.push_back(ones);
        operands.push_back(ones);
        olds.push_back(max);
        operands.push_back(max - 1);
        olds.push_back(sign + 1);
        operands.push_back(sign);
        line = env.line_in_slice(combo % MaxSlices);
        core = combo % MaxCores;
        step_count = 0;
        foreach (olds[pair]) begin
          addr_t addr;
          addr = crw_line_addr(line) | addr_t'(width ? offsets64[pair%5] : offsets32[pair%5]);
          if (ops[index] == AtomCas) begin
            atom_plan[core].push_back(atom_step(addr, AtomSwap, width[0], olds[pair], '0));
            atom_plan[core].push_back(atom_step(addr, AtomCas, width[0], operands[pair], olds[pair]
                                      ));
            atom_plan[core].push_back(atom_step(addr, AtomSwap, width[0], olds[pair], '0));
            atom_plan[core].push_back(atom_step(
                                      addr, AtomCas, width[0], operands[pair], olds[pair] ^ 64'h1));
            atom_plan[core].push_back(atom_step(addr, AtomSwap, width[0], olds[pair], '0));
            atom_plan[core].push_back(atom_step(
                                      addr, AtomCas, width[0], operands[pair], olds[pair] ^ sign));
            step_count += 6;
          end else begin
            atom_plan[core].push_back(atom_step(addr, AtomSwap, width[0], olds[pair], '0));
            atom_plan[core].push_back(atom_step(
                                      addr, ops[index], width[0], operands[pair], olds[pair]));
            step_count += 2;
          end
          atom_plan[core].push_back(atom_step(addr, AtomSwap, width[0], rng.next64(), '0));
        end
        combo++;
      end
    end
    run_atom_plan();
    env.wait_idle();
    expect_at_least(env.ref_model.io_atomics, 400, "atomics completed");
    env.drain();
    env.readback();
  endtask

  // A misaligned atomic, or one with an operation code that is not listed,
  // ends with an error Comp and touches nothing: the dirty owner is not
  // snooped and memory sees no access
  task atomic_misaligned(bit undefined);
    line_addr_t      lines    [$];
    int unsigned     offsets32[$];
    int unsigned     offsets64[$];
    longint unsigned snoops;
    longint unsigned reads;
    longint unsigned writes;
    env.start();
    offsets32 = '{1, 2, 3, 62};
    offsets64 = '{4, 1, 60, 57};
    for (int index = 0; index < 8; index++) begin
      lines.push_back(env.line_in_slice(index));
      issue(env.cores[0].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    snoops = env.cores[0].snoops_seen;
    reads  = mem_reads();
    writes = mem_writes();
    foreach (lines[index]) begin
      addr_t addr;
      if (undefined) begin
        addr = crw_line_addr(lines[index]) | addr_t'(8 * index);
        issue(env.cores[3].atomic(addr, atom_op_e'(10 + index % 6), index[0], 64'h1, '0) >= 0,
              "Atomic");
        wait_core(3);
        continue;
      end
      addr = crw_line_addr(lines[index]) | addr_t'(offsets32[index%4]);
      issue(env.cores[1].atomic(addr, AtomAdd, 1'b0, 64'h1, '0) >= 0, "Atomic");
      wait_core(1);
      addr = crw_line_addr(lines[index]) | addr_t'(offsets64[index%4]);
      issue(env.cores[2].atomic(addr, AtomSwap, 1'b1, 64'hDEAD_BEEF, '0) >= 0, "Atomic");
      wait_core(2);
    end
    env.wait_idle();
    expect_eq(env.cores[0].snoops_seen, snoops, "snoops to the owner for misaligned atomics");
    expect_eq(mem_reads(), reads, "memory reads for misaligned atomics");
    expect_eq(mem_writes(), writes, "memory writes for misaligned atomics");
    foreach (lines[index]) expect_state(0, lines[index], StM, "after misaligned atomics");
    expect_eq(env.ref_model.io_atomics, 0, "atomics applied");
    env.drain();
    env.readback();
  endtask

  // Atomics from cores 4 to 7 on lines that cores 0 to 3 read, store and
  // write back. Directed crossings first, then random traffic.
  task atomic_race();
    line_addr_t      lines[$];
    longint unsigned stop;
    atom_op_e        ops  [$];
    env.start();
    ops = '{AtomAdd, AtomXor, AtomSwap};
    for (int index = 0; index < 4; index++) lines.push_back(env.line_in_slice(index * 2));

    foreach (lines[index]) begin
      addr_t addr;
      addr = crw_line_addr(lines[index]) | addr_t'(8 * index);
      issue(env.cores[0].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
      env.wait_idle();
      issue(env.cores[0].write_back(lines[index]) >= 0, "WriteBack");
      issue(env.cores[4].atomic(addr, AtomAdd, 1'b1, 64'h1111, '0) >= 0, "Atomic");
      env.wait_idle();
      issue(env.cores[1].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
      issue(env.cores[5].atomic(addr, AtomXor, 1'b0, 64'h5A5A_A5A5, '0) >= 0, "Atomic");
      env.wait_idle();
      issue(env.cores[6].atomic(addr + 48'h20, AtomSwap, 1'b1, rng.next64(), '0) >= 0, "Atomic");
      env.wait_cycles(rng.below(8));
      if (crw_is_dirty(env.cores[1].state_of(lines[index])))
        issue(env.cores[1].write_back(lines[index]) >= 0, "WriteBack");
      env.wait_idle();
    end

    for (int core = 0; core < 4; core++) env.cores[core].pool = lines;
    for (int core = 0; core < 4; core++) env.cores[core].traffic = 1;
    stop = sb.cycle + cfg.cycles;
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      for (int core = 4; core < 8; core++) begin
        line_addr_t line;
        logic       dw;
        addr_t      addr;
        if (!rng.percent(10) || env.cores[core].busy >= 2) continue;
        line = lines[rng.below(lines.size())];
        if (env.cores[core].line_busy(line)) continue;
        dw   = rng.percent(50);
        addr = crw_line_addr(line) | addr_t'(rng.below(64) & (dw ? 56 : 60));
        void'(env.cores[core].atomic(
            addr, ops[rng.below(ops.size())], dw, rng.next64() | 64'h1, '0
        ));
      end
    end
    env.traffic(0);
    env.wait_idle();
    expect_at_least(env.ref_model.io_atomics, 50, "atomics completed");
    expect_at_least(
        env.cores[0].snoops_seen + env.cores[1].snoops_seen +
                        env.cores[2].snoops_seen + env.cores[3].snoops_seen,
        10, "snoops of the storing cores");
    env.drain();
    env.readback();
  endtask

  // An atomic whose old line came back from memory with SLVERR is answered
  // poisoned and leaves the line poisoned for every later reader, until a
  // full-line write replaces it
  task atomic_poisoned();
    line_addr_t lines[$];
    env.start();
    for (int index = 0; index < 8; index++) begin
      line_addr_t line;
      line = env.line_in_slice(index);
      lines.push_back(line);
      env.mems[index].force_error[line] = 1;
      env.ref_model.io_set_must(line, 2'b11);
      issue(env.cores[2].atomic(crw_line_addr(line) | addr_t'(8 * index), AtomAdd, 1'b1, 64'h1, '0
            ) >= 0, "Atomic");
      wait_core(2);
      expect_eq(env.ref_model.io_must_of(line), 2'b11, "poison recorded after the atomic");
    end
    foreach (lines[index]) issue(env.cores[3].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    foreach (lines[index]) begin
      issue(env.cores[4].atomic(crw_line_addr(lines[index]) | 48'h4, AtomOr, 1'b0, 64'h10, '0) >= 0,
            "Atomic");
      wait_core(4);
    end
    foreach (lines[index]) io_write_line(index % 2, axi_id_t'(8 + index), lines[index]);
    io_wait();
    foreach (lines[index]) begin
      issue(env.cores[5].atomic(
            crw_line_addr(lines[index]) | 48'h10, AtomSwap, 1'b1, rng.next64(), '0) >= 0, "Atomic");
      wait_core(5);
    end
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    expect_at_least(env.ios[0].slverr_beats + env.ios[1].slverr_beats, 16,
                    "SLVERR beats from poisoned lines");
    env.drain();
    env.readback();
  endtask

  // Eight cores send the same atomic to one operand in the same cycle. Each
  // add returns its own old value and only the first swap and compare-swap
  // see the line as it was, so a CompData paired with the wrong request
  // shows as a wrong old value.
  task atomic_twins();
    line_addr_t lines[$];
    atom_op_e   ops  [$];
    env.start();
    ops = '{AtomAdd, AtomSwap, AtomCas, AtomUmax, AtomXor};
    for (int index = 0; index < 4; index++) lines.push_back(env.line_in_slice(index * 2 + 1));
    for (int round = 0; round < 40; round++) begin
      line_addr_t  line;
      addr_t       addr;
      logic        dw;
      atom_op_e    op;
      logic [63:0] operand;
      logic [63:0] compare;
      line = lines[round%lines.size()];
      dw   = round[0];
      op   = ops[round%ops.size()];
      addr = crw_line_addr(line) | addr_t'(dw ? 8 * (round % 8) : 4 * (round % 16));
      operand = (op == AtomAdd) ? 64'h1 : rng.next64();
      compare = env.ref_model.value_of(line) >> (addr[5:0] * 8);
      for (int core = 0; core < 8; core++) begin
        issue(env.cores[core+(round%2)*8].atomic(addr, op, dw, operand, compare) >= 0, "Atomic");
      end
      env.wait_idle();
    end
    expect_at_least(env.ref_model.io_atomics, 40 * 8, "atomics completed");
    env.drain();
    env.readback();
  endtask

  // Two or three different adds or xors race on one operand of an LLC line.
  // The racers hold their DAT credits, so a read by core 2 shows every
  // operation applied before any racer has its CompData. The first racer to
  // issue is held back at its port, so the home applies it last and the
  // first order that fits the read is the wrong one.
  task atomic_commuting_race();
    line_addr_t lines[$];
    int unsigned racers[$];
    env.start();
    for (int index = 0; index < MaxSlices; index++) lines.push_back(env.line_in_slice(index));
    foreach (lines[index]) issue(env.cores[2].read_shared(lines[index]) >= 0, "ReadShared");
    wait_core(2);
    foreach (lines[index]) issue(env.cores[2].evict_clean(lines[index]) >= 0, "EvictClean");
    env.wait_idle();

    for (int round = 0; round < 48; round++) begin
      line_addr_t line;
      addr_t      addr;
      logic       dw;
      atom_op_e   op;
      line = lines[round%lines.size()];
      dw   = round[1];
      op   = round[0] ? AtomXor : AtomAdd;
      addr = crw_line_addr(line) | addr_t'(dw ? 8 * (round % 8) : 4 * (round % 16));
      racers.delete();
      racers.push_back(0);
      racers.push_back(1);
      if (round % 3 == 2) racers.push_back(3);

      // use up the home's DAT credits of every racer
      foreach (racers[index]) begin
        env.cores[racers[index]].hold_dat_credits = 1;
        for (int fill = 0; fill < 2; fill++)
          issue(env.cores[racers[index]].read_shared(env.fresh_line()) >= 0, "ReadShared");
      end
      env.wait_idle();

      env.cores[racers[0]].hold_requests = 1;
      foreach (racers[index]) begin
        issue(env.cores[racers[index]].atomic(addr, op, dw, rng.next64() | 64'h1, '0) >= 0,
              "Atomic");
        env.wait_cycles(2);
      end
      env.wait_cycles(30);
      env.cores[racers[0]].hold_requests = 0;
      env.wait_cycles(150);

      // bounded, because a home may hold the read behind a held CompData
      issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
      for (int count = 0; count < 400 && !env.cores[2].idle(); count++) @(posedge env.vif.clk);
      for (int index = racers.size() - 1; index >= 0; index--) begin
        env.cores[racers[index]].hold_dat_credits = 0;
        env.wait_cycles(rng.below(4));
      end
      env.wait_idle();

      // every credit back at the home before the next round holds them
      foreach (racers[index]) begin
        while (env.cores[racers[index]].dat_owed > 0) @(posedge env.vif.clk);
      end
    end
    expect_at_least(env.ref_model.io_atomics, 48 * 2, "atomics completed");
    expect_at_least(env.ref_model.io_batch_reorders, 8, "CompData that settled a batch on another order");
    env.drain();
    env.readback();
  endtask

  // An atomic that misses the LLC writes its result to memory, and one that
  // hits reads and writes only the LLC. Every core that holds the line is
  // invalidated, the requester included.
  task atomic_memory_result();
    env.start();
    for (int index = 0; index < 8; index++) begin
      line_addr_t      line;
      addr_t           addr;
      longint unsigned reads;
      longint unsigned writes;

      // miss on a line never read
      line = env.line_in_slice(index);
      addr = crw_line_addr(line) | addr_t'(8 * index);
      issue(env.cores[2].atomic(addr, AtomAdd, 1'b1, 64'h0101 + index, '0) >= 0, "Atomic");
      env.wait_idle();
      if (env.mems[index].peek(line) !== env.ref_model.value_of(line)) begin
        sb.fail("test", $sformatf(
                "atomic miss on line %h: memory holds version %0d, expected version %0d",
                line,
                env.ref_model.version_seen(
                    line, env.mems[index].peek(line)
                ),
                env.ref_model.version_of(
                    line
                )
                ));
      end

      // hit on a line filled by a read and dropped silently
      line = env.line_in_slice(index);
      issue(env.cores[3].read_shared(line) >= 0, "ReadShared");
      wait_core(3);
      issue(env.cores[3].silent_drop(line), "silent drop");
      env.wait_idle();
      reads  = mem_reads();
      writes = mem_writes();
      addr   = crw_line_addr(line) | addr_t'(4 * index + 32);
      issue(env.cores[4].atomic(addr, AtomXor, 1'b0, 64'h5A5A_0F0F, '0) >= 0, "Atomic");
      env.wait_idle();
      expect_eq(mem_reads(), reads, "memory reads of an atomic that hits the LLC");
      expect_eq(mem_writes(), writes, "memory writes of an atomic that hits the LLC");

      // requester and two other cores share the line
      line = env.line_in_slice(index);
      for (int core = 5; core < 8; core++) begin
        issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
        wait_core(core);
      end
      issue(env.cores[6].atomic(crw_line_addr(line) | 48'h18, AtomSmax, 1'b1, rng.next64(), '0
            ) >= 0, "Atomic");
      env.wait_idle();
      for (int core = 5; core < 8; core++) expect_state(core, line, StI, "sharer after an atomic");

      // dirty in another core
      line = env.line_in_slice(index);
      issue(env.cores[8].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(8);
      issue(env.cores[9].atomic(crw_line_addr(line) | 48'h3C, AtomUmin, 1'b0, rng.next64(), '0
            ) >= 0, "Atomic");
      env.wait_idle();
      expect_state(8, line, StI, "dirty owner after an atomic");
    end
    expect_eq(env.ref_model.io_atomics, 32, "atomics completed");
    env.drain();
    env.readback();
  endtask

  // I/O reads of every size race core stores, WriteBacks, I/O writes and
  // atomics on the same 8 lines, so a line can change more than once while
  // a read is open
  task io_read_atomic_race();
    line_addr_t      lines    [$];
    longint unsigned stop;
    atom_op_e        ops      [$];
    int unsigned     min_beats;
    env.start();
    ops       = '{AtomAdd, AtomSwap, AtomOr, AtomSmin};
    min_beats = 500;
    io_region_lines = 4;
    for (int index = 0; index < 2; index++) io_regions.push_back(io_region(io_region_lines));
    foreach (io_regions[index]) begin
      for (int line = 0; line < io_region_lines; line++)
      lines.push_back(io_regions[index][AddrWidth-1:LineOffWidth] + line_addr_t'(line));
    end
    foreach (env.ios[port]) env.ios[port].check_holders = 0;
    io_write_pct = 20;
    for (int core = 0; core < 4; core++) env.cores[core].pool = lines;
    for (int core = 0; core < 4; core++) env.cores[core].traffic = 1;
    // The stream runs for its cycles and then on until the beats it must check have arrived,
    // because the length of its bursts depends on the order in which operations complete
    stop = sb.cycle + cfg.cycles;
    while (sb.cycle < stop || env.ios[0].beats_checked + env.ios[1].beats_checked < min_beats) begin
      @(posedge env.vif.clk);
      io_traffic_step();
      for (int core = 4; core < 12; core++) begin
        line_addr_t line;
        logic       dw;
        addr_t      addr;
        if (!rng.percent(8) || env.cores[core].busy >= 2) continue;
        line = lines[rng.below(lines.size())];
        if (env.cores[core].line_busy(line)) continue;
        dw   = rng.percent(50);
        addr = crw_line_addr(line) | addr_t'(rng.below(64) & (dw ? 56 : 60));
        void'(env.cores[core].atomic(addr, ops[rng.below(ops.size())], dw, rng.next64(), '0));
      end
    end
    env.traffic(0);
    io_wait();
    env.wait_idle();
    foreach (env.ios[port]) env.ios[port].check_holders = 1;
    expect_at_least(env.ref_model.io_atomics, 100, "atomics completed");
    expect_at_least(env.ios[0].beats_checked + env.ios[1].beats_checked, min_beats,
                    "R beats checked");
    env.drain();
    io_read_regions();
    env.readback();
  endtask

  // ===========================================================================
  // Bursts
  // ===========================================================================

  function burst_t burst_of(axi_burst_e burst, logic [2:0] size, int unsigned beats,
                            int unsigned offset);
    burst_t shape;
    shape.burst  = burst;
    shape.size   = size;
    shape.beats  = beats;
    shape.offset = offset;
    return shape;
  endfunction

  function void lane_vector(addr_t start, int unsigned beats, logic [2:0] size, axi_burst_e burst,
                            int unsigned beat, addr_t addr, int unsigned low, int unsigned high);
    addr_t       seen_addr;
    int unsigned seen_low;
    int unsigned seen_high;
    crw_axi_master::beat_lanes(start, beats, size, burst, beat, seen_addr, seen_low, seen_high);
    if (seen_addr != addr || seen_low != low || seen_high != high) begin
      sb.fail("reference", $sformatf(
              "%s burst at %h, size %0d, %0d beats, beat %0d: address %h lanes %0d..%0d, expected %h lanes %0d..%0d",
              burst.name(),
              start,
              size,
              beats,
              beat,
              seen_addr,
              seen_low,
              seen_high,
              addr,
              low,
              high
              ));
    end
  endfunction

  // Hand-worked beat addresses and byte lanes
  function void lane_vectors();
    lane_vector('h1003, 3, 3'd2, AxiBurstIncr, 0, 'h1003, 3, 3);
    lane_vector('h1003, 3, 3'd2, AxiBurstIncr, 1, 'h1004, 4, 7);
    lane_vector('h1003, 3, 3'd2, AxiBurstIncr, 2, 'h1008, 8, 11);
    lane_vector('h13, 2, 3'd5, AxiBurstIncr, 0, 'h13, 19, 31);
    lane_vector('h13, 2, 3'd5, AxiBurstIncr, 1, 'h20, 0, 31);
    lane_vector('h3F, 2, 3'd0, AxiBurstIncr, 0, 'h3F, 31, 31);
    lane_vector('h3F, 2, 3'd0, AxiBurstIncr, 1, 'h40, 0, 0);
    lane_vector('hFC0, 4, 3'd5, AxiBurstIncr, 2, 'h1000, 0, 31);
    lane_vector('h118, 4, 3'd3, AxiBurstWrap, 0, 'h118, 24, 31);
    lane_vector('h118, 4, 3'd3, AxiBurstWrap, 1, 'h100, 0, 7);
    lane_vector('h118, 4, 3'd3, AxiBurstWrap, 3, 'h110, 16, 23);
    lane_vector('h40, 4, 3'd5, AxiBurstWrap, 1, 'h60, 0, 31);
    lane_vector('h40, 4, 3'd5, AxiBurstWrap, 2, 'h00, 0, 31);
    lane_vector('h3E, 4, 3'd1, AxiBurstWrap, 1, 'h38, 24, 25);
    lane_vector('h3E, 4, 3'd1, AxiBurstWrap, 3, 'h3C, 28, 29);
    lane_vector('h07, 16, 3'd0, AxiBurstFixed, 9, 'h07, 7, 7);
    lane_vector('h10, 3, 3'd5, AxiBurstFixed, 2, 'h10, 16, 31);
  endfunction

  // Each burst is written, read back with the same shape, and read again as
  // whole lines through the other port
  task io_bursts();
    burst_t bursts[$];
    env.start();
    lane_vectors();
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 1, 0));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 2, 'h40));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 3, 'h13));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 17, 'h20));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 256, 0));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd5, 4, 'hFC0));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd4, 33, 'h08));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd3, 9, 'h05));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd2, 5, 'h3E));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd2, 3, 'hFFC));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd1, 7, 'h01));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd0, 256, 'h31));
    bursts.push_back(burst_of(AxiBurstIncr, 3'd0, 1, 'h3F));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd5, 2, 'h20));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd5, 4, 'h40));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd5, 8, 'hC0));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd5, 16, 'h1E0));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd3, 16, 'h38));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd2, 2, 'h04));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd0, 16, 'h0B));
    bursts.push_back(burst_of(AxiBurstWrap, 3'd1, 4, 'h3E));
    bursts.push_back(burst_of(AxiBurstFixed, 3'd0, 16, 'h07));
    bursts.push_back(burst_of(AxiBurstFixed, 3'd5, 4, 'h20));
    bursts.push_back(burst_of(AxiBurstFixed, 3'd5, 3, 'h10));
    bursts.push_back(burst_of(AxiBurstFixed, 3'd2, 8, 'h3C));
    bursts.push_back(burst_of(AxiBurstFixed, 3'd5, 1, 'h00));
    foreach (bursts[index]) begin
      addr_t       region;
      addr_t       addr;
      beat_t       data   [$];
      beat_be_t    strb   [$];
      bit          user   [$];
      line_addr_t  lines  [$];
      int unsigned port;
      region = io_region(256);
      addr   = region + addr_t'(bursts[index].offset);
      port   = index % 2;
      io_beats(bursts[index].beats, 70, data, strb);
      env.ios[port].write_burst(axi_id_t'(index), addr, bursts[index].size, bursts[index].burst,
                                1'b0, data, strb, user, -1, index % 2);
      io_wait();
      env.ios[port].read_burst(axi_id_t'(index + 32), addr, bursts[index].beats, bursts[index].size,
                               bursts[index].burst, 1'b0);
      io_lines_of(addr, bursts[index].beats, bursts[index].size, bursts[index].burst, lines);
      foreach (lines[line])
      env.ios[1-port].read(axi_id_t'(line % 64), crw_line_addr(lines[line]), 2, 1'b1);
      io_wait();
    end
    io_same_id_trains();
    expect_at_least(env.ios[0].beats_checked + env.ios[1].beats_checked, 1000, "R beats checked");
    env.drain();
    if (env.ios[0].loopback == null) env.readback();
  endtask

  // Trains of writes and of reads on one ID. The writes alternate between
  // two lines while the other port reads them, so a write seen out of order
  // or a read returned out of order shows in the data.
  task io_same_id_trains();
    addr_t    region;
    beat_t    data  [$];
    beat_be_t strb  [$];
    bit       user  [$];
    region = io_region(32);
    for (int index = 0; index < 16; index++) begin
      addr_t addr;
      addr = region + addr_t'((index % 2) * LineBytes);
      io_beats(2, (index % 4 == 0) ? 100 : 50, data, strb);
      env.ios[0].write_burst(6'd7, addr, 3'd5, AxiBurstIncr, 1'b0, data, strb, user);
      env.ios[1].read(6'd9, addr, 2, 1'b1);
    end
    io_wait();
    for (int index = 0; index < 16; index++)
      env.ios[index%2].read(6'd3, region + addr_t'((index + 2) * LineBytes), 2, 1'b1);
    io_wait();
  endtask

  // Random bursts of every kind on both ports, many IDs, with valid gaps,
  // ready backpressure and the memory knobs of the test list
  task io_many_ids();
    env.start();
    io_region_lines = 16;
    for (int index = 0; index < 6; index++) io_regions.push_back(io_region(io_region_lines));
    io_random_run(cfg.cycles);
    io_wait();
    io_read_regions();
    expect_at_least(io_ids_used.num(), 48, "AXI IDs used");
    expect_at_least(env.ios[0].b_seen + env.ios[1].b_seen, 200, "write bursts completed");
    expect_at_least(env.ios[0].r_seen + env.ios[1].r_seen, 2000, "R beats");
    env.drain();
    if (env.ios[0].loopback == null) env.readback();
  endtask

  // Partial I/O writes and reads on lines that cores 0 to 3 read, store and
  // write back. A core may take a line back between a write's Comp and its
  // B, so the holder check at B is off.
  task io_partial_race();
    line_addr_t lines[$];
    env.start();
    io_region_lines = 8;
    for (int index = 0; index < 2; index++) io_regions.push_back(io_region(io_region_lines));
    foreach (io_regions[index]) begin
      for (int line = 0; line < io_region_lines; line++)
      lines.push_back(io_regions[index][AddrWidth-1:LineOffWidth] + line_addr_t'(line));
    end
    foreach (env.ios[port]) env.ios[port].check_holders = 0;
    io_full_pct = 0;
    for (int core = 0; core < 4; core++) env.cores[core].pool = lines;
    for (int core = 0; core < 4; core++) env.cores[core].traffic = 1;
    io_random_run(cfg.cycles);
    env.traffic(0);
    env.wait_idle();
    expect_at_least(env.ref_model.io_commits, 100, "I/O line writes applied");
    env.drain();
    foreach (env.ios[port]) env.ios[port].check_holders = 1;
    io_read_regions();
    env.readback();
  endtask

  // ===========================================================================
  // Directed flows
  // ===========================================================================

  // WriteUniqueFull over M, E and S copies, and over a WriteBack in flight
  task io_full_over_dirty();
    line_addr_t lines[$];
    env.start();
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));

    foreach (lines[index])
      issue(env.cores[index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    env.wait_idle();
    foreach (lines[index]) io_write_line(index % 2, axi_id_t'(index), lines[index]);
    io_wait();
    foreach (lines[index]) expect_state(index, lines[index], StI, "M copy after a full write");
    foreach (lines[index]) issue(env.cores[8+index].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();

    foreach (lines[index]) void'(env.cores[8+index].silent_drop(lines[index]));
    foreach (lines[index]) issue(env.cores[index].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) io_write_line(1 - index % 2, axi_id_t'(index), lines[index]);
    io_wait();
    foreach (lines[index]) expect_state(index, lines[index], StI, "E copy after a full write");

    foreach (lines[index]) begin
      for (int core = 0; core < 3; core++)
      issue(env.cores[(index+core)%MaxCores].read_shared(lines[index]) >= 0, "ReadShared");
    end
    env.wait_idle();
    foreach (lines[index]) io_write_line(index % 2, axi_id_t'(16 + index), lines[index]);
    io_wait();

    foreach (lines[index])
      issue(env.cores[index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    env.wait_idle();
    foreach (env.ios[port]) env.ios[port].check_holders = 0;
    foreach (lines[index]) begin
      issue(env.cores[index].write_back(lines[index]) >= 0, "WriteBack");
      io_write_line(index % 2, axi_id_t'(24 + index), lines[index]);
    end
    io_wait();
    env.wait_idle();
    foreach (env.ios[port]) env.ios[port].check_holders = 1;
    foreach (lines[index]) expect_state(index, lines[index], StI, "after WriteBack and full write");
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    env.drain();
    env.readback();
  endtask

  // ReadOnce of lines held M or E: the owner forwards and keeps its state
  task io_read_dirty_owner();
    line_addr_t lines[$];
    env.start();
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));
    foreach (lines[index])
      issue(env.cores[index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    env.wait_idle();
    foreach (lines[index]) begin
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
      env.ios[1-index%2].read_burst(axi_id_t'(index), crw_line_addr(lines[index]) + 48'h1C, 4, 3'd2,
                                    AxiBurstIncr, 1'b0);
    end
    io_wait();
    foreach (lines[index]) expect_state(index, lines[index], StM, "owner after ReadOnce");
    foreach (lines[index]) issue(env.cores[index].store(lines[index]), "store");
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    foreach (lines[index]) expect_state(index, lines[index], StM, "owner after a second ReadOnce");

    foreach (lines[index]) issue(env.cores[index].write_back(lines[index]) >= 0, "WriteBack");
    env.wait_idle();
    foreach (lines[index]) issue(env.cores[8+index].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) expect_state(8 + index, lines[index], StE, "reader alone");
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    foreach (lines[index]) expect_state(8 + index, lines[index], StE, "E owner after ReadOnce");
    env.drain();
    env.readback();
  endtask

  // Poisoned writes, a poisoned merge base, memory read errors, exclusive
  // accesses, a 4 KiB crossing and writes with every strobe clear
  task io_errors();
    line_addr_t      lines  [$];
    beat_t           data   [$];
    beat_be_t        strb   [$];
    bit              user   [$];
    line_addr_t      owned;
    longint unsigned snoops;
    longint unsigned reads;
    longint unsigned writes;
    addr_t           region;
    env.start();
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));

    // WUSER poison on beat 0 of a full-line write
    foreach (lines[index]) begin
      io_beats(2, 100, data, strb);
      user = '{1'b1, 1'b0};
      env.ios[index%2].write_burst(axi_id_t'(index), crw_line_addr(lines[index]), 3'd5,
                                   AxiBurstIncr, 1'b0, data, strb, user);
    end
    io_wait();
    foreach (lines[index])
      expect_eq(env.ref_model.io_must_of(lines[index]), 2'b01,
                "poison recorded for the written beat");
    foreach (lines[index])
      env.ios[1-index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();

    // partial write into beat 1 keeps the poison of beat 0
    foreach (lines[index]) begin
      io_beats(1, 0, data, strb);
      strb[0] = 32'h0000_FF00;
      user.delete();
      env.ios[index%2].write_burst(axi_id_t'(index), crw_line_addr(lines[index]) + 48'h20, 3'd5,
                                   AxiBurstIncr, 1'b0, data, strb, user);
    end
    io_wait();
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    foreach (lines[index]) issue(env.cores[index].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) void'(env.cores[index].silent_drop(lines[index]));

    // memory read error poisons the line delivered and its LLC copy
    lines.delete();
    for (int index = 0; index < 8; index++) begin
      lines.push_back(env.line_in_slice(index));
      env.mems[index].force_error[lines[index]] = 1;
      env.ref_model.io_set_must(lines[index], 2'b11);
    end
    foreach (lines[index])
      env.ios[index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    foreach (lines[index])
      env.ios[1-index%2].read(axi_id_t'(index), crw_line_addr(lines[index]), 2, 1'b1);
    io_wait();
    expect_at_least(env.ios[0].slverr_beats + env.ios[1].slverr_beats, 8 + 32,
                    "SLVERR beats for poisoned data and memory errors");

    // exclusive accesses are plain accesses answered OKAY
    lines.delete();
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));
    foreach (lines[index])
      env.ios[index%2].read_burst(axi_id_t'(index), crw_line_addr(lines[index]), 2, 3'd5,
                                  AxiBurstIncr, 1'b1);
    io_wait();
    foreach (lines[index]) begin
      io_beats(2, 50, data, strb);
      user.delete();
      env.ios[index%2].write_burst(axi_id_t'(index), crw_line_addr(lines[index]), 3'd5,
                                   AxiBurstIncr, 1'b1, data, strb, user);
    end
    io_wait();
    foreach (lines[index])
      env.ios[1-index%2].read_burst(axi_id_t'(index), crw_line_addr(lines[index]), 2, 3'd5,
                                    AxiBurstIncr, 1'b1);
    io_wait();

    // INCR burst across a 4 KiB boundary
    region = io_region(128);
    io_beats(8, 100, data, strb);
    user.delete();
    env.ios[0].write_burst(6'd40, region + 48'hF80, 3'd5, AxiBurstIncr, 1'b0, data, strb, user);
    io_wait();
    env.ios[1].read_burst(6'd41, region + 48'hF80, 8, 3'd5, AxiBurstIncr, 1'b0);
    io_wait();

    // WLAST early or missing: performed as AWLEN gives, answered SLVERR
    region = io_region(8);
    io_beats(4, 100, data, strb);
    user.delete();
    env.ios[0].write_burst(6'd42, region, 3'd5, AxiBurstIncr, 1'b0, data, strb, user, 1);
    io_beats(4, 100, data, strb);
    env.ios[1].write_burst(6'd43, region + 48'h80, 3'd5, AxiBurstIncr, 1'b0, data, strb, user,
                           99);
    io_wait();
    env.ios[0].read(6'd44, region, 8, 1'b1);
    io_wait();

    // every strobe clear: no request, so the owner is not snooped
    owned = env.line_in_slice(3);
    issue(env.cores[5].read_unique(owned, 1'b1) >= 0, "ReadUnique");
    env.wait_idle();
    snoops = env.cores[5].snoops_seen;
    reads  = mem_reads();
    writes = mem_writes();
    io_beats(2, 0, data, strb);
    strb = '{'0, '0};
    user.delete();
    env.ios[0].check_holders = 0;
    env.ios[0].write_burst(6'd50, crw_line_addr(owned), 3'd5, AxiBurstIncr, 1'b0, data, strb, user);
    io_beats(4, 0, data, strb);
    strb = '{'0, '0, '0, '0};
    env.ios[0].write_burst(6'd51, crw_line_addr(env.fresh_line()), 3'd5, AxiBurstIncr, 1'b0, data,
                           strb, user);
    io_wait();
    env.ios[0].check_holders = 1;
    expect_state(5, owned, StM, "owner after a write with no strobe set");
    expect_eq(env.cores[5].snoops_seen, snoops, "snoops for writes with no strobe set");
    expect_eq(mem_reads(), reads, "memory reads for writes with no strobe set");
    expect_eq(mem_writes(), writes, "memory writes for writes with no strobe set");
    env.drain();
    env.readback();
  endtask

  // Bursts that section 5.1 calls malformed: no request, SLVERR, zero read
  // data with RUSER clear, and nothing written
  task io_malformed();
    logic        [1:0] kinds [$];
    logic        [2:0] sizes [$];
    int unsigned       counts[$];
    int unsigned       starts[$];
    env.start();
    kinds  = '{2'b11, 2'b01, 2'b01, 2'b10, 2'b10, 2'b10, 2'b10, 2'b00, 2'b00, 2'b11};
    sizes  = '{3'd5, 3'd6, 3'd7, 3'd5, 3'd2, 3'd2, 3'd5, 3'd0, 3'd5, 3'd0};
    counts = '{2, 1, 4, 3, 5, 4, 32, 17, 256, 1};
    starts = '{0, 0, 0, 0, 0, 1, 0, 3, 0, 7};
    foreach (kinds[index]) begin
      addr_t    region;
      beat_t    data  [$];
      beat_be_t strb  [$];
      bit       user  [$];
      region = io_region(8);
      for (int line = 0; line < 8; line++)
        void'(env.ref_model.value_of(region[AddrWidth-1:LineOffWidth] + line_addr_t'(line)));
      io_beats(counts[index], 100, data, strb);
      env.ios[index%2].write_burst(axi_id_t'(index), region + addr_t'(starts[index]), sizes[index],
                                   axi_burst_e'(kinds[index]), 1'b0, data, strb, user);
      env.ios[1-index%2].read_burst(axi_id_t'(index), region + addr_t'(starts[index]),
                                    counts[index], sizes[index], axi_burst_e'(kinds[index]), 1'b0);
      io_wait();
    end
    expect_at_least(env.ios[0].slverr_beats + env.ios[1].slverr_beats, 300,
                    "SLVERR beats of malformed reads");
    expect_eq(env.ref_model.io_commits, 0, "lines written by malformed bursts");
    env.readback();
  endtask

  // ===========================================================================
  // Reset and mixed traffic
  // ===========================================================================

  // Random I/O bursts beside private core traffic, with resets in the middle
  task io_reset_traffic();
    longint unsigned reset_at[$];
    longint unsigned stop;
    env.start();
    private_pools(cfg.lines_per_core, 0);
    io_region_lines = 16;
    for (int index = 0; index < 4; index++) io_regions.push_back(io_region(io_region_lines));
    for (int index = 0; index < cfg.resets; index++)
      reset_at.push_back(sb.cycle + rng.between(1000, cfg.cycles));
    reset_at.sort();
    stop = sb.cycle + cfg.cycles;
    env.traffic(1);
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      if (reset_at.size() > 0 && sb.cycle >= reset_at[0]) begin
        void'(reset_at.pop_front());
        sb.info($sformatf(
                "reset under traffic, %0d and %0d I/O transactions open",
                env.ios[0].open_ops,
                env.ios[1].open_ops
                ));
        env.pulse_reset(rng.between(2, 12));
        env.wait_ready();
        env.traffic(1);
      end
      io_traffic_step();
    end
    env.traffic(0);
    io_wait();
    env.wait_idle();
    io_read_regions();
    env.drain();
    env.readback();
  endtask

  // All 16 cores and both bridges on one pool of lines
  task io_random_mixed();
    line_addr_t lines[$];
    env.start();
    io_region_lines = 16;
    for (int index = 0; index < 3; index++) io_regions.push_back(io_region(io_region_lines));
    foreach (io_regions[index]) begin
      for (int line = 0; line < io_region_lines; line++)
      lines.push_back(io_regions[index][AddrWidth-1:LineOffWidth] + line_addr_t'(line));
    end
    foreach (env.ios[port]) env.ios[port].check_holders = 0;
    foreach (env.cores[core]) env.cores[core].pool = lines;
    env.traffic(1);
    io_random_run(cfg.cycles);
    env.traffic(0);
    io_wait();
    env.wait_idle();
    foreach (env.ios[port]) env.ios[port].check_holders = 1;
    env.drain();
    io_read_regions();
    env.readback();
  endtask
