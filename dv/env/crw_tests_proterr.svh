// =============================================================================
// crw_tests_proterr.svh : Protocol error records and maintenance on shared lines
// =============================================================================

class crw_tests_proterr extends crw_tests_rules;
  // Tracker indexes of the full build
  localparam int unsigned WbFirst      = 32;
  localparam int unsigned AckFirst     = 48;
  localparam int unsigned UnusedFirst  = 56;

  // An error is counted within 32 cycles of its detection, and a message
  // takes at most Transit cycles from its port to its slice
  localparam int unsigned RecordWait   = 2 * (LogLatency + Transit);

  // Bound on a request that must complete on an idle block
  localparam int unsigned DoneLimit    = 4000;

  // Sizes of the build under test
`ifdef CRW_TB_CFG
  localparam int unsigned BuildTimeout = crw_pkg::`CRW_TB_CFG.SnpTimeout;
  localparam int unsigned BuildLlcSets = crw_pkg::`CRW_TB_CFG.LlcSets;
`else
  localparam int unsigned BuildTimeout = crw_pkg::CrwCfgFull.SnpTimeout;
  localparam int unsigned BuildLlcSets = crw_pkg::CrwCfgFull.LlcSets;
`endif

  // Macros of include/crw_regs.h, as name, parameters and body
  string           header_body   [string];
  string           header_params [string][$];

  function new(crw_env env, crw_tests tests);
    super.new(env, tests);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "prot_undefined_opcode":      prot_undefined_opcode();
      "prot_wrong_source":          prot_wrong_source();
      "prot_stray_compack":         prot_stray_compack();
      "prot_stray_wdata":           prot_stray_wdata();
      "mnt_clean_inv_shared_dirty": mnt_clean_inv_shared_dirty();
      "readonce_forward_and_home":  readonce_forward_and_home();
      default:                      found = 0;
    endcase
  endtask

  // ===========================================================================
  // Register header
  // ===========================================================================

  // The record is read by the names and formulas that software compiles
  // from the header, so the header is parsed at run time rather than copied
  function void read_header();
    int fd;
    string line;
    fd = $fopen("include/crw_regs.h", "r");
    if (fd == 0) begin
      sb.fail("test", "cannot open include/crw_regs.h");
      return;
    end
    while ($fgets(line, fd) > 0) define_line(line);
    $fclose(fd);
    if (header_body.num() == 0) sb.fail("test", "include/crw_regs.h holds no #define");
  endfunction

  static function string add(string text, byte c);
    return $sformatf("%s%c", text, c);
  endfunction

  static function bit contains(int unsigned list[$], int unsigned value);
    foreach (list[index]) if (list[index] == value) return 1;
    return 0;
  endfunction

  static function bit ident_char(byte c, bit first);
    return (c >= "A" && c <= "Z") || (c >= "a" && c <= "z") || c == "_" ||
        (!first && c >= "0" && c <= "9");
  endfunction

  function void define_line(string line);
    int pos;
    string name;
    string body;
    string params[$];
    if (line.len() < 8 || line.substr(0, 7) != "#define ") return;
    pos = 8;
    while (pos < line.len() && line.getc(pos) == " ") pos++;
    name = "";
    while (pos < line.len() && ident_char(
        line.getc(pos), name.len() == 0
    )) begin
      name = add(name, line.getc(pos));
      pos++;
    end
    if (pos < line.len() && line.getc(pos) == "(") begin
      string param;
      param = "";
      pos++;
      while (pos < line.len() && line.getc(
          pos
      ) != ")") begin
        if (line.getc(pos) == ",") begin
          params.push_back(param);
          param = "";
        end else if (line.getc(pos) != " ") begin
          param = add(param, line.getc(pos));
        end
        pos++;
      end
      params.push_back(param);
      pos++;
    end
    body = "";
    for (; pos < line.len(); pos++) begin
      if (line.getc(pos) inside {"\n", "\r"}) break;
      body = add(body, line.getc(pos));
    end
    header_body[name]   = body;
    header_params[name] = params;
  endfunction

  // One pass that replaces every macro name by its parenthesized body, with
  // its arguments substituted; numbers lose their u suffix
  function string expand(string text, output bit changed);
    string result;
    int pos;
    changed = 0;
    result = "";
    pos = 0;
    while (pos < text.len()) begin
      byte c;
      c = text.getc(pos);
      if (ident_char(c, 1'b1)) begin
        string name;
        string body;
        string args [$];
        name = "";
        while (pos < text.len() && ident_char(
            text.getc(pos), 1'b0
        )) begin
          name = add(name, text.getc(pos));
          pos++;
        end
        if (!header_body.exists(name)) begin
          sb.fail("test", $sformatf("include/crw_regs.h defines no %s", name));
          return "0";
        end
        if (header_params[name].size() > 0) begin
          string arg;
          int depth;
          while (pos < text.len() && text.getc(pos) == " ") pos++;
          pos++;
          depth = 0;
          arg   = "";
          while (pos < text.len() && !(depth == 0 && text.getc(
              pos
          ) == ")")) begin
            if (text.getc(pos) == "(") depth++;
            if (text.getc(pos) == ")") depth--;
            if (depth == 0 && text.getc(pos) == ",") begin
              args.push_back(arg);
              arg = "";
            end else begin
              arg = add(arg, text.getc(pos));
            end
            pos++;
          end
          args.push_back(arg);
          pos++;
        end
        body = substitute(header_body[name], header_params[name], args);
        result = {result, "(", body, ")"};
        changed = 1;
      end else if (c >= "0" && c <= "9") begin
        while (pos < text.len() && (ident_char(
            text.getc(pos), 1'b0
        ))) begin
          if (text.getc(pos) != "u") result = add(result, text.getc(pos));
          pos++;
        end
      end else begin
        result = add(result, c);
        pos++;
      end
    end
    return result;
  endfunction

  function string substitute(string body, string params[$], string args[$]);
    string result;
    int pos;
    result = "";
    pos = 0;
    while (pos < body.len()) begin
      if (ident_char(body.getc(pos), 1'b1)) begin
        string name;
        bit replaced;
        name = "";
        while (pos < body.len() && ident_char(
            body.getc(pos), 1'b0
        )) begin
          name = add(name, body.getc(pos));
          pos++;
        end
        replaced = 0;
        foreach (params[index]) begin
          if (params[index] == name && index < args.size()) begin
            result   = {result, "(", args[index], ")"};
            replaced = 1;
          end
        end
        if (!replaced) result = {result, name};
      end else if (body.getc(pos) >= "0" && body.getc(pos) <= "9") begin
        while (pos < body.len() && ident_char(
            body.getc(pos), 1'b0
        )) begin
          result = add(result, body.getc(pos));
          pos++;
        end
      end else begin
        result = add(result, body.getc(pos));
        pos++;
      end
    end
    return result;
  endfunction

  static function int unsigned precedence(string op);
    if (op == "*") return 3;
    if (op == "+") return 2;
    if (op == "<<") return 1;
    return 0;
  endfunction

  static function longint unsigned apply(string op, longint unsigned left, longint unsigned right);
    if (op == "*") return left * right;
    if (op == "+") return left + right;
    return left << right;
  endfunction

  // Numbers, +, * and << with parentheses, which is all the header uses
  function longint unsigned evaluate(string text);
    longint unsigned values[$];
    string ops[$];
    int pos;
    pos = 0;
    while (pos < text.len()) begin
      byte c;
      c = text.getc(pos);
      if (c == " ") begin
        pos++;
      end else if (c >= "0" && c <= "9") begin
        string number;
        longint unsigned value;
        number = "";
        while (pos < text.len() && ident_char(
            text.getc(pos), 1'b0
        )) begin
          number = add(number, text.getc(pos));
          pos++;
        end
        if (number.len() > 2 && (number.substr(0, 1) == "0x" || number.substr(0, 1) == "0X"))
          void'($sscanf(number.substr(2, number.len() - 1), "%h", value));
        else void'($sscanf(number, "%d", value));
        values.push_back(value);
      end else if (c == "(") begin
        ops.push_back("(");
        pos++;
      end else if (c == ")") begin
        while (ops.size() > 0 && ops[$] != "(") begin
          longint unsigned right;
          right = values.pop_back();
          values.push_back(apply(ops.pop_back(), values.pop_back(), right));
        end
        if (ops.size() > 0) void'(ops.pop_back());
        pos++;
      end else begin
        string op;
        if (c == "<" && pos + 1 < text.len() && text.getc(pos + 1) == "<") begin
          op = "<<";
          pos += 2;
        end else if (c inside {"+", "*"}) begin
          op = add("", c);
          pos++;
        end else begin
          sb.fail("test", $sformatf("include/crw_regs.h: cannot evaluate '%s'", text));
          return 0;
        end
        while (ops.size() > 0 && precedence(
            ops[$]
        ) >= precedence(
            op
        )) begin
          longint unsigned right;
          right = values.pop_back();
          values.push_back(apply(ops.pop_back(), values.pop_back(), right));
        end
        ops.push_back(op);
      end
    end
    while (ops.size() > 0) begin
      longint unsigned right;
      right = values.pop_back();
      values.push_back(apply(ops.pop_back(), values.pop_back(), right));
    end
    if (values.size() != 1) begin
      sb.fail("test", $sformatf("include/crw_regs.h: cannot evaluate '%s'", text));
      return 0;
    end
    return values[0];
  endfunction

  // Value of a header expression such as "CRW_ERR_COUNT_OFFSET(3, CRW_ERR_SRC_PROT)"
  function longint unsigned hdr(string text);
    bit changed;
    if (header_body.num() == 0) read_header();
    for (int pass = 0; pass < 16; pass++) begin
      text = expand(text, changed);
      if (!changed) break;
    end
    return evaluate(text);
  endfunction

  function longint unsigned hdr_n(string name, int unsigned index);
    return hdr($sformatf("%s(%0d)", name, index));
  endfunction

  // Field of a register value by the header's _MASK and _SHIFT names
  function int unsigned field(reg_data_t value, string name);
    return int'((longint'(value) & hdr({name, "_MASK"})) >> hdr({name, "_SHIFT"}));
  endfunction

  task read_hdr(string text, output reg_data_t value);
    read_reg(reg_addr_t'(hdr(text)), value);
  endtask

  // ===========================================================================
  // Error record checks
  // ===========================================================================

  typedef int unsigned counts_t[NumErrSrc];

  task read_counts(int unsigned slice, output counts_t ue, output counts_t ce);
    for (int source = 0; source < NumErrSrc; source++) begin
      reg_data_t value;
      read_hdr($sformatf("CRW_ERR_COUNT_OFFSET(%0d, %0d)", slice, source), value);
      ue[source] = field(value, "CRW_ERR_COUNT_UE");
      ce[source] = field(value, "CRW_ERR_COUNT_CE");
    end
  endtask

  // Free the record of every slice and clear IRQ_STATUS, then mark the slice's
  // interrupt bits unknown in the model so that the irq monitor waits for them
  task clear_all(int unsigned slice);
    for (int index = 0; index < MaxSlices; index++) begin
      write(reg_addr_t'(hdr_n("CRW_ERR_STATUS_OFFSET", index)), reg_data_t'(hdr(
            "CRW_ERR_STATUS_VALID_MASK")), "record cleared");
    end
    write(reg_addr_t'(hdr("CRW_IRQ_STATUS_OFFSET")), 32'hFFFF_FFFF, "IRQ_STATUS cleared");
    regs.expect_event(slice);
  endtask

  // One protocol error of the given code in the slice's record, with or
  // without its address, the slice's UE count of the protocol source up by
  // ue_min to ue_max, every other count unchanged, no other record valid and
  // IRQ_STATUS holding UNCORR[slice] alone
  task expect_prot_record(int unsigned slice, bit addr_valid, addr_t addr, int unsigned code,
                          counts_t ue_before, counts_t ce_before, int unsigned ue_min,
                          int unsigned ue_max, string what);
    reg_data_t   status;
    reg_data_t   value;
    counts_t     ue;
    counts_t     ce;
    string       problems;
    int unsigned prot;
    prot = int'(hdr("CRW_ERR_SRC_PROT"));
    problems = "";
    read_hdr($sformatf("CRW_ERR_STATUS_OFFSET(%0d)", slice), status);
    if (field(status, "CRW_ERR_STATUS_VALID") != 1) problems = {problems, " VALID clear,"};
    if (field(status, "CRW_ERR_STATUS_SRC") != prot)
      problems = {problems, $sformatf(" SRC %0d,", field(status, "CRW_ERR_STATUS_SRC"))};
    if (field(status, "CRW_ERR_STATUS_SEV") != hdr("CRW_ERR_SEV_CONTAINED"))
      problems = {problems, $sformatf(" SEV %0d,", field(status, "CRW_ERR_STATUS_SEV"))};
    if (field(status, "CRW_ERR_STATUS_OVERFLOW") != 0) problems = {problems, " OVERFLOW set,"};
    if (field(status, "CRW_ERR_STATUS_ADDR_VALID") != addr_valid)
      problems = {
        problems, $sformatf(" ADDR_VALID %0d,", field(status, "CRW_ERR_STATUS_ADDR_VALID"))
      };
    if (addr_valid) begin
      reg_data_t high;
      read_hdr($sformatf("CRW_ERR_ADDR_LO_OFFSET(%0d)", slice), value);
      read_hdr($sformatf("CRW_ERR_ADDR_HI_OFFSET(%0d)", slice), high);
      if (value != addr[31:0] || field(high, "CRW_ERR_ADDR_HI_ADDR") != int'(addr[47:32]))
        problems = {problems, $sformatf(" ERR_ADDR %h_%h,", high[15:0], value)};
    end
    read_hdr($sformatf("CRW_ERR_SYND_OFFSET(%0d)", slice), value);
    if (field(value, "CRW_ERR_SYND_SYND") != code)
      problems = {problems, $sformatf(" SYND %0d,", field(value, "CRW_ERR_SYND_SYND"))};
    read_counts(slice, ue, ce);
    for (int source = 0; source < NumErrSrc; source++) begin
      int unsigned grew;
      grew = ue[source] - ue_before[source];
      if (source == prot && (grew < ue_min || grew > ue_max))
        problems = {problems, $sformatf(" UE count of source %0d up by %0d,", source, grew)};
      if (source != prot && grew != 0)
        problems = {problems, $sformatf(" UE count of source %0d up by %0d,", source, grew)};
      if (ce[source] != ce_before[source])
        problems = {problems, $sformatf(" CE count of source %0d changed,", source)};
    end
    for (int other = 0; other < MaxSlices; other++) begin
      if (other == slice) continue;
      read_hdr($sformatf("CRW_ERR_STATUS_OFFSET(%0d)", other), value);
      if (field(value, "CRW_ERR_STATUS_VALID") != 0)
        problems = {problems, $sformatf(" slice %0d logged ERR_STATUS %h,", other, value)};
    end
    read_hdr("CRW_IRQ_STATUS_OFFSET", value);
    if (value != reg_data_t'(hdr_n("CRW_IRQ_UNCORR_BIT", slice)))
      problems = {problems, $sformatf(" IRQ_STATUS %h,", value)};
    if (problems != "") begin
      sb.fail("test", $sformatf(
              "%s: expected a protocol error with code %0d%s in slice %0d, seen ERR_STATUS %h:%s",
              what,
              code,
              addr_valid ? $sformatf(
                  " at %h", addr
              ) : " without address",
              slice,
              status,
              problems.substr(
                  0, problems.len() - 2
              )
              ));
    end
  endtask

  // ===========================================================================
  // Request helpers
  // ===========================================================================

  // Waits for a request or a line to finish, or stops the test with the case
  task wait_bounded(int unsigned core, line_addr_t line, int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (env.cores[core].line_busy(
        line
    ) && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.cores[core].line_busy(line)) begin
      int unsigned index;
      index = env.cores[core].line_txn[line];
      sb.fail("test", $sformatf(
              "%s: core%0d %s of line %h still open after %0d cycles (phase %s)",
              what,
              core,
              env.cores[core].txns[index].op.name(),
              line,
              limit,
              env.cores[core].txns[index].phase.name()
              ));
      env.finish();
    end
  endtask

  // A request that the home must answer with an error Comp and nothing else
  task probe(int unsigned core, req_op_e op, line_addr_t line, string what);
    int index;
    rsp_flit_t comp;
    longint unsigned served;
    served = env.cores[core].probe_served;
    index  = env.cores[core].probe_request(op, line);
    issue(index >= 0, what);
    wait_bounded(core, line, DoneLimit, what);
    if (env.cores[core].probe_served != served) return;
    if (!env.cores[core].probe_comp.exists(index)) begin
      sb.fail("test", $sformatf("%s: no Comp", what));
      return;
    end
    comp = env.cores[core].probe_comp[index];
    env.cores[core].probe_comp.delete(index);
    if (comp.err != RespErr || comp.state != StI || comp.src != slice_node(3'(crw_slice_of(line))))
      sb.fail("test", $sformatf(
              "%s: Comp with err %s state %s from node %0d, expected RespErr, I, node %0d",
              what,
              comp.err.name(),
              crw_state_name(
                  comp.state
              ),
              comp.src,
              slice_node(
                  3'(crw_slice_of(line))
              )
              ));
  endtask

  // A core reads the line unique, stores, and a second core reads it
  task line_still_served(int unsigned core, int unsigned other, line_addr_t line, string what);
    issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_bounded(core, line, DoneLimit, {what, ", later ReadUnique of the line"});
    issue(env.cores[other].read_shared(line) >= 0, "ReadShared");
    wait_bounded(other, line, DoneLimit, {what, ", later ReadShared of the line"});
  endtask

  // Every REQ credit of the core is back once it is idle
  task credits_back(int unsigned core, string what);
    env.wait_cycles(20);
    if (env.cores[core].req_credits != cfg.home_req_depth)
      sb.fail("test", $sformatf(
              "%s: core%0d holds %0d REQ credits when idle, expected %0d",
              what,
              core,
              env.cores[core].req_credits,
              cfg.home_req_depth
              ));
  endtask

  // ===========================================================================
  // Undefined opcodes
  // ===========================================================================

  // REQ opcodes 9 to 15 from cores 0 to 15, one slice each: an error Comp,
  // the credit back, and a protocol error with code 1 and the address
  task prot_undefined_opcode();
    start();
    sb.max_errors = 40;
    for (int op = 9; op < 16; op++) begin
      for (int pick = 0; pick < 2; pick++) begin
        int unsigned core;
        int unsigned slice;
        line_addr_t line;
        counts_t ue;
        counts_t ce;
        string what;
        core  = (op * 2 + pick) % MaxCores;
        slice = (op + pick * 3) % MaxSlices;
        line  = env.line_in_slice(slice);
        what  = $sformatf("REQ opcode %0d from core%0d to slice %0d", op, core, slice);
        clear_all(slice);
        read_counts(slice, ue, ce);
        probe(core, req_op_e'(op), line, what);
        env.wait_cycles(RecordWait);
        expect_prot_record(slice, 1'b1, crw_line_addr(line), int'(hdr("CRW_ERR_SYND_PROT_OPCODE")),
                           ue, ce, 1, 1, what);
        credits_back(core, what);
        line_still_served(core, (core + 5) % MaxCores, line, what);
      end
    end
    clear_all(0);
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Requests not allowed from a core
  // ===========================================================================

  // ReadOnce, WriteUniqueFull and WriteUniquePtl from cores. None is served
  // (no CompData, no DBID), each ends with an error Comp and a protocol error
  // with code 1 and the address, and every tracker of the slice is free
  // afterwards, which a full general pool, a full writeback pool and I/O
  // reads then show.
  task prot_wrong_source();
    req_op_e ops[3];
    int unsigned slices[$];
    start();
    sb.max_errors = 40;
    ops = '{ReqReadOnce, ReqWriteUniquePtl, ReqWriteUniqueFull};
    foreach (ops[pick]) begin
      for (int round = 0; round < 4; round++) begin
        int unsigned core;
        int unsigned slice;
        line_addr_t line;
        counts_t ue;
        counts_t ce;
        string what;
        core  = (pick * 5 + round * 4) % MaxCores;
        slice = (pick * 3 + round) % MaxSlices;
        line  = env.line_in_slice(slice);
        if (round == 3) begin
          // a line that the LLC and another core hold, so a served request would snoop
          issue(env.cores[(core+1)%MaxCores].read_shared(line) >= 0, "ReadShared");
          wait_bounded((core + 1) % MaxCores, line, DoneLimit, "ReadShared before the request");
        end
        what = $sformatf("%s from core%0d to slice %0d", ops[pick].name(), core, slice);
        clear_all(slice);
        read_counts(slice, ue, ce);
        probe(core, ops[pick], line, what);
        env.wait_cycles(RecordWait);
        expect_prot_record(slice, 1'b1, crw_line_addr(line), int'(hdr("CRW_ERR_SYND_PROT_OPCODE")),
                           ue, ce, 1, 1, what);
        credits_back(core, what);
        if (round == 3) env.cores[(core+1)%MaxCores].evict_all();
        line_still_served((core + 2) % MaxCores, (core + 3) % MaxCores, line, what);
        slices.push_back(slice);
      end
    end
    clear_all(0);
    env.drain();

    // full pools of each slice that took such requests
    for (int slice = 0; slice < MaxSlices; slice++) begin
      if (!contains(slices, slice)) continue;
      full_pools(slice);
    end
    env.drain();
    env.readback();
  endtask

  // Every general tracker, every writeback tracker and both I/O trackers of
  // each bridge in one slice, at once on an idle block, with no Retry
  task full_pools(int unsigned slice);
    longint unsigned retries_before;
    longint unsigned retries_after;
    line_addr_t wb_lines[$];
    string what;
    what = $sformatf("full pools of slice %0d", slice);
    for (int index = 0; index < CrwCfgFull.TrkWb; index++) begin
      wb_lines.push_back(env.line_in_slice(slice));
      issue(env.cores[8+index].read_unique(wb_lines[index], 1'b1) >= 0, "ReadUnique");
    end
    foreach (wb_lines[index]) wait_bounded(8 + index, wb_lines[index], DoneLimit, what);
    retries_before = 0;
    foreach (env.cores[core]) retries_before += env.cores[core].retries;
    env.mems[slice].extra_latency = 300;
    for (int index = 0; index < CrwCfgFull.TrkGen; index++)
      issue(env.cores[index%8].read_shared(env.line_in_slice(slice)) >= 0, "ReadShared");
    foreach (wb_lines[index])
      issue(env.cores[8+index].write_back(wb_lines[index]) >= 0, "WriteBack");
    for (int port = 0; port < MaxIo; port++) begin
      for (int index = 0; index < 2; index++)
      env.ios[port].read(6'(index), crw_line_addr(env.line_in_slice(slice)), 2, 1'b1);
    end
    env.wait_cycles(200);
    env.mems[slice].extra_latency = 0;
    begin
      int unsigned waited;
      waited = 0;
      while (!env.idle() && waited < DoneLimit) begin
        @(posedge env.vif.clk);
        waited++;
      end
      if (!env.idle()) begin
        sb.fail("test", $sformatf("%s: requests still open after %0d cycles", what, DoneLimit));
        env.finish();
      end
    end
    retries_after = 0;
    foreach (env.cores[core]) retries_after += env.cores[core].retries;
    if (retries_after != retries_before)
      sb.fail("test", $sformatf(
              "%s: %0d of %0d general and %0d writeback requests were retried, so a tracker was held",
              what,
              retries_after - retries_before,
              CrwCfgFull.TrkGen,
              CrwCfgFull.TrkWb
              ));
  endtask

  // ===========================================================================
  // Stray CompAck and WriteData
  // ===========================================================================

  function rsp_flit_t stray_ack(int unsigned core, int unsigned slice, int unsigned dbid);
    rsp_flit_t rsp;
    rsp = '0;
    rsp.op = RspCompAck;
    rsp.src = node_id_t'(core);
    rsp.tgt = slice_node(3'(slice));
    rsp.txn = txn_id_t'(200 + dbid);
    rsp.dbid = dbid_t'(dbid);
    rsp.state = StI;
    return rsp;
  endfunction

  // CompAcks with the unused indexes 56 to 63, then CompAcks with the index
  // of a CompAck-wait entry while another entry of the slice holds a read
  // whose own CompAck is held back. Each is a protocol error with code 3 and
  // no address, and the held read still ends on its own CompAck.
  task prot_stray_compack();
    localparam int unsigned Holder = 3;
    localparam int unsigned Waiter = 4;
    start();
    sb.max_errors = 40;
    for (int dbid = UnusedFirst; dbid < 64; dbid++) begin
      int unsigned core;
      int unsigned slice;
      counts_t ue;
      counts_t ce;
      string what;
      core = (dbid * 3) % MaxCores;
      slice = dbid % MaxSlices;
      what =
          $sformatf("CompAck with unused index %0d from core%0d to slice %0d", dbid, core, slice);
      clear_all(slice);
      read_counts(slice, ue, ce);
      env.cores[core].push_rsp(stray_ack(core, slice, dbid), -1);
      env.wait_cycles(RecordWait);
      expect_prot_record(slice, 1'b0, '0, int'(hdr("CRW_ERR_SYND_PROT_UNEXPECTED")), ue, ce, 1, 1,
                         what);
    end

    for (int round = 0; round < 4; round++) begin
      int unsigned slice;
      line_addr_t line;
      line_addr_t queued;
      int index;
      int unsigned held;
      slice = (round * 5 + 1) % MaxSlices;
      line = env.line_in_slice(slice);
      queued = line;

      // a read of the slice waits for its CompAck in a CompAck-wait entry
      env.cores[Holder].ack_extra = 1000;
      index = env.cores[Holder].read_shared(line);
      issue(index >= 0, "ReadShared");
      tests.wait_ack_pending(Holder);
      held = env.cores[Holder].txns[index].done_dbid;
      if (held < AckFirst || held >= UnusedFirst)
        sb.fail("test", $sformatf(
                "the read of line %h completed with index %0d, not a CompAck-wait entry", line, held
                ));
      issue(env.cores[Waiter].read_unique(queued, 1'b1) >= 0, "ReadUnique");

      for (int step = 0; step < 2; step++) begin
        int unsigned dbid;
        int unsigned core;
        counts_t ue;
        counts_t ce;
        string what;
        dbid = AckFirst + (held - AckFirst + 1 + step * 3) % (UnusedFirst - AckFirst);
        core = (round + step * 5 + 6) % MaxCores;
        what = $sformatf(
            "CompAck with index %0d of a CompAck-wait entry holding no read, core%0d to slice %0d",
            dbid,
            core,
            slice
        );
        clear_all(slice);
        read_counts(slice, ue, ce);
        if (env.cores[Holder].txns[index].phase != crw_core_bfm::TxAckWait)
          sb.fail("test", $sformatf("%s: core%0d's CompAck left before the case", what, Holder));
        env.cores[core].push_rsp(stray_ack(core, slice, dbid), -1);
        env.wait_cycles(RecordWait);
        expect_prot_record(slice, 1'b0, '0, int'(hdr("CRW_ERR_SYND_PROT_UNEXPECTED")), ue, ce, 1, 1,
                           what);
      end
      if (!env.cores[Waiter].line_busy(queued))
        sb.fail("test", $sformatf(
                "core%0d's ReadUnique of line %h completed before core%0d's CompAck was sent",
                Waiter,
                queued,
                Holder
                ));

      // the held read ends on its own CompAck, which lets the queued one go
      env.cores[Holder].txns[index].ack_cycle = sb.cycle;
      env.cores[Holder].ack_extra = 0;
      wait_bounded(Holder, line, DoneLimit, "held read");
      wait_bounded(Waiter, queued, DoneLimit, "ReadUnique behind the held read");
      if (env.cores[Holder].state_of(line) != StI)
        sb.fail("test", $sformatf("core%0d still holds line %h after the ReadUnique", Holder, line
                ));
    end
    clear_all(0);
    env.drain();
    env.readback();
  endtask

  // Two-beat WriteData to writeback trackers that sent no DBID, on an idle
  // pool and beside a WriteBack whose WriteData is held back. Each is a
  // protocol error with code 3 and no address; the WriteBack's own data
  // and every line stay correct.
  task prot_stray_wdata();
    localparam int unsigned Writer = 2;
    start();
    sb.max_errors = 40;
    for (int round = 0; round < 8; round++) begin
      int unsigned core;
      int unsigned slice;
      int unsigned dbid;
      line_addr_t wb_line;
      int wb_index;
      counts_t ue;
      counts_t ce;
      string what;
      line_t data;
      core = (round * 7 + 1) % MaxCores;
      if (core == Writer) core++;
      slice = (round * 3) % MaxSlices;
      dbid = WbFirst + (round * 5) % CrwCfgFull.TrkWb;
      wb_index = -1;
      if (round >= 4) begin
        // a WriteBack of the slice that has its DBID and holds its WriteData
        wb_line = env.line_in_slice(slice);
        issue(env.cores[Writer].read_unique(wb_line, 1'b1) >= 0, "ReadUnique");
        wait_bounded(Writer, wb_line, DoneLimit, "ReadUnique before the WriteBack");
        env.cores[Writer].wdata_extra = 3000;
        wb_index = env.cores[Writer].write_back(wb_line);
        issue(wb_index >= 0, "WriteBack");
        while (env.cores[Writer].txns[wb_index].phase != crw_core_bfm::TxDataOut)
        @(posedge env.vif.clk);
        if (env.cores[Writer].txns[wb_index].done_dbid == dbid_t'(dbid))
          dbid = WbFirst + (dbid - WbFirst + 1) % CrwCfgFull.TrkWb;
      end
      what = $sformatf("WriteData to writeback tracker %0d without DBID, core%0d to slice %0d",
                       dbid, core, slice);
      if (round >= 4) what = {what, ", beside a WriteBack"};
      clear_all(slice);
      read_counts(slice, ue, ce);
      for (int beat = 0; beat < 2; beat++)
      data[beat*BeatWidth+:BeatWidth] = {8{32'hDEAD_0000 | 32'(round * 2 + beat)}};
      env.cores[core].push_dat(DatWriteData, slice_node(3'(slice)), txn_id_t'(210 + round),
                               dbid_t'(dbid), StI, data, 2'b00, 1'b0, -1, 1'b0, '1);
      env.wait_cycles(RecordWait);

      // One message of two beats; the specification does not say whether
      // it counts once or per beat
      expect_prot_record(slice, 1'b0, '0, int'(hdr("CRW_ERR_SYND_PROT_UNEXPECTED")), ue, ce, 1, 2,
                         what);
      if (wb_index >= 0) begin
        env.cores[Writer].txns[wb_index].ack_cycle = sb.cycle;
        env.cores[Writer].wdata_extra = 0;
        wait_bounded(Writer, wb_line, DoneLimit, "held WriteBack");
        line_still_served((Writer + 5) % MaxCores, (Writer + 6) % MaxCores, wb_line, what);
      end

      // WriteBacks that take the trackers next must place their own data
      for (int index = 0; index < CrwCfgFull.TrkWb; index++) begin
        line_addr_t  line;
        int unsigned writer;
        writer = 8 + index;
        line   = env.line_in_slice(slice);
        issue(env.cores[writer].read_unique(line, 1'b1) >= 0, "ReadUnique");
        wait_bounded(writer, line, DoneLimit, "ReadUnique");
        issue(env.cores[writer].write_back(line) >= 0, "WriteBack");
      end
      env.wait_idle();
    end
    clear_all(0);
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Maintenance on a line shared by two cores and dirty in the LLC
  // ===========================================================================

  // Core a reads the line unique and stores, core b reads it shared, so a
  // forwards with a copy. Both hold S, the filter records no owner, and the
  // LLC holds the only current data, which memory does not have yet.
  task shared_dirty(int unsigned a, int unsigned b, line_addr_t line, string what);
    int unsigned slice;
    longint unsigned forwards;
    slice = crw_slice_of(line);
    forwards = env.cores[a].forwards;
    issue(env.cores[a].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_bounded(a, line, DoneLimit, what);
    issue(env.cores[b].read_shared(line) >= 0, "ReadShared");
    wait_bounded(b, line, DoneLimit, what);
    if (env.cores[a].state_of(line) != StS || env.cores[b].state_of(line) != StS)
      sb.fail("test", $sformatf(
              "%s: cores %0d and %0d hold line %h in %s and %s, expected S and S",
              what,
              a,
              b,
              line,
              crw_state_name(
                  env.cores[a].state_of(line)
              ),
              crw_state_name(
                  env.cores[b].state_of(line)
              )
              ));
    if (env.cores[a].forwards == forwards)
      sb.fail("test", $sformatf("%s: core%0d never forwarded", what, a));
    if (env.mems[slice].peek(line) === env.ref_model.value_of(line))
      sb.fail("test", $sformatf("%s: memory already holds the stored data of line %h", what, line));
  endtask

  // An LLC set of the slice that no line of the test uses yet, so that the
  // first line installed in it takes way 0. The set is drawn from a list of
  // the free ones, and the test stops when there is none, because a draw
  // repeated until a set is free spins without a cycle passing once the
  // lines of the test cover every set, where the watchdog cannot end it.
  function int unsigned empty_set(int unsigned slice, string what);
    bit          taken[int unsigned];
    int unsigned free [$];
    foreach (env.used_lines[line]) if (crw_slice_of(line) == slice) taken[llc_set_of(line)] = 1;
    for (int unsigned set = 0; set < BuildLlcSets; set++)
    if (!taken.exists(set)) free.push_back(set);
    if (free.size() == 0) begin
      sb.fail("test", $sformatf(
              "%s: every LLC set of slice %0d holds a line of the test", what, slice));
      env.finish();
      return 0;
    end
    return free[rng.below(free.size())];
  endfunction

  static function int unsigned llc_set_of(line_addr_t line);
    return int'(line % BuildLlcSets);
  endfunction

  function bit shares_set(line_addr_t lines[$], line_addr_t line);
    int unsigned slice;
    int unsigned set;
    slice = crw_slice_of(line);
    set   = llc_set_of(line);
    foreach (lines[index])
    if (crw_slice_of(lines[index]) == slice && llc_set_of(lines[index]) == set) return 1;
    return 0;
  endfunction

  // One command on one shared dirty line, then the checks of its effect:
  // memory current, the cores' states, the snoops sent and whether the LLC
  // still holds the line (a read by a third core reaches memory or not)
  task clean_shared_line(mnt_op_e op, int unsigned a, int unsigned b, int unsigned reader,
                         line_addr_t line, int unsigned way, string what);
    int unsigned slice;
    longint unsigned mark;
    bit range;
    bit invalidates;
    core_vec_t snooped;
    int unsigned reads;
    line_addr_t one[$];
    slice = crw_slice_of(line);
    range = op inside {MntCleanRange, MntCleanInvRange};
    invalidates = op inside {MntCleanInvRange, MntCleanInvSetWay};
    mark = sb.cycle;
    if (range) mnt_setup_range(line, line);
    else
      write(reg_addr_t'(hdr("CRW_MNT_SETWAY_OFFSET")), reg_data_t'((slice << hdr(
            "CRW_MNT_SETWAY_SLICE_SHIFT")) | (way << hdr("CRW_MNT_SETWAY_WAY_SHIFT")) | (llc_set_of(
            line) << hdr("CRW_MNT_SETWAY_SET_SHIFT"))), "MNT_SETWAY");
    mnt_start(op);
    mnt_wait(what);

    one.push_back(line);
    check_memory(one, what);
    snooped = coh.snooped_any(line, mark);
    if (op == MntCleanInvRange) begin
      coh.expect_vec(coh.snooped(line, SnpInvalidate, mark), core_vec_t'((1 << a) | (1 << b)), {
                     what, ": SnpInvalidate"});
      coh.expect_vec(snooped, core_vec_t'((1 << a) | (1 << b)), {what, ": snooped cores"});
    end else begin
      // no owner is recorded, and a set/way command leaves the cores alone
      coh.expect_vec(snooped, '0, {what, ": snooped cores"});
    end
    for (int pick = 0; pick < 2; pick++) begin
      int unsigned core;
      moesi_e expected;
      core = pick == 0 ? a : b;
      expected = (op == MntCleanInvRange) ? StI : StS;
      if (env.cores[core].state_of(line) != expected)
        sb.fail("test", $sformatf(
                "%s: core%0d holds line %h in %s, expected %s",
                what,
                core,
                line,
                crw_state_name(
                    env.cores[core].state_of(line)
                ),
                crw_state_name(
                    expected
                )
                ));
    end
    reads = reads_of(line);
    issue(env.cores[reader].read_shared(line) >= 0, "ReadShared");
    wait_bounded(reader, line, DoneLimit, what);
    expect_eq(reads_of(line) - reads, invalidates ? 1 : 0, $sformatf(
              "%s: memory reads of the line by a later ReadShared", what));
  endtask

  // CLEAN_INV_RANGE, CLEAN_RANGE, CLEAN_SETWAY and CLEAN_INV_SETWAY on lines
  // shared by two cores and dirty in the LLC, then 40 such commands while
  // cores 0 to 7 run traffic on lines of their own
  task mnt_clean_inv_shared_dirty();
    mnt_op_e    ops     [4];
    line_addr_t commands[$];
    start();
    log_all_cores();
    ops = '{MntCleanInvRange, MntCleanRange, MntCleanSetWay, MntCleanInvSetWay};
    foreach (ops[pick]) begin
      int unsigned slice;
      line_addr_t line;
      string what;
      slice = (pick * 3 + 2) % MaxSlices;
      line  = env.line_in_set(slice, empty_set(slice, ops[pick].name()));
      what  = $sformatf("%s on line %h shared by cores 12 and 13", ops[pick].name(), line);
      shared_dirty(12, 13, line, what);
      clean_shared_line(ops[pick], 12, 13, 14, line, 0, what);
      env.drain();
    end

    // Command lines take free sets first, and traffic lines keep out of them
    for (int index = 0; index < 40; index++) begin
      int unsigned slice;
      slice = (index * 5 + 1) % MaxSlices;
      commands.push_back(env.line_in_set(slice, empty_set(slice, $sformatf("command %0d", index))));
    end
    tests.private_pools(24, 0);
    for (int core = 8; core < MaxCores; core++) env.cores[core].pool.delete();
    foreach (env.cores[core]) begin
      for (int index = env.cores[core].pool.size() - 1; index >= 0; index--)
      if (shares_set(commands, env.cores[core].pool[index])) env.cores[core].pool.delete(index);
    end
    env.traffic(1);
    for (int index = 0; index < 40; index++) begin
      int unsigned a;
      int unsigned b;
      line_addr_t line;
      mnt_op_e op;
      string what;
      line = commands[index];
      a = 8 + index % 4;
      b = 12 + (index / 4) % 4;
      op = ops[index%4];
      what = $sformatf(
          "command %0d under traffic, %s on line %h shared by cores %0d and %0d",
          index,
          op.name(),
          line,
          a,
          b
      );
      shared_dirty(a, b, line, what);
      clean_shared_line(op, a, b, 8 + (index + 1) % 4, line, 0, what);
      void'(env.cores[a].silent_drop(line));
      void'(env.cores[b].silent_drop(line));
      void'(env.cores[8+(index+1)%4].silent_drop(line));
    end
    env.drain();
    env.readback();
  endtask

  function void log_all_cores();
    foreach (env.cores[core]) env.cores[core].log_snoops = 1;
  endfunction

  // ===========================================================================
  // ReadOnce forwarded as its snoop times out
  // ===========================================================================

  // Owner core a holds the line E or M. A bridge reads it with one AXI read,
  // and a answers the SnpOnce with CompData (state I) to the bridge and
  // SnpResp, fwded 1, 65 to 72 cycles after the snoop arrived, around the
  // time the snoop times out. Where it has timed out (SNP_DISABLE[a] set)
  // the bridge gets the forward and the home's own CompData, which is
  // poisoned after a silent owner, and must return the line once: OKAY with
  // the owner's data, or SLVERR with RUSER set. Reads of the same AXI ID and
  // of others that follow at once must return their own data.
  task readonce_forward_and_home();
    int unsigned timed_out;
    start();
    sb.max_errors = 40;
    timed_out = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned owner;
      int unsigned port;
      int unsigned slice;
      int unsigned delay;
      axi_id_t id;
      line_addr_t line;
      longint unsigned seen_before;
      longint unsigned r_before;
      longint unsigned arrived;
      int unsigned done_before;
      reg_data_t disabled;
      string what;
      owner = round;
      port = round % MaxIo;
      slice = (round * 3 + 1) % MaxSlices;
      delay = BuildTimeout + 1 + round * (BuildTimeout / 64);
      id = axi_id_t'(round + 1);
      line = env.line_in_slice(slice);
      what = $sformatf(
          "ReadOnce of line %h by bridge %0d, owner core%0d answering %0d cycles after the SnpOnce",
          line,
          port,
          owner,
          delay
      );
      sb.info(what);
      issue(env.cores[owner].read_unique(line, round % 2 == 1) >= 0, "ReadUnique");
      wait_bounded(owner, line, DoneLimit, what);
      regs.expect_event(slice);
      seen_before = env.cores[owner].snoops_seen;
      r_before = env.ios[port].r_seen;
      done_before = env.ios[port].done_q.size();
      env.cores[owner].snoop_extra = delay;
      env.ios[port].read(id, crw_line_addr(line), 2, 1'b1);

      // reads that follow at once, on the same ID and on another, in the same slice
      env.ios[port].read(id, crw_line_addr(env.line_in_slice(slice)), 2, 1'b1);
      env.ios[port].read(axi_id_t'(id + 16), crw_line_addr(env.line_in_slice(slice)), 2, 1'b1);
      env.ios[port].read(id, crw_line_addr(env.line_in_slice((slice + 1) % MaxSlices)), 2, 1'b1);
      while (env.cores[owner].snoops_seen == seen_before) @(posedge env.vif.clk);
      arrived = sb.cycle;

      // From the earliest timeout on the read may be served poisoned
      while (sb.cycle < arrived + BuildTimeout - 4) @(posedge env.vif.clk);
      env.ref_model.lost_line(line, 1'b0);
      while (env.cores[owner].snp_q.size() > 0 || env.cores[owner].dat_q.size() > 0 ||
             env.cores[owner].rsp_q.size() > 0)
      @(posedge env.vif.clk);
      env.cores[owner].snoop_extra = 0;
      begin
        int unsigned waited;
        waited = 0;
        while (!env.ios[port].idle() && waited < DoneLimit) begin
          @(posedge env.vif.clk);
          waited++;
        end
        if (!env.ios[port].idle()) begin
          sb.fail("test", $sformatf("%s: reads still open after %0d cycles", what, DoneLimit));
          env.finish();
        end
      end
      env.wait_cycles(300);
      expect_eq(env.ios[port].r_seen - r_before, 8, {what, ": R beats of four two-beat reads"});
      expect_eq(env.ios[port].done_q.size() - done_before, 4, {what, ": reads completed"});

      // A snoop that timed out has set the owner's SNP_DISABLE bit
      read_hdr("CRW_SNP_DISABLE_OFFSET", disabled);
      if (disabled & reg_data_t'(hdr_n("CRW_SNP_DISABLE_CORE_BIT", owner))) begin
        timed_out++;
        sb.info($sformatf("%s: the snoop timed out", what));
        regs.snoop_disabled(owner);
        env.disable_core(owner);
        env.cores[owner].abandon(1'b1);
      end else begin
        sb.info($sformatf("%s: the answer was in time", what));
      end

      // later reads of the bridge, the line itself included
      r_before = env.ios[port].r_seen;
      env.ios[port].read(id, crw_line_addr(line), 2, 1'b1);
      for (int index = 0; index < 3; index++)
      env.ios[port].read(axi_id_t'(id + 8 * index), crw_line_addr(env.line_in_slice(slice)), 2,
                         1'b1);
      env.wait_idle();
      env.wait_cycles(100);
      expect_eq(env.ios[port].r_seen - r_before, 8, {what, ": R beats of the later reads"});
    end
    sb.info($sformatf("%0d of 8 snoops timed out", timed_out));
    if (timed_out == 0) sb.fail("test", "no snoop timed out, so the case was not exercised");
    env.drain();
    env.readback();
  endtask
endclass
