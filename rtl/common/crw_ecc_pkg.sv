// =============================================================================
// crw_ecc_pkg.sv : Hsiao SECDED code construction
// =============================================================================

package crw_ecc_pkg;

  localparam int unsigned MaxCheckWidth = 16;

  typedef logic [MaxCheckWidth-1:0] ecc_column_t;

  // Smallest r whose odd-weight columns of weight 3 and up number at least k
  function automatic int unsigned secded_check_bits(int unsigned k);
    int unsigned r;
    r = 3;
    while (((1 << (r - 1)) - r) < k) begin
      r++;
    end
    return r;
  endfunction

  // Column of data bit index: weight 3 first, then 5, 7 ..., each in increasing value
  function automatic ecc_column_t secded_column(int unsigned r, int unsigned index);
    int unsigned seen;
    seen = 0;
    for (int unsigned weight = 3; weight <= r; weight += 2) begin
      for (int unsigned value = 0; value < (1 << r); value++) begin
        if ($countones(value) == weight) begin
          if (seen == index) begin
            return ecc_column_t'(value);
          end
          seen++;
        end
      end
    end
    return '0;
  endfunction

endpackage
