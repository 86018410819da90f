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
  } io_view_t;

  localparam int unsigned IoOrderDepth = 20;
  localparam int unsigned IoSearchBudget = 2000;

  io_op_t                 io_ops[int unsigned];
  int unsigned            io_pending           [line_addr_t] [$];
  io_must_t               io_must              [line_addr_t];
  int unsigned            io_atomic_of         [    longint];
  int unsigned            io_next_op;
  io_view_t               io_views[int unsigned]              [line_addr_t] [$];
  bit                     io_watchers[line_addr_t]            [int unsigned];
  int unsigned            io_next_watch;
  logic            [63:0] atomic_reply;
  longint unsigned        io_commits;
  longint unsigned        io_commits_early;
  longint unsigned        io_atomics;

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
    io_view_t view;
    touch(line);
    view.value   = golden[line].value;
    view.version = golden[line].version;
    view.maybe   = golden[line].maybe_poison;
    view.unknown = golden[line].unknown;
    view.must    = io_must_of(line);
    return view;
  endfunction

  function int unsigned io_watch_begin();
    return io_next_watch++;
  endfunction

  function void io_watch_line(int unsigned watch, line_addr_t line);
    if (io_views.exists(watch) && io_views[watch].exists(line)) return;
    io_views[watch][line].push_back(io_view_now(line));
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
  endfunction

  // Called by every change of a line, so that a read open across several
  // changes in one cycle sees each of them
  function void io_note(line_addr_t line);
    io_view_t view;
    if (!io_watchers.exists(line)) return;
    view = io_view_now(line);
    foreach (io_watchers[line][watch]) io_views[watch][line].push_back(view);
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

  // At the B: earlier writes of the stream to the line come first
  function void io_write_end(int unsigned handle);
    io_op_t op;
    if (!io_ops.exists(handle)) return;
    op = io_ops[handle];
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
        if ((io_ops[found].old_value & width_mask) !== (atomic_reply & width_mask))
          twin = io_twin_of(found, atomic_reply);
      end else if (!io_place_atomic(found, atomic_reply)) begin
        twin = io_twin_of(found, atomic_reply);
      end
      if (twin >= 0) found = io_trade(found, twin);
    end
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
  // Evidence from deliveries
  // ===========================================================================

  function bit io_match(line_t value, line_t expected, line_be_t mask);
    for (int index = 0; index < LineBytes; index++) begin
      if (mask[index] && value[index*8+:8] !== expected[index*8+:8]) return 0;
    end
    return 1;
  endfunction

  // Depth-first search over the orders of the pending operations of a line.
  // Writes of one stream keep their order, so each step tries the oldest
  // open operation of every stream.
  function bit io_search(line_addr_t line, line_t base, line_t value, line_be_t mask,
                         ref int unsigned order[$], ref int unsigned budget);
    logic   [63:0] old_value;
    longint        tried     [$];
    if (order.size() > 0 && io_match(value, base, mask)) return 1;
    if (order.size() >= IoOrderDepth || budget == 0) return 0;
    budget--;
    foreach (io_pending[line][index]) begin
      int unsigned handle;
      longint      stream;
      handle = io_pending[line][index];
      stream = io_ops[handle].atomic ? -1 - longint'(handle) : io_ops[handle].stream;
      if (handle inside {order} || stream inside {tried}) continue;
      tried.push_back(stream);
      order.push_back(handle);
      if (io_search(line, io_apply(base, io_ops[handle], old_value), value, mask, order, budget))
        return 1;
      void'(order.pop_back());
    end
    return 0;
  endfunction

  // A delivery that matches the line only with pending operations applied
  // commits them in the order found; returns 1 when the data is accounted for
  function bit io_resolve_masked(line_addr_t line, line_t value, line_be_t mask);
    int unsigned order  [$];
    int unsigned budget;
    touch(line);
    if (io_match(value, golden[line].value, mask)) return 1;
    if (!io_pending.exists(line)) return 0;
    budget = IoSearchBudget;
    if (!io_search(line, golden[line].value, value, mask, order, budget)) return 0;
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
    if (poison == 2'b00 && io_pending.exists(line)) void'(io_resolve_masked(line, value, '1));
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
  function bit io_order_atomic(int unsigned handle, line_t base, ref int unsigned order[$],
                               ref int unsigned budget);
    logic       [63:0] old_value;
    logic       [63:0] width_mask;
    longint            tried      [$];
    line_addr_t        line;
    line = io_ops[handle].line;
    width_mask = io_ops[handle].dw ? '1 : 64'hFFFF_FFFF;
    void'(io_apply(base, io_ops[handle], old_value));
    if ((old_value & width_mask) === (atomic_reply & width_mask)) return 1;
    if (order.size() >= IoOrderDepth || budget == 0) return 0;
    budget--;
    foreach (io_pending[line][index]) begin
      int unsigned other;
      longint      stream;
      other  = io_pending[line][index];
      stream = io_ops[other].atomic ? -1 - longint'(other) : io_ops[other].stream;
      if (other == handle || other inside {order} || stream inside {tried}) continue;
      tried.push_back(stream);
      order.push_back(other);
      if (io_order_atomic(handle, io_apply(base, io_ops[other], old_value), order, budget))
        return 1;
      void'(order.pop_back());
    end
    return 0;
  endfunction

  function bit io_place_atomic(int unsigned handle, logic [63:0] reply);
    int unsigned order  [$];
    int unsigned budget;
    line_addr_t  line;
    line = io_ops[handle].line;
    budget = IoSearchBudget;
    atomic_reply = reply;
    if (!io_order_atomic(handle, golden[line].value, order, budget)) return 0;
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
  endfunction
