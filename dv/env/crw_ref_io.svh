// =============================================================================
// crw_ref_io.svh : Reference of I/O writes and far atomics
// =============================================================================

  // Included in the body of crw_ref_model. An I/O write or an atomic is
  // pending from its issue until the home shows it was applied: a delivery
  // that holds its result, or its completion (B or CompData). Deliveries are
  // checked against every order of the pending operations of the line.

  typedef struct {
    bit          atomic;
    longint      requester;
    line_addr_t  line;
    longint      stream;
    line_be_t    mask;
    line_t       data;
    logic [1:0]  poison;
    addr_t       addr;
    atom_op_e    op;
    logic        dw;
    logic [63:0] operand;
    logic [63:0] compare;
    bit          committed;
    logic [63:0] old_value;
    bit          old_maybe;
    bit          old_must;
    longint unsigned added_at;
    bit              required;
    longint unsigned required_at;
  } io_op_t;

  typedef struct {
    int unsigned version;
    logic [1:0]  beats;
  } io_must_t;

  // Values a line may show to an I/O read, from its AR to its last beat
  typedef struct {
    line_t       value;
    bit          maybe;
    bit          unknown;
    logic [1:0]  must;
    int unsigned version;
    bit          incomplete;
  } io_view_t;

  // Line state that an order of pending operations passes through
  typedef struct {
    line_t      value;
    bit         maybe;
    bit         unknown;
    logic [1:0] must;
  } io_state_t;

  localparam int unsigned IoOrderDepth = 20;
  localparam int unsigned IoSearchBudget = 2000;
  localparam int unsigned IoBatchOrders = 64;

  io_op_t                 io_ops[int unsigned];
  int unsigned            io_pending           [line_addr_t] [$];
  io_must_t               io_must              [line_addr_t];
  int unsigned            io_atomic_of         [    longint];
  int unsigned            io_next_op;
  io_view_t               io_views[int unsigned]              [line_addr_t] [$];
  bit                     io_watchers[line_addr_t]            [int unsigned];
  int unsigned            io_next_watch;
  longint unsigned        io_watch_epoch       [int unsigned];
  longint unsigned        io_epoch;
  logic            [63:0] atomic_reply;
  longint unsigned        io_commits;
  longint unsigned        io_commits_early;
  longint unsigned        io_writes_open;
  longint unsigned        io_atomics;

  // Orders of one batch of commits that the ports have not told apart yet.
  // Candidate c keeps the old value of batch atomic k at c * atoms + k.
  int unsigned            io_batch_of          [int unsigned];
  int unsigned            io_batch_atoms       [int unsigned] [$];
  logic            [63:0] io_batch_old         [int unsigned] [$];
  bit                     io_batch_maybe       [int unsigned] [$];
  bit                     io_batch_must        [int unsigned] [$];
  int unsigned            io_next_batch;
  longint unsigned        io_batches;
  longint unsigned        io_batch_reorders;

  // ===========================================================================
  // Atomic ALU
  // ===========================================================================

  // Signed order is taken as unsigned order with the sign bit inverted
  static function logic [63:0] atom_alu(atom_op_e op, logic dw, logic [63:0] old_value,
                                        logic [63:0] operand, logic [63:0] compare);
    logic [63:0] width_mask;
    logic [63:0] sign_bit;
    logic [63:0] a;
    logic [63:0] b;
    bit          signed_less;
    bit          unsigned_less;
    logic [63:0] result;
    width_mask = dw ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
    sign_bit = dw ? 64'h8000_0000_0000_0000 : 64'h0000_0000_8000_0000;
    a = old_value & width_mask;
    b = operand & width_mask;
    unsigned_less = a < b;
    signed_less = (a ^ sign_bit) < (b ^ sign_bit);
    case (op)
      AtomAdd:  result = a + b;
      AtomAnd:  result = a & b;
      AtomOr:   result = a | b;
      AtomXor:  result = a ^ b;
      AtomSwap: result = b;
      AtomCas:  result = (a == (compare & width_mask)) ? b : a;
      AtomSmin: result = signed_less ? a : b;
      AtomSmax: result = signed_less ? b : a;
      AtomUmin: result = unsigned_less ? a : b;
      AtomUmax: result = unsigned_less ? b : a;
      default:  result = a;
    endcase
    return result & width_mask;
  endfunction

  static function bit atom_op_known(atom_op_e op);
    return op inside {AtomAdd, AtomAnd, AtomOr, AtomXor, AtomSwap, AtomCas, AtomSmin, AtomSmax,
                      AtomUmin, AtomUmax};
  endfunction

  static function bit atom_misaligned(addr_t addr, logic dw);
    return dw ? (addr[2:0] != 3'd0) : (addr[1:0] != 2'd0);
  endfunction

  // ===========================================================================
  // Applying one operation
  // ===========================================================================

  function line_t io_apply(line_t base, io_op_t op, output logic [63:0] old_value);
    line_t              value;
    int unsigned        offset;
    int unsigned        bytes;
    logic        [63:0] result;
    value = base;
    old_value = '0;
    if (!op.atomic) begin
      for (int index = 0; index < LineBytes; index++) begin
        if (op.mask[index]) value[index*8+:8] = op.data[index*8+:8];
      end
      return value;
    end
    offset = op.addr[5:0];
    bytes  = op.dw ? 8 : 4;
    for (int index = 0; index < bytes; index++) old_value[index*8+:8] = base[(offset+index)*8+:8];
    result = atom_alu(op.op, op.dw, old_value, op.operand, op.compare);
    for (int index = 0; index < bytes; index++) value[(offset+index)*8+:8] = result[index*8+:8];
    return value;
  endfunction

  // One operation on a line state, with the poison rules of io_commit
  function io_state_t io_step(io_state_t state, io_op_t op, output logic [63:0] old_value,
                              output bit old_maybe, output bit old_must);
    io_state_t next;
    next = state;
    next.value = io_apply(state.value, op, old_value);
    old_maybe = state.maybe || state.unknown;
    old_must = state.must != 2'b00;
    if (!op.atomic && op.mask == '1) begin
      next.unknown = 0;
      next.maybe = op.poison != 2'b00;
      next.must = op.poison;
    end else if (!op.atomic) begin
      next.must |= op.poison;
      if (op.poison != 2'b00) next.maybe = 1;
    end
    if (next.must != 2'b00) next.maybe = 1;
    return next;
  endfunction

  function io_state_t io_state_now(line_addr_t line);
    io_state_t state;
    touch(line);
    state.value   = golden[line].value;
    state.maybe   = golden[line].maybe_poison;
    state.unknown = golden[line].unknown;
    state.must    = io_must_of(line);
    return state;
  endfunction

  // Poison that the line must carry now, zero when the record is stale
  function logic [1:0] io_must_of(line_addr_t line);
    touch(line);
    if (!io_must.exists(line)) return 2'b00;
    if (io_must[line].version != golden[line].version || !golden[line].maybe_poison) return 2'b00;
    return io_must[line].beats;
  endfunction

  function void io_set_must(line_addr_t line, logic [1:0] beats);
    touch(line);
    io_must[line].version = golden[line].version;
    io_must[line].beats   = beats;
    if (beats != 2'b00) golden[line].maybe_poison = 1;
    io_note(line);
  endfunction

  // ===========================================================================
  // Views of racing reads
  // ===========================================================================

  function io_view_t io_view_now(line_addr_t line);
    return io_view_at(line, '1);
  endfunction

  // A read accepted after the B of a write that is still pending cannot be
  // served by a line state without it
  function io_view_t io_view_at(line_addr_t line, longint unsigned cutoff);
    int unsigned applied[$];
    io_view_t    view;
    touch(line);
    view.value      = golden[line].value;
    view.version    = golden[line].version;
    view.maybe      = golden[line].maybe_poison;
    view.unknown    = golden[line].unknown;
    view.must       = io_must_of(line);
    view.incomplete = !io_has_required(line, applied, cutoff);
    return view;
  endfunction

  function int unsigned io_watch_begin();
    io_watch_epoch[io_next_watch] = ++io_epoch;
    return io_next_watch++;
  endfunction

  function longint unsigned io_watch_at(int unsigned watch);
    return io_watch_epoch.exists(watch) ? io_watch_epoch[watch] : '1;
  endfunction

  function void io_watch_line(int unsigned watch, line_addr_t line);
    if (io_views.exists(watch) && io_views[watch].exists(line)) return;
    io_views[watch][line].push_back(io_view_at(line, io_watch_at(watch)));
    io_watchers[line][watch] = 1;
  endfunction

  function void io_watch_end(int unsigned watch);
    if (!io_views.exists(watch)) return;
    foreach (io_views[watch][line]) begin
      if (!io_watchers.exists(line)) continue;
      io_watchers[line].delete(watch);
      if (io_watchers[line].num() == 0) io_watchers.delete(line);
    end
    io_views.delete(watch);
    io_watch_epoch.delete(watch);
  endfunction

  // Called by every change of a line, so that a read open across several
  // changes in one cycle sees each of them
  function void io_note(line_addr_t line);
    if (!io_watchers.exists(line)) return;
    foreach (io_watchers[line][watch])
      io_views[watch][line].push_back(io_view_at(line, io_watch_at(watch)));
  endfunction

  // Applies one pending operation to the golden line in coherence order
  function void io_commit(int unsigned handle);
    io_op_t            op;
    line_addr_t        line;
    logic       [ 1:0] must;
    logic       [63:0] old_value;
    line_t             value;
    bit                full;
    op   = io_ops[handle];
    line = op.line;
    touch(line);
    must = io_must_of(line);
    value = io_apply(golden[line].value, op, old_value);
    full = !op.atomic && op.mask == '1;
    op.committed = 1;
    op.old_value = old_value;
    op.old_maybe = golden[line].maybe_poison || golden[line].unknown;
    op.old_must = must != 2'b00;
    io_ops[handle] = op;
    if (io_pending.exists(line)) begin
      foreach (io_pending[line][index]) begin
        if (io_pending[line][index] == handle) begin
          io_pending[line].delete(index);
          break;
        end
      end
      if (io_pending[line].size() == 0) io_pending.delete(line);
    end

    golden[line].version++;
    golden[line].value = value;
    if (full) begin
      golden[line].unknown = 0;
      golden[line].maybe_poison = op.poison != 2'b00;
      must = op.poison;
    end else if (!op.atomic) begin
      must |= op.poison;
      if (op.poison != 2'b00) golden[line].maybe_poison = 1;
    end
    io_set_must(line, must);
    versions[line][crw_digest(value)] = golden[line].version;
    stores++;
    io_commits++;
  endfunction

  // ===========================================================================
  // Pending operations
  // ===========================================================================

  function int unsigned io_add(io_op_t op);
    int unsigned handle;
    touch(op.line);
    handle = io_next_op++;
    op.committed = 0;
    op.required = 0;
    op.added_at = ++io_epoch;
    io_ops[handle] = op;
    io_pending[op.line].push_back(handle);
    return handle;
  endfunction

  // One line of an I/O write burst; stream orders the writes of one AXI ID
  function int unsigned io_write_begin(line_addr_t line, longint stream, line_be_t mask,
                                       line_t data, logic [1:0] poison);
    io_op_t op;
    op = '{op: AtomAdd, default: '0};
    op.atomic = 0;
    op.line = line;
    op.stream = stream;
    op.mask = mask;
    op.data = data;
    op.poison = poison;
    return io_add(op);
  endfunction

  // A write of another ID or an atomic to the line that has not been shown applied
  function bit io_other_stream_pending(line_addr_t line, longint stream);
    if (!io_pending.exists(line)) return 0;
    foreach (io_pending[line][index]) begin
      io_op_t other;
      other = io_ops[io_pending[line][index]];
      if (other.atomic || other.stream != stream) return 1;
    end
    return 0;
  endfunction

  // Every write of the line whose B came before the cutoff is in the list
  function bit io_has_required(line_addr_t line, int unsigned applied[$], longint unsigned cutoff);
    if (!io_pending.exists(line)) return 1;
    foreach (io_pending[line][index]) begin
      int unsigned other;
      other = io_pending[line][index];
      if (io_ops[other].required && io_ops[other].required_at < cutoff && !(other inside {applied}))
        return 0;
    end
    return 1;
  endfunction

  // An operation accepted after the B of a pending write comes after that write
  function bit io_may_go(line_addr_t line, int unsigned handle, int unsigned applied[$]);
    return io_has_required(line, applied, io_ops[handle].added_at);
  endfunction

  // At the B: earlier writes of the stream to the line come first. Writes of different IDs to
  // one line have no order (Interface Specification, section 5.2), and an atomic may be placed
  // on either side, so while another ID or an atomic has the line pending, this write may have
  // been applied before or after it. It then stays pending but is marked applied: every later
  // delivery and every read or operation accepted after this B must find it in the line, and
  // the delivery, read or CompData that first tells the orders apart commits it.
  function void io_write_end(int unsigned handle);
    io_op_t op;
    if (!io_ops.exists(handle)) return;
    op = io_ops[handle];
    if (!op.committed && io_other_stream_pending(op.line, op.stream)) begin
      op.required = 1;
      op.required_at = ++io_epoch;
      io_ops[handle] = op;
      io_writes_open++;
      return;
    end
    if (!op.committed) begin
      while (io_pending.exists(
          op.line
      )) begin
        int unsigned first;
        first = io_pending[op.line][0];
        if (first == handle) break;
        if (io_ops[first].atomic || io_ops[first].stream != op.stream) break;
        io_commit(first);
      end
      io_commit(handle);
    end
    io_ops.delete(handle);
  endfunction

  // A write that the home refused leaves the line as it was
  function void io_write_drop(int unsigned handle);
    line_addr_t line;
    if (!io_ops.exists(handle)) return;
    io_batch_leave(handle);
    line = io_ops[handle].line;
    if (io_pending.exists(line)) begin
      foreach (io_pending[line][index]) begin
        if (io_pending[line][index] == handle) begin
          io_pending[line].delete(index);
          break;
        end
      end
      if (io_pending[line].size() == 0) io_pending.delete(line);
    end
    io_ops.delete(handle);
  endfunction

  static function longint atom_key(int unsigned node, int unsigned txn);
    return longint'(node) * 256 + longint'(txn);
  endfunction

  function void atomic_sent(longint requester, addr_t addr, atom_op_e op, logic dw,
                            logic [63:0] operand, logic [63:0] compare);
    io_op_t entry;
    if (atom_misaligned(addr, dw) || !atom_op_known(op)) return;
    entry = '{op: AtomAdd, default: '0};
    entry.atomic = 1;
    entry.requester = requester;
    entry.line = addr[AddrWidth-1:LineOffWidth];
    entry.stream = -1;
    entry.addr = addr;
    entry.op = op;
    entry.dw = dw;
    entry.operand = operand;
    entry.compare = compare;
    io_atomic_of[requester] = io_add(entry);
  endfunction

  // An atomic ended with an error Comp leaves its line as it was
  function void atomic_drop(longint requester);
    if (!io_atomic_of.exists(requester)) return;
    io_write_drop(io_atomic_of[requester]);
    io_atomic_of.delete(requester);
  endfunction

  // A delivery cannot tell two identical atomics apart, so it may have
  // placed them in the other order. Their line values are the same in both
  // orders, so a twin that was placed where this CompData says this atomic
  // went trades records with it.
  function int io_twin_of(int unsigned handle, logic [63:0] reply);
    logic [63:0] width_mask;
    io_op_t      mine;
    width_mask = io_ops[handle].dw ? '1 : 64'hFFFF_FFFF;
    mine = io_ops[handle];
    foreach (io_ops[other]) begin
      io_op_t twin;
      twin = io_ops[other];
      if (other == handle || !twin.atomic || !twin.committed) continue;
      if (twin.addr != mine.addr || twin.op != mine.op || twin.dw != mine.dw ||
          twin.operand != mine.operand || twin.compare != mine.compare)
        continue;
      if ((twin.old_value & width_mask) === (reply & width_mask)) return int'(other);
    end
    return -1;
  endfunction

  function int unsigned io_trade(int unsigned handle, int unsigned twin);
    longint other;
    other = io_ops[twin].requester;
    io_ops[twin].requester = io_ops[handle].requester;
    io_ops[handle].requester = other;
    io_atomic_of[other] = handle;
    return twin;
  endfunction

  // The old value and the poison rules of an atomic at its CompData. An
  // atomic that no delivery has placed yet is applied now. The record is
  // found by requester and transaction ID, so identical atomics in flight
  // together keep their own order.
  function string atomic_finish(longint requester, addr_t addr, atom_op_e op, logic dw,
                                logic [63:0] operand, logic [63:0] compare, logic reply_poison,
                                output logic [63:0] old_value);
    line_addr_t line;
    int         found;
    io_op_t     entry;
    string      problem;
    line = addr[AddrWidth-1:LineOffWidth];
    touch(line);
    old_value = '0;
    if (!atom_op_known(op)) return $sformatf("atomic with unknown operation %0d", op);
    found = -1;
    if (io_atomic_of.exists(requester)) begin
      found = io_atomic_of[requester];
      io_atomic_of.delete(requester);
      if (!io_ops.exists(found)) found = -1;
    end
    if (found >= 0) begin
      entry = io_ops[found];
      if (entry.addr != addr || entry.op != op || entry.dw != dw || entry.operand != operand ||
          entry.compare != compare) begin
        return $sformatf("atomic at %h from requester %0d finished with the record of another",
                         addr, requester);
      end
    end else begin
      entry = '{op: AtomAdd, default: '0};
      entry.atomic = 1;
      entry.requester = requester;
      entry.line = line;
      entry.stream = -1;
      entry.addr = addr;
      entry.op = op;
      entry.dw = dw;
      entry.operand = operand;
      entry.compare = compare;
      found = io_add(entry);
    end
    if (!reply_poison) begin
      logic [63:0] width_mask;
      int          twin;
      width_mask = dw ? '1 : 64'hFFFF_FFFF;
      twin = -1;
      if (io_ops[found].committed) begin
        if (!io_batch_narrow(found, atomic_reply, 1'b0) &&
            (io_ops[found].old_value & width_mask) !== (atomic_reply & width_mask))
          twin = io_twin_of(found, atomic_reply);
      end else if (!io_place_atomic(found, atomic_reply)) begin
        twin = io_twin_of(found, atomic_reply);
      end
      if (twin >= 0) found = io_trade(found, twin);
    end else if (io_ops[found].committed) begin
      void'(io_batch_narrow(found, atomic_reply, 1'b1));
    end
    io_batch_leave(found);
    if (!io_ops[found].committed) io_commit(found);
    entry = io_ops[found];
    io_ops.delete(found);
    old_value = entry.old_value;
    io_atomics++;
    problem = "";
    if (reply_poison && !entry.old_maybe) begin
      problem = $sformatf("atomic at %h answered poisoned, but its line was not poisoned", addr);
    end
    if (!reply_poison && entry.old_must) begin
      problem = $sformatf("atomic at %h on a poisoned line answered without poison", addr);
    end
    if (!reply_poison && golden[line].must_poison) begin
      problem = $sformatf("atomic at %h answered unpoisoned, but its line was lost with a disabled core",
                          addr);
    end
    if (reply_poison) begin
      golden[line].unknown = 1;
      io_set_must(line, 2'b11);
    end
    return problem;
  endfunction

  // ===========================================================================
  // Batches of commits
  // ===========================================================================

  // A delivery that shows several pending operations applied, or an atomic
  // whose CompData shows others applied before it, commits them in the first
  // order found. Every other order of the same operations that reaches the
  // same line state is kept as a candidate, and the CompData of each atomic
  // of the batch then drops the candidates that disagree with its old value.

  function bit io_same_state(io_state_t first, io_state_t second);
    return first.value === second.value && first.maybe == second.maybe &&
        first.unknown == second.unknown && first.must == second.must;
  endfunction

  // A racing I/O read may see the line between two operations of any order
  function void io_note_state(line_addr_t line, io_state_t state, int unsigned applied[$]);
    io_view_t view;
    if (!io_watchers.exists(line)) return;
    view.value   = state.value;
    view.version = golden[line].version;
    view.maybe   = state.maybe;
    view.unknown = state.unknown;
    view.must    = state.must;
    foreach (io_watchers[line][watch]) begin
      view.incomplete = !io_has_required(line, applied, io_watch_at(watch));
      io_views[watch][line].push_back(view);
    end
  endfunction

  function bit io_order_fits(line_addr_t line, int unsigned order[$], int last, io_state_t start,
                             io_state_t goal);
    io_state_t   state;
    logic [63:0] old_value;
    logic [63:0] width_mask;
    bit          old_maybe;
    bit          old_must;
    state = start;
    foreach (order[index]) begin
      state = io_step(state, io_ops[order[index]], old_value, old_maybe, old_must);
    end
    if (last >= 0) begin
      width_mask = io_ops[last].dw ? '1 : 64'hFFFF_FFFF;
      state = io_step(state, io_ops[last], old_value, old_maybe, old_must);
      if ((old_value & width_mask) !== (atomic_reply & width_mask)) return 0;
    end
    return io_same_state(state, goal);
  endfunction

  // Orders of the set, with the writes of one stream kept in their order
  function void io_orders(line_addr_t line, ref int unsigned set[$], input int last,
                          input io_state_t start, input io_state_t goal,
                          ref int unsigned order[$], ref int unsigned orders[$],
                          ref int unsigned budget);
    if (order.size() == set.size()) begin
      if (io_order_fits(line, order, last, start, goal)) begin
        foreach (order[index]) orders.push_back(order[index]);
      end
      return;
    end
    if (budget == 0 || orders.size() >= IoBatchOrders * set.size()) return;
    budget--;
    foreach (set[index]) begin
      bit blocked;
      if (set[index] inside {order}) continue;
      blocked = 0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (!(set[earlier] inside {order}) && !io_ops[set[index]].atomic &&
            !io_ops[set[earlier]].atomic && io_ops[set[earlier]].stream == io_ops[set[index]].stream)
          blocked = 1;
      end
      if (blocked || !io_may_go(line, set[index], order)) continue;
      order.push_back(set[index]);
      io_orders(line, set, last, start, goal, order, orders, budget);
      void'(order.pop_back());
    end
  endfunction

  // Called before the first order is committed. The set is taken in pending
  // order, so that the stream rule can be applied to it.
  function void io_batch(line_addr_t line, int unsigned first[$], int last);
    int unsigned set    [$];
    int unsigned order  [$];
    int unsigned orders [$];
    int unsigned atoms  [$];
    int unsigned budget;
    int unsigned count;
    int unsigned batch;
    io_state_t   start;
    io_state_t   goal;
    logic [63:0] old_value;
    bit          old_maybe;
    bit          old_must;
    if (first.size() < 2) return;
    foreach (io_pending[line][index]) begin
      if (io_pending[line][index] inside {first}) set.push_back(io_pending[line][index]);
    end
    start = io_state_now(line);
    goal = start;
    foreach (first[index]) goal = io_step(goal, io_ops[first[index]], old_value, old_maybe, old_must);
    if (last >= 0) goal = io_step(goal, io_ops[last], old_value, old_maybe, old_must);
    budget = IoSearchBudget;
    io_orders(line, set, last, start, goal, order, orders, budget);
    count = orders.size() / set.size();

    // Intermediate values of every candidate, for open I/O reads and for
    // stale copies that reach memory later
    for (int candidate = 0; candidate < count; candidate++) begin
      io_state_t       state;
      longint unsigned digest;
      int unsigned     applied[$];
      state = start;
      for (int step = 0; step + ((last >= 0) ? 0 : 1) < set.size(); step++) begin
        applied.push_back(orders[candidate*set.size()+step]);
        state = io_step(state, io_ops[orders[candidate*set.size()+step]], old_value, old_maybe,
                        old_must);
        io_note_state(line, state, applied);
        digest = crw_digest(state.value);
        if (!versions[line].exists(digest)) versions[line][digest] = golden[line].version + step + 1;
      end
    end

    foreach (first[index]) if (io_ops[first[index]].atomic) atoms.push_back(first[index]);
    if (count < 2 || atoms.size() == 0) return;
    batch = io_next_batch++;
    io_batches++;
    io_batch_atoms[batch] = atoms;

    // the committed order is candidate 0
    for (int candidate = -1; candidate < int'(count); candidate++) begin
      io_state_t   state;
      logic [63:0] olds   [int unsigned];
      bit          maybes [int unsigned];
      bit          musts  [int unsigned];
      bit          same;
      same = (candidate >= 0);
      for (int step = 0; step < set.size() && candidate >= 0; step++) begin
        if (orders[candidate*set.size()+step] != first[step]) same = 0;
      end
      if (same) continue;
      state = start;
      for (int step = 0; step < set.size(); step++) begin
        int unsigned handle;
        handle = (candidate < 0) ? first[step] : orders[candidate*set.size()+step];
        state = io_step(state, io_ops[handle], old_value, old_maybe, old_must);
        olds[handle] = old_value;
        maybes[handle] = old_maybe;
        musts[handle] = old_must;
      end
      foreach (atoms[index]) begin
        io_batch_old[batch].push_back(olds[atoms[index]]);
        io_batch_maybe[batch].push_back(maybes[atoms[index]]);
        io_batch_must[batch].push_back(musts[atoms[index]]);
      end
    end
    foreach (atoms[index]) io_batch_of[atoms[index]] = batch;
  endfunction

  function void io_batch_leave(int unsigned handle);
    int unsigned batch;
    int unsigned atoms;
    int          slot;
    if (!io_batch_of.exists(handle)) return;
    batch = io_batch_of[handle];
    io_batch_of.delete(handle);
    atoms = io_batch_atoms[batch].size();
    slot  = -1;
    foreach (io_batch_atoms[batch][index]) if (io_batch_atoms[batch][index] == handle) slot = index;
    if (slot < 0) return;
    for (int entry = int'(io_batch_old[batch].size()) - int'(atoms) + slot; entry >= 0;
         entry -= int'(atoms)) begin
      io_batch_old[batch].delete(entry);
      io_batch_maybe[batch].delete(entry);
      io_batch_must[batch].delete(entry);
    end
    io_batch_atoms[batch].delete(slot);
    if (io_batch_atoms[batch].size() == 0) begin
      io_batch_atoms.delete(batch);
      io_batch_old.delete(batch);
      io_batch_maybe.delete(batch);
      io_batch_must.delete(batch);
    end
  endfunction

  // Keeps the candidates in which the atomic returned the reply (every
  // candidate for a poisoned reply) and takes its old value and poison rules
  // from them; returns 0 when none is left
  function bit io_batch_narrow(int unsigned handle, logic [63:0] reply, logic reply_poison);
    int unsigned batch;
    int unsigned atoms;
    int unsigned count;
    int          slot;
    int          kept  [$];
    logic [63:0] width_mask;
    if (!io_batch_of.exists(handle)) return 0;
    batch = io_batch_of[handle];
    atoms = io_batch_atoms[batch].size();
    count = io_batch_old[batch].size() / atoms;
    slot  = -1;
    foreach (io_batch_atoms[batch][index]) if (io_batch_atoms[batch][index] == handle) slot = index;
    if (slot < 0) return 0;
    width_mask = io_ops[handle].dw ? '1 : 64'hFFFF_FFFF;
    for (int candidate = 0; candidate < count; candidate++) begin
      if (reply_poison ||
          (io_batch_old[batch][candidate*atoms+slot] & width_mask) === (reply & width_mask))
        kept.push_back(candidate);
    end
    if (kept.size() == 0) return 0;
    if (kept[0] != 0) io_batch_reorders++;

    io_ops[handle].old_value = io_batch_old[batch][kept[0]*atoms+slot];
    io_ops[handle].old_maybe = 0;
    io_ops[handle].old_must  = 1;
    foreach (kept[index]) begin
      if (io_batch_maybe[batch][kept[index]*atoms+slot]) io_ops[handle].old_maybe = 1;
      if (!io_batch_must[batch][kept[index]*atoms+slot]) io_ops[handle].old_must = 0;
    end

    for (int candidate = int'(count) - 1; candidate >= 0; candidate--) begin
      if (candidate inside {kept}) continue;
      for (int entry = candidate * int'(atoms) + int'(atoms) - 1; entry >= candidate * int'(atoms);
           entry--) begin
        io_batch_old[batch].delete(entry);
        io_batch_maybe[batch].delete(entry);
        io_batch_must[batch].delete(entry);
      end
    end

    // the other atomics follow the first candidate left
    foreach (io_batch_atoms[batch][index]) begin
      int unsigned other;
      other = io_batch_atoms[batch][index];
      if (other == handle || !io_ops.exists(other)) continue;
      io_ops[other].old_value = io_batch_old[batch][index];
      io_ops[other].old_maybe = io_batch_maybe[batch][index];
      io_ops[other].old_must  = io_batch_must[batch][index];
    end
    io_batch_leave(handle);
    return 1;
  endfunction

  // ===========================================================================
  // Evidence from deliveries
  // ===========================================================================

  function bit io_match(line_t value, line_t expected, line_be_t mask);
    for (int index = 0; index < LineBytes; index++) begin
      if (mask[index] && value[index*8+:8] !== expected[index*8+:8]) return 0;
    end
    return 1;
  endfunction

  // Depth-first search over the orders of the pending operations of a line,
  // at most depth long. Writes of one stream keep their order, so each step
  // tries the oldest open operation of every stream, and an operation
  // accepted after the B of a pending write comes after it. The order must
  // hold every write whose B came before the cutoff.
  function bit io_search(line_addr_t line, line_t base, line_t value, line_be_t mask,
                         longint unsigned cutoff, int unsigned depth, ref int unsigned order[$],
                         ref int unsigned budget);
    logic   [63:0] old_value;
    longint        tried     [$];
    if (order.size() > 0 && io_match(value, base, mask) && io_has_required(line, order, cutoff))
      return 1;
    if (order.size() >= depth || budget == 0) return 0;
    budget--;
    foreach (io_pending[line][index]) begin
      int unsigned handle;
      longint      stream;
      handle = io_pending[line][index];
      stream = io_ops[handle].atomic ? -1 - longint'(handle) : io_ops[handle].stream;
      if (handle inside {order} || stream inside {tried}) continue;
      tried.push_back(stream);
      if (!io_may_go(line, handle, order)) continue;
      order.push_back(handle);
      if (io_search(line, io_apply(base, io_ops[handle], old_value), value, mask, cutoff, depth,
                    order, budget))
        return 1;
      void'(order.pop_back());
    end
    return 0;
  endfunction

  // A delivery that matches the line only with pending operations applied
  // commits the shortest order that explains it, so that an operation it
  // cannot show stays pending; returns 1 when the data is accounted for.
  // Writes whose B came before the cutoff must be in the line.
  function bit io_resolve_masked(line_addr_t line, line_t value, line_be_t mask,
                                 longint unsigned cutoff);
    int unsigned order  [$];
    int unsigned empty  [$];
    int unsigned budget;
    bit          found;
    touch(line);
    if (io_match(value, golden[line].value, mask) && io_has_required(line, empty, cutoff)) return 1;
    if (!io_pending.exists(line)) return 0;
    budget = IoSearchBudget;
    found  = 0;
    for (int depth = 1; depth <= IoOrderDepth && !found && budget > 0; depth++) begin
      order.delete();
      found = io_search(line, golden[line].value, value, mask, cutoff, depth, order, budget);
    end
    if (!found) return 0;
    io_batch(line, order, -1);
    foreach (order[index]) io_commit(order[index]);
    io_commits_early += order.size();
    return 1;
  endfunction

  // A pending write of the line that carries poison
  function bit io_pending_poison(line_addr_t line);
    if (!io_pending.exists(line)) return 0;
    foreach (io_pending[line][index]) begin
      if (io_ops[io_pending[line][index]].poison != 2'b00) return 1;
    end
    return 0;
  endfunction

  // Hook of check_delivery and check_mem_write
  function string io_resolve(line_addr_t line, line_t value, logic [1:0] poison, bit delivery);
    logic [1:0] must;
    touch(line);
    io_epoch++;
    if (poison == 2'b00 && io_pending.exists(line))
      void'(io_resolve_masked(line, value, '1, delivery ? io_epoch : 0));
    if (!delivery) return "";
    must = io_must_of(line);
    if ((must & ~poison) != 2'b00) begin
      return $sformatf(
          "line %h delivered with poison %b, but it was stored poisoned on beats %b",
          line,
          poison,
          must
      );
    end
    return "";
  endfunction

  // An atomic whose CompData comes before any delivery shows where it was
  // applied: other pending operations of the line may have gone first
  function bit io_order_atomic(int unsigned handle, line_t base, int unsigned depth,
                               ref int unsigned order[$], ref int unsigned budget);
    logic       [63:0] old_value;
    logic       [63:0] width_mask;
    longint            tried      [$];
    line_addr_t        line;
    line = io_ops[handle].line;
    width_mask = io_ops[handle].dw ? '1 : 64'hFFFF_FFFF;
    void'(io_apply(base, io_ops[handle], old_value));
    if ((old_value & width_mask) === (atomic_reply & width_mask) && io_may_go(line, handle, order))
      return 1;
    if (order.size() >= depth || budget == 0) return 0;
    budget--;
    foreach (io_pending[line][index]) begin
      int unsigned other;
      longint      stream;
      other  = io_pending[line][index];
      stream = io_ops[other].atomic ? -1 - longint'(other) : io_ops[other].stream;
      if (other == handle || other inside {order} || stream inside {tried}) continue;
      tried.push_back(stream);
      if (!io_may_go(line, other, order)) continue;
      order.push_back(other);
      if (io_order_atomic(handle, io_apply(base, io_ops[other], old_value), depth, order, budget))
        return 1;
      void'(order.pop_back());
    end
    return 0;
  endfunction

  // The shortest order of other pending operations that gives the atomic its reply
  function bit io_place_atomic(int unsigned handle, logic [63:0] reply);
    int unsigned order  [$];
    int unsigned budget;
    line_addr_t  line;
    bit          found;
    line = io_ops[handle].line;
    budget = IoSearchBudget;
    atomic_reply = reply;
    found = 0;
    for (int depth = 0; depth <= IoOrderDepth && !found && budget > 0; depth++) begin
      order.delete();
      found = io_order_atomic(handle, golden[line].value, depth, order, budget);
    end
    if (!found) return 0;
    io_batch(line, order, int'(handle));
    foreach (order[index]) io_commit(order[index]);
    io_commits_early += order.size();
    io_commit(handle);
    return 1;
  endfunction

  // Reset loses every operation in flight
  function void io_forget();
    io_ops.delete();
    io_pending.delete();
    io_must.delete();
    io_atomic_of.delete();
    io_views.delete();
    io_watchers.delete();
    io_watch_epoch.delete();
    io_batch_of.delete();
    io_batch_atoms.delete();
    io_batch_old.delete();
    io_batch_maybe.delete();
    io_batch_must.delete();
  endfunction
