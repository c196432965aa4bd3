// =============================================================================
// shadow_reset_pkg.sv : reset table entries as the specification gives them
// =============================================================================

package shadow_reset_pkg;
  import eru_pkg::*;

  // L is 2 to L_MAX in NRZ and 1 to PAM4_L_MAX in PAM4
  function automatic logic pair_allowed(mode_t mode, l_t l);
    if (mode == MODE_PAM4) return int'(l) >= 1 && int'(l) <= PAM4_L_MAX;
    return int'(l) >= 2 && int'(l) <= L_MAX;
  endfunction

  // Gray level of the symbol in the low two bits
  function automatic int gray_of(int value);
    int symbol;
    symbol = value & 3;
    return symbol ^ (symbol >> 1);
  endfunction

  // Entry of pattern q of R(mode, L). A shorter table keeps the longest
  // table's own entries from 2^P up, so those are read at the longest width.
  function automatic rep_t reset_entry(mode_t mode, l_t l, int pattern, int phase);
    int width;
    int newest;
    int previous;
    int ones;
    if (mode == MODE_PAM4) begin
      width = 2 * int'(l) + 2;
      if ((pattern >> width) != 0) width = 2 * PAM4_L_MAX + 2;
      newest   = gray_of(pattern >> (width - 2));
      previous = gray_of(pattern >> (width - 4));
      if (phase == 1) return rep_t'(-192 + 128 * newest);
      return rep_t'(-192 + 64 * (newest + previous));
    end
    width = int'(l) + 1;
    if ((pattern >> width) != 0) width = L_MAX + 1;
    if (width == 3) return rep_t'(-128 + 128 * ((pattern & 1) + ((pattern >> 1) & 1)));
    ones = 0;
    for (int bit_index = 2; bit_index <= 4; bit_index++) begin
      ones += (pattern >> (width - bit_index)) & 1;
    end
    return rep_t'(-192 + 128 * ones);
  endfunction

endpackage
