// =============================================================================
// tb_secded_check.sv : SECDED codec check against a testbench encoder
// =============================================================================

module tb_secded_check #(
    parameter int unsigned DataWidth     = 64,
    parameter int unsigned ExpectedCheck = 8,
    parameter int unsigned Words         = 300,
    parameter int unsigned PairsPerWord  = 60
) (
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  logic [ DataWidth-1:0] enc_data;
  logic [ CodeWidth-1:0] enc_code;
  logic [ CodeWidth-1:0] dec_code;
  logic [ DataWidth-1:0] dec_data;
  logic [CheckWidth-1:0] dec_syndrome;
  logic                  dec_ce;
  logic                  dec_ue;

  crw_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  crw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i    (dec_code),
      .data_o    (dec_data),
      .syndrome_o(dec_syndrome),
      .ce_o      (dec_ce),
      .ue_o      (dec_ue)
  );

  // ===========================================================================
  // Reference code
  // ===========================================================================

  // Hsiao columns: every odd weight of three or more, lightest first,
  // increasing value within a weight, built by bucketing all r-bit values.
  int unsigned ref_check_bits;
  int unsigned ref_columns    [$];

  function automatic int unsigned weight_of(int unsigned value);
    int unsigned count = 0;
    while (value != 0) begin
      count += value & 1;
      value >>= 1;
    end
    return count;
  endfunction

  task automatic build_reference();
    int unsigned buckets[int unsigned][$];
    int unsigned usable;
    ref_check_bits = 1;
    forever begin
      usable = 0;
      for (int unsigned value = 1; value < (1 << ref_check_bits); value++) begin
        if (weight_of(value) >= 3 && weight_of(value) % 2 == 1) usable++;
      end
      if (usable >= DataWidth) break;
      ref_check_bits++;
    end
    for (int unsigned value = 1; value < (1 << ref_check_bits); value++) begin
      if (weight_of(value) >= 3 && weight_of(value) % 2 == 1) begin
        buckets[weight_of(value)].push_back(value);
      end
    end
    ref_columns.delete();
    foreach (buckets[weight]) begin
      foreach (buckets[weight][n]) begin
        if (ref_columns.size() < DataWidth) ref_columns.push_back(buckets[weight][n]);
      end
    end
  endtask

  function automatic logic [CodeWidth-1:0] ref_encode(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check = '0;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      if (data[i]) check ^= CheckWidth'(ref_columns[i]);
    end
    return {check, data};
  endfunction

  // Syndrome of one flipped position
  function automatic logic [CheckWidth-1:0] ref_syndrome(int unsigned position);
    if (position < DataWidth) return CheckWidth'(ref_columns[position]);
    return CheckWidth'(1) << (position - DataWidth);
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int unsigned i = 0; i < DataWidth; i += 32) begin
      data = DataWidth'({data, $urandom()});
    end
    return data;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(string what, logic [DataWidth-1:0] data, logic [CheckWidth-1:0] syndrome,
                       logic ce, logic ue, logic check_data);
    #1;
    if ((check_data && dec_data !== data) || dec_syndrome !== syndrome || dec_ce !== ce ||
        dec_ue !== ue) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("TEST FAILED secded%0d %s", DataWidth, what);
        $error("secded%0d %s: data %h got %h syndrome %h exp %h ce %b ue %b", DataWidth, what,
               data, dec_data, dec_syndrome, syndrome, dec_ce, dec_ue);
      end
    end
  endtask

  initial begin
    logic        [DataWidth-1:0] data;
    logic        [CodeWidth-1:0] code;
    int unsigned                 first;
    int unsigned                 second;
    done_o   = 1'b0;
    errors_o = 0;
    enc_data = '0;
    dec_code = '0;
    wait (start_i);
    build_reference();
    if (CheckWidth != ExpectedCheck || ref_check_bits != ExpectedCheck) begin
      errors_o++;
      $display("TEST FAILED secded%0d check bits", DataWidth);
      $error("secded%0d: check bits %0d, reference %0d, expected %0d", DataWidth, CheckWidth,
             ref_check_bits, ExpectedCheck);
    end
    for (int unsigned word = 0; word < Words; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      code = ref_encode(data);

      // Encoder and clean decode
      enc_data = data;
      dec_code = code;
      #1;
      if (enc_code !== code) begin
        errors_o++;
        $display("TEST FAILED secded%0d encode", DataWidth);
        $error("secded%0d encode: data %h got %h exp %h", DataWidth, data, enc_code, code);
      end
      check("clean", data, '0, 1'b0, 1'b0, 1'b1);

      // Every single-bit error
      for (int unsigned position = 0; position < CodeWidth; position++) begin
        dec_code = code ^ (CodeWidth'(1) << position);
        check("single", data, ref_syndrome(position), 1'b1, 1'b0, 1'b1);
      end

      // Sampled double-bit errors
      for (int unsigned pair = 0; pair < PairsPerWord; pair++) begin
        first  = $urandom_range(CodeWidth - 1);
        second = $urandom_range(CodeWidth - 2);
        if (second >= first) second++;
        dec_code = code ^ (CodeWidth'(1) << first) ^ (CodeWidth'(1) << second);
        check("double", data, ref_syndrome(first) ^ ref_syndrome(second), 1'b0, 1'b1, 1'b0);
      end
    end
    $display("secded%0d: %0d words, %0d single and %0d double errors checked, %0d mismatches",
             DataWidth, Words, Words * CodeWidth, Words * PairsPerWord, errors_o);
    done_o = 1'b1;
  end

endmodule
