// =============================================================================
// crw_ref_model.svh : Transaction-level reference model of line state
// =============================================================================

class crw_ref_model;
  typedef struct {
    line_t       value;
    int unsigned version;
    bit          maybe_poison;
    bit          must_poison;
    bit          unknown;
  } golden_t;

  typedef struct {
    moesi_e      state[MaxCores];
    int unsigned epoch[MaxCores];
  } holders_t;

  // A sharer left when another core went unique. The home grants E or M only
  // after every snooped core has answered, so the grace is 0 cycles unless a
  // diagnosis run widens it.
  typedef struct {
    line_addr_t      line;
    int unsigned     core;
    int unsigned     epoch;
    longint unsigned deadline;
    int unsigned     owner;
  } duty_t;

  crw_tb_cfg       cfg;
  golden_t         golden         [line_addr_t];
  int unsigned     versions       [line_addr_t][longint unsigned];
  holders_t        holders        [line_addr_t];
  duty_t           duties         [          $];
  longint unsigned stores;
  longint unsigned checked_beats;
  longint unsigned poisoned_beats;
  bit              disabled       [   MaxCores];
  bit              lost_owner     [   MaxCores] [line_addr_t];

  function new(crw_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  // ===========================================================================
  // Golden values
  // ===========================================================================

  function void touch(line_addr_t line);
    golden_t  entry;
    holders_t hold;
    if (golden.exists(line)) return;
    entry.value = crw_pattern(line, cfg.pattern_seed);
    entry.version = 0;
    entry.maybe_poison = 0;
    entry.must_poison = 0;
    entry.unknown = 0;
    golden[line] = entry;
    versions[line][crw_digest(entry.value)] = 0;
    for (int core = 0; core < MaxCores; core++) begin
      hold.state[core] = StI;
      hold.epoch[core] = 0;
    end
    holders[line] = hold;
  endfunction

  function line_t value_of(line_addr_t line);
    touch(line);
    return golden[line].value;
  endfunction

  function int unsigned version_of(line_addr_t line);
    touch(line);
    return golden[line].version;
  endfunction

  // Version of a whole line, or -1 if the data is no version ever written
  function int version_seen(line_addr_t line, line_t value);
    longint unsigned digest;
    touch(line);
    digest = crw_digest(value);
    if (versions[line].exists(digest)) return int'(versions[line][digest]);
    return -1;
  endfunction

  // Store value of the next version, tagged with line, core and version
  function line_t next_value(line_addr_t line, int unsigned core, crw_rng rng);
    line_t value;
    touch(line);
    value = rng.line_value();
    value[63:0] = {line[41:0], core[3:0], 18'(golden[line].version + 1)};
    return value;
  endfunction

  function string store(int unsigned core, line_addr_t line, line_t value);
    string problem;
    touch(line);
    problem = "";
    if (!crw_is_unique(holders[line].state[core])) begin
      problem = $sformatf(
          "core %0d stores to line %h in state %s",
          core,
          line,
          crw_state_name(
              holders[line].state[core]
          )
      );
    end
    for (int other = 0; other < MaxCores; other++) begin
      if (other != core && crw_is_owner(holders[line].state[other])) begin
        problem = $sformatf(
            "core %0d stores to line %h while core %0d holds it in %s",
            core,
            line,
            other,
            crw_state_name(
                holders[line].state[other]
            )
        );
      end
    end
    golden[line].version++;
    golden[line].value = value;
    golden[line].maybe_poison = 0;
    golden[line].must_poison = 0;
    golden[line].unknown = 0;
    versions[line][crw_digest(value)] = golden[line].version;
    stores++;
    io_note(line);
    return problem;
  endfunction

  // I/O write, merged by the caller; a partial write keeps any poison
  function string io_store(line_addr_t line, line_t value, bit full);
    touch(line);
    golden[line].version++;
    golden[line].value = value;
    if (full) begin
      golden[line].maybe_poison = 0;
      golden[line].must_poison  = 0;
    end
    golden[line].unknown = 0;
    versions[line][crw_digest(value)] = golden[line].version;
    stores++;
    io_note(line);
    return "";
  endfunction

  // Far atomic performed by the home; returns the expected old value
  function string atomic(longint requester, addr_t addr, atom_op_e op, logic dw,
                         logic [63:0] operand, logic [63:0] compare, logic reply_poison,
                         output logic [63:0] old_value);
    return atomic_finish(requester, addr, op, dw, operand, compare, reply_poison, old_value);
  endfunction

  function void mem_read_error(line_addr_t line);
    touch(line);
    golden[line].maybe_poison = 1;
    io_note(line);
  endfunction

  // The memory model drops the data of a write that it answers with an error
  function void mem_write_error(line_addr_t line);
    touch(line);
    golden[line].unknown = 1;
    io_note(line);
  endfunction

  // ===========================================================================
  // Data checks
  // ===========================================================================

  function string check_delivery(line_addr_t line, line_t value, logic [1:0] poison);
    golden_t entry;
    int seen;
    string io_problem;
    touch(line);
    io_problem = io_resolve(line, value, poison, 1'b1);
    if (io_problem != "") return io_problem;
    entry = golden[line];
    if (entry.must_poison && poison != 2'b11) begin
      return $sformatf(
          "line %h delivered with poison %b, but its owner was snoop-disabled holding it", line,
          poison);
    end
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      if (poison[beat]) begin
        poisoned_beats++;
        if (!entry.maybe_poison && !entry.unknown) begin
          return
              $sformatf("line %h beat %0d poisoned, but no error was injected on it", line, beat);
        end
      end
    end
    if (entry.unknown) begin
      if (poison != 2'b00) return "";
      seen = version_seen(line, value);
      if (seen < 0)
        return $sformatf(
            "line %h (value lost by a memory write error) delivered data of no written version",
            line
        );
      return "";
    end
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      if (!poison[beat]) begin
        checked_beats++;
        if (value[beat*BeatWidth+:BeatWidth] !== entry.value[beat*BeatWidth+:BeatWidth]) begin
          seen = (poison == 2'b00) ? version_seen(line, value) : -1;
          return $sformatf(
              "line %h beat %0d data mismatch: expected version %0d, seen %s (word0 expected %h seen %h)",
              line,
              beat,
              entry.version,
              (seen < 0) ? "no written version" : $sformatf(
                  "version %0d", seen
              ),
              entry.value[beat*BeatWidth+:64],
              value[beat*BeatWidth+:64]
          );
        end
      end
    end
    return "";
  endfunction

  // Memory may legitimately receive a stale copy, but never data that was not
  // written, and never garbage without poison.
  function string check_mem_write(line_addr_t line, line_t value, logic [1:0] poison);
    touch(line);
    void'(io_resolve(line, value, poison, 1'b0));
    if (poison != 2'b00) begin
      // A WriteUnique is written to memory before its Comp, so its WUSER
      // poison can arrive while the write is still pending here
      if (!golden[line].maybe_poison && !golden[line].unknown && !io_pending_poison(line)) begin
        return $sformatf("memory write of line %h carries poison, but no error was injected on it",
                         line);
      end
      return "";
    end
    if (version_seen(line, value) < 0) begin
      return $sformatf("memory write of line %h carries data of no written version (word0 %h)",
                       line, value[63:0]);
    end
    return "";
  endfunction

  // ===========================================================================
  // Holders and single writer
  // ===========================================================================

  function moesi_e state_of(int unsigned core, line_addr_t line);
    if (!holders.exists(line)) return StI;
    return holders[line].state[core];
  endfunction

  function string change(int unsigned core, line_addr_t line, moesi_e to, longint unsigned now);
    moesi_e from;
    string  problem;
    duty_t  duty;
    touch(line);
    problem = "";
    if (disabled[core]) return "";
    from = holders[line].state[core];
    if (to == from) return "";
    if (to == StI) begin
      holders[line].state[core] = StI;
      holders[line].epoch[core]++;
      return "";
    end
    for (int other = 0; other < MaxCores; other++) begin
      moesi_e held;
      if (other == core || disabled[other]) continue;
      held = holders[line].state[other];
      if (held == StI) continue;
      if (crw_is_unique(to) && !crw_is_unique(from)) begin
        if (crw_is_owner(held)) begin
          problem = $sformatf(
              "core %0d gains line %h in %s while core %0d holds it in %s",
              core,
              line,
              crw_state_name(
                  to
              ),
              other,
              crw_state_name(
                  held
              )
          );
        end else begin
          duty.line = line;
          duty.core = other;
          duty.epoch = holders[line].epoch[other];
          duty.deadline = now + cfg.swmr_grace;
          duty.owner = core;
          duties.push_back(duty);
        end
      end else if (!crw_is_unique(to) && crw_is_unique(held)) begin
        problem = $sformatf(
            "core %0d gains line %h in %s while core %0d holds it in %s",
            core,
            line,
            crw_state_name(
                to
            ),
            other,
            crw_state_name(
                held
            )
        );
      end
    end
    holders[line].state[core] = to;
    return problem;
  endfunction

  // A sharer left behind by a unique grant must be gone within the grace
  function string tick(longint unsigned now);
    while (duties.size() > 0) begin
      duty_t duty;
      duty = duties[0];
      if (holders[duty.line].epoch[duty.core] != duty.epoch ||
          holders[duty.line].state[duty.core] == StI) begin
        void'(duties.pop_front());
        continue;
      end
      if (duty.deadline > now) break;
      void'(duties.pop_front());
      return $sformatf(
          "core %0d still holds line %h in %s %0d cycles after core %0d gained it unique",
          duty.core,
          duty.line,
          crw_state_name(
              holders[duty.line].state[duty.core]
          ),
          cfg.swmr_grace,
          duty.owner
      );
    end
    return "";
  endfunction

  // Cores that hold the line in any state
  function core_vec_t holders_of(line_addr_t line);
    core_vec_t held;
    held = '0;
    if (!holders.exists(line)) return held;
    for (int core = 0; core < MaxCores; core++) held[core] = holders[line].state[core] != StI;
    return held;
  endfunction

  // ===========================================================================
  // Snoop-disabled cores
  // ===========================================================================

  // The home poisons a line whose recorded owner is disabled, and may poison
  // one that the core only shared
  function void disable_core(int unsigned core);
    foreach (holders[line]) begin
      moesi_e held;
      held = holders[line].state[core];
      // A line that must be delivered poisoned may be
      if (crw_is_owner(held)) begin
        golden[line].must_poison  = 1;
        golden[line].maybe_poison = 1;
        lost_owner[core][line]    = 1;
      end else if (held == StS) begin
        golden[line].maybe_poison = 1;
      end
      holders[line].state[core] = StI;
      holders[line].epoch[core]++;
      io_note(line);
    end
    disabled[core] = 1;
  endfunction

  // Dirty data that a disabled core never delivered
  function void lost_line(line_addr_t line, bit certain);
    touch(line);
    if (certain) golden[line].must_poison = 1;
    golden[line].maybe_poison = 1;
    io_note(line);
  endfunction

  // Dirty data that a reset core took with it
  function void lost_value(line_addr_t line);
    touch(line);
    golden[line].unknown = 1;
    golden[line].maybe_poison = 1;
    io_note(line);
  endfunction

  // A snoop-disabled core stays disabled until the block is reset, so a line
  // that the filter still records it as owning is poisoned after a reset of
  // the core as before it
  function void core_reset(int unsigned core);
    lost_owner[core].delete();
  endfunction

  function void forget(int unsigned core, line_addr_t line);
    if (!holders.exists(line)) return;
    holders[line].state[core] = StI;
    holders[line].epoch[core]++;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Cached copies are lost in a reset, so memory decides every value after it
  function void forget_caches();
    foreach (holders[line]) begin
      for (int core = 0; core < MaxCores; core++) begin
        holders[line].state[core] = StI;
        holders[line].epoch[core]++;
      end
    end
    foreach (disabled[core]) disabled[core] = 0;
    foreach (lost_owner[core]) lost_owner[core].delete();
    duties.delete();
    io_forget();
  endfunction

  function void set_from_memory(line_addr_t line, line_t value, logic [1:0] poison, bit lost);
    int seen;
    touch(line);
    seen = version_seen(line, value);
    golden[line].value = value;
    golden[line].maybe_poison = (poison != 2'b00);
    golden[line].must_poison = 0;
    golden[line].unknown = lost;
    if (seen >= 0) begin
      golden[line].version = seen;
    end else begin
      golden[line].version++;
      versions[line][crw_digest(value)] = golden[line].version;
    end
    io_note(line);
  endfunction

  `include "crw_ref_io.svh"
endclass
