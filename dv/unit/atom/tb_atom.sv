// =============================================================================
// tb_atom.sv : Atomic ALU and merge unit test against a byte-level reference
// =============================================================================

module tb_atom;

  import crw_pkg::*;

  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle;
  int unsigned     errors;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic        in_valid;
  logic        in_ready;
  logic        in_merge;
  dbid_t       in_trk;
  line_t       in_line;
  logic        in_poison;
  atom_op_e    in_op;
  logic        in_dw;
  logic [5:0]  in_offset;
  line_t       in_wdata;
  line_be_t    in_be;
  logic [1:0]  in_wpoison;
  logic        out_valid;
  logic        out_ready;
  logic        out_merge;
  dbid_t       out_trk;
  line_t       out_line;
  logic        out_poison;
  logic        out_write;
  beat_t       out_old;
  beat_be_t    out_old_be;
  logic        out_old_poison;
  logic        out_misaligned;
  logic        out_bad_op;

  crw_atom #(
      .Cfg(CrwCfgFull)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_merge_i      (in_merge),
      .in_trk_i        (in_trk),
      .in_line_i       (in_line),
      .in_poison_i     (in_poison),
      .in_op_i         (in_op),
      .in_dw_i         (in_dw),
      .in_offset_i     (in_offset),
      .in_wdata_i      (in_wdata),
      .in_be_i         (in_be),
      .in_wpoison_i    (in_wpoison),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_merge_o     (out_merge),
      .out_trk_o       (out_trk),
      .out_line_o      (out_line),
      .out_poison_o    (out_poison),
      .out_write_o     (out_write),
      .out_old_o       (out_old),
      .out_old_be_o    (out_old_be),
      .out_old_poison_o(out_old_poison),
      .out_misaligned_o(out_misaligned),
      .out_bad_op_o    (out_bad_op)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef struct {
    bit              merge;
    logic [5:0]      trk;
    logic [7:0]      old_bytes[64];
    bit              poison;
    int unsigned     op;
    bit              dw;
    int unsigned     offset;
    logic [7:0]      wbytes[64];
    bit              be[64];
    bit              wpoison[2];
  } stim_t;

  typedef struct {
    bit          merge;
    logic [5:0]  trk;
    line_t       line;
    bit          poison;
    bit          write;
    beat_t       old;
    beat_be_t    old_be;
    bit          old_poison;
    bit          misaligned;
    bit          bad_op;
    string       what;
  } expect_t;

  expect_t expected[$];

  int unsigned op_count[10][2];
  int unsigned cas_pass;
  int unsigned cas_fail;
  int unsigned misaligned_count;
  int unsigned bad_op_count;
  int unsigned merge_count;
  int unsigned junk_merge_count;
  int unsigned poison_count;
  int unsigned edge_count;
  int unsigned offset_seen[16][2];
  int unsigned checked;

  function automatic longint unsigned bytes_value(logic [7:0] bytes[64], int unsigned at,
                                                  int unsigned count);
    longint unsigned value;
    value = 0;
    for (int k = count - 1; k >= 0; k--) value = (value << 8) | bytes[at+k];
    return value;
  endfunction

  function automatic expect_t reference(stim_t s);
    expect_t e;
    int unsigned width_bytes;
    longint unsigned mask;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned compare;
    longint unsigned result;
    longint signed old_signed;
    longint signed operand_signed;
    logic [7:0] new_bytes[64];
    e.merge      = s.merge;
    e.trk        = s.trk;
    e.old        = '0;
    e.old_be     = '0;
    e.old_poison = 0;
    e.misaligned = 0;
    e.bad_op     = 0;
    e.write      = 1;
    new_bytes    = s.old_bytes;
    if (s.merge) begin
      e.poison = s.poison;
      for (int b = 0; b < 64; b++) if (s.be[b]) new_bytes[b] = s.wbytes[b];
      for (int half = 0; half < 2; half++) begin
        bit any;
        any = 0;
        for (int b = 0; b < 32; b++) if (s.be[32*half+b]) any = 1;
        if (any && s.wpoison[half]) e.poison = 1;
      end
      e.what = "merge";
    end else begin
      width_bytes  = s.dw ? 8 : 4;
      mask         = s.dw ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
      e.poison     = s.poison;
      e.misaligned = (s.offset % width_bytes) != 0;
      e.bad_op     = s.op > 9;
      e.what       = $sformatf("op %0d dw %0d offset %0d", s.op, s.dw, s.offset);
      if (e.misaligned || e.bad_op) begin
        e.write  = 0;
      end else begin
        old_value = bytes_value(s.old_bytes, s.offset, width_bytes);
        operand   = bytes_value(s.wbytes, 0, width_bytes);
        compare   = bytes_value(s.wbytes, width_bytes, width_bytes);
        if (s.dw) begin
          old_signed     = old_value;
          operand_signed = operand;
        end else begin
          old_signed     = longint'(int'(old_value[31:0]));
          operand_signed = longint'(int'(operand[31:0]));
        end
        case (s.op)
          0: result = (old_value + operand) & mask;
          1: result = old_value & operand;
          2: result = old_value | operand;
          3: result = old_value ^ operand;
          4: result = operand;
          5: result = (old_value == compare) ? operand : old_value;
          6: result = (operand_signed < old_signed) ? operand : old_value;
          7: result = (operand_signed > old_signed) ? operand : old_value;
          8: result = (operand < old_value) ? operand : old_value;
          default: result = (operand > old_value) ? operand : old_value;
        endcase
        for (int k = 0; k < width_bytes; k++) new_bytes[s.offset+k] = result[8*k+:8];
        e.old        = beat_t'(old_value);
        e.old_be     = s.dw ? 32'h0000_00FF : 32'h0000_000F;
        e.old_poison = s.poison;
      end
    end
    for (int b = 0; b < 64; b++) e.line[8*b+:8] = new_bytes[b];
    return e;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned num_requests;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned merge_pct;
  int unsigned misalign_pct;
  int unsigned bad_op_pct;
  int unsigned poison_pct;
  int unsigned edge_pct;
  int unsigned merge_junk_pct;

  function automatic longint unsigned edge_value(bit dw);
    longint unsigned values[8];
    values = '{64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000,
               64'h0000_0000_7FFF_FFFF, 64'h0000_0000_8000_0000, 64'h1, 64'h0000_0000_FFFF_FFFF};
    return dw ? values[$urandom_range(0, 7)] : (values[$urandom_range(0, 7)] & 64'hFFFF_FFFF);
  endfunction

  function automatic stim_t make_stim();
    stim_t s;
    int unsigned width_bytes;
    s.trk     = 6'($urandom);
    s.poison  = $urandom_range(0, 99) < poison_pct;
    s.merge   = $urandom_range(0, 99) < merge_pct;
    for (int b = 0; b < 64; b++) begin
      s.old_bytes[b] = 8'($urandom);
      s.wbytes[b]    = 8'($urandom);
      s.be[b]        = 0;
    end
    s.wpoison[0] = $urandom_range(0, 99) < poison_pct;
    s.wpoison[1] = $urandom_range(0, 99) < poison_pct;
    s.op     = $urandom_range(0, 9);
    s.dw     = $urandom_range(0, 1);
    s.offset = 0;
    if (s.merge) begin
      int unsigned style;
      style = $urandom_range(0, 3);
      for (int b = 0; b < 64; b++) begin
        case (style)
          0: s.be[b] = $urandom_range(0, 1);
          1: s.be[b] = (b < 32);
          2: s.be[b] = $urandom_range(0, 9) == 0;
          default: s.be[b] = $urandom_range(0, 9) != 0;
        endcase
      end

      // A merge ignores the atomic fields, so undefined codes and odd offsets must change nothing
      if (merge_junk_pct > 0) begin
        if ($urandom_range(0, 99) < merge_junk_pct) begin
          s.op     = $urandom_range(10, 15);
          s.offset = $urandom_range(0, 63) | 1;
        end
      end
      return s;
    end
    if ($urandom_range(0, 99) < bad_op_pct) s.op = $urandom_range(10, 15);
    width_bytes = s.dw ? 8 : 4;
    s.offset = width_bytes * $urandom_range(0, 64 / width_bytes - 1);
    if ($urandom_range(0, 99) < misalign_pct) s.offset = $urandom_range(0, 63) | 1;
    if ($urandom_range(0, 99) < edge_pct && s.offset + width_bytes <= 64) begin
      longint unsigned old_value;
      longint unsigned operand;
      old_value = edge_value(s.dw);
      operand   = edge_value(s.dw);
      if ($urandom_range(0, 3) == 0) operand = old_value;
      for (int k = 0; k < width_bytes; k++) begin
        s.old_bytes[s.offset+k] = old_value[8*k+:8];
        s.wbytes[k]             = operand[8*k+:8];
      end
      edge_count++;
    end
    // Compare-swap with an equal compare value half the time
    if (s.op == 5 && $urandom_range(0, 1) == 0 && s.offset + width_bytes <= 64) begin
      for (int k = 0; k < width_bytes; k++) s.wbytes[width_bytes+k] = s.old_bytes[s.offset+k];
    end
    return s;
  endfunction

  function automatic void count_stim(stim_t s, expect_t e);
    if (s.merge && s.op > 9) junk_merge_count++;
    if (s.merge) merge_count++;
    else if (e.misaligned) misaligned_count++;
    else if (e.bad_op) bad_op_count++;
    else begin
      int unsigned width_bytes;
      width_bytes = s.dw ? 8 : 4;
      op_count[s.op][s.dw]++;
      offset_seen[s.offset/4][s.dw]++;
      if (s.op == 5) begin
        if (bytes_value(s.old_bytes, s.offset, width_bytes) ==
            bytes_value(s.wbytes, width_bytes, width_bytes)) cas_pass++;
        else cas_fail++;
      end
    end
    if (e.poison) poison_count++;
  endfunction

  // ===========================================================================
  // Drive and check
  // ===========================================================================

  int unsigned sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      sent = 0;
    end else begin
      if (in_valid && in_ready) begin
        in_valid <= 1'b0;
      end
      if ((!in_valid || in_ready) && sent < num_requests && $urandom_range(0, 99) < valid_pct) begin
        stim_t s;
        expect_t e;
        s = make_stim();
        e = reference(s);
        count_stim(s, e);
        expected.push_back(e);
        sent++;
        in_valid   <= 1'b1;
        in_merge   <= s.merge;
        in_trk     <= s.trk;
        in_poison  <= s.poison;
        in_op      <= atom_op_e'(s.op);
        in_dw      <= s.dw;
        in_offset  <= 6'(s.offset);
        in_wpoison <= {s.wpoison[1], s.wpoison[0]};
        for (int b = 0; b < 64; b++) begin
          in_line[8*b+:8]  <= s.old_bytes[b];
          in_wdata[8*b+:8] <= s.wbytes[b];
          in_be[b]         <= s.be[b];
        end
      end
      out_ready <= $urandom_range(0, 99) < ready_pct;

      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          fail("output with no request");
        end else begin
          expect_t e;
          e = expected.pop_front();
          checked++;
          if (out_trk != e.trk) fail($sformatf("%s: tracker %0d, expected %0d", e.what, out_trk, e.trk));
          if (out_merge != e.merge) fail($sformatf("%s: merge flag", e.what));
          if (out_misaligned != e.misaligned) fail($sformatf("%s: misaligned flag %0d", e.what, out_misaligned));
          if (out_bad_op != e.bad_op) fail($sformatf("%s: bad op flag %0d", e.what, out_bad_op));
          if (out_write != e.write) fail($sformatf("%s: write flag %0d", e.what, out_write));
          if (e.write && out_line != e.line) fail($sformatf("%s: line %h, expected %h", e.what, out_line, e.line));
          if (e.write && out_poison != e.poison) fail($sformatf("%s: poison %0d", e.what, out_poison));
          if (!e.merge && e.write) begin
            if (out_old != e.old) fail($sformatf("%s: old value %h, expected %h", e.what, out_old, e.old));
            if (out_old_be != e.old_be) fail($sformatf("%s: old byte enables %h", e.what, out_old_be));
            if (out_old_poison != e.old_poison) fail($sformatf("%s: CompData poison %0d", e.what, out_old_poison));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    longint unsigned watchdog;
    errors = 0;
    cycle = 0;
    checked = 0;
    cas_pass = 0;
    cas_fail = 0;
    misaligned_count = 0;
    bad_op_count = 0;
    merge_count = 0;
    junk_merge_count = 0;
    poison_count = 0;
    edge_count = 0;
    foreach (op_count[op, dw]) op_count[op][dw] = 0;
    foreach (offset_seen[lane, dw]) offset_seen[lane][dw] = 0;
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 20000;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("merge_pct=%d", merge_pct)) merge_pct = 25;
    if (!$value$plusargs("misalign_pct=%d", misalign_pct)) misalign_pct = 5;
    if (!$value$plusargs("bad_op_pct=%d", bad_op_pct)) bad_op_pct = 3;
    if (!$value$plusargs("poison_pct=%d", poison_pct)) poison_pct = 10;
    if (!$value$plusargs("edge_pct=%d", edge_pct)) edge_pct = 40;
    if (!$value$plusargs("merge_junk_pct=%d", merge_junk_pct)) merge_junk_pct = 0;
    watchdog = 40 * num_requests + 1000;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    while ((sent < num_requests || expected.size() != 0) && cycle < watchdog) @(posedge clk);
    repeat (5) @(posedge clk);

    if (cycle >= watchdog) fail("watchdog");
    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));
    if (checked != num_requests) fail($sformatf("%0d results for %0d requests", checked, num_requests));
    // Every operation at both widths, every operand position, both compare outcomes
    for (int op = 0; op < 10; op++) begin
      for (int dw = 0; dw < 2; dw++) begin
        if (op_count[op][dw] < 20) fail($sformatf("op %0d dw %0d ran %0d times", op, dw, op_count[op][dw]));
      end
    end
    for (int lane = 0; lane < 16; lane++) begin
      if (offset_seen[lane][0] == 0) fail($sformatf("32-bit position %0d not used", lane));
      if (lane % 2 == 0 && offset_seen[lane][1] == 0) fail($sformatf("64-bit position %0d not used", lane / 2));
    end
    if (cas_pass < 10 || cas_fail < 10) fail($sformatf("compare-swap pass %0d fail %0d", cas_pass, cas_fail));
    if (num_requests >= 1000 && (misaligned_count == 0 || bad_op_count == 0 || merge_count == 0 || poison_count == 0))
      fail("an error, merge or poison case never ran");
    if (merge_junk_pct > 0 && junk_merge_count == 0) fail("no merge carried undefined atomic fields");
    $display("requests %0d, merges %0d, misaligned %0d, bad op %0d, poisoned %0d, edge %0d, cas pass %0d fail %0d, cycles %0d",
             checked, merge_count, misaligned_count, bad_op_count, poison_count, edge_count,
             cas_pass, cas_fail, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
