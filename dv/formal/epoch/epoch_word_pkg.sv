// =============================================================================
// epoch_word_pkg.sv : trellis L and pattern width of a word
// =============================================================================

// The epoch proof and its simulation form take these from the specification,
// so that no check leans on the decode of the shipped package.
package epoch_word_pkg;
  import eru_pkg::*;

  // L is 2 to L_MAX in NRZ and 1 to PAM4_L_MAX in PAM4
  function automatic logic word_allowed(mode_t mode, l_t l);
    if (mode == MODE_PAM4) return int'(l) >= 1 && int'(l) <= PAM4_L_MAX;
    return int'(l) >= 2 && int'(l) <= L_MAX;
  endfunction

  function automatic int word_trellis_l(mode_t mode, l_t l);
    return (mode == MODE_PAM4) ? 2 * int'(l) : int'(l);
  endfunction

  function automatic int word_width(mode_t mode, l_t l);
    return (mode == MODE_PAM4) ? 2 * int'(l) + 2 : int'(l) + 1;
  endfunction

  // Table pattern groups read at pattern width P, group 0 holding patterns 0
  // to 2^(L_MIN+1) - 1 and group g the patterns from 2^(L_MIN+g) up
  function automatic logic [GROUPS-1:0] pattern_groups(int width);
    logic [GROUPS-1:0] groups;
    for (int group = 0; group < GROUPS; group++) begin
      groups[group] = group == 0 || L_MIN + group < width;
    end
    return groups;
  endfunction

  // State column groups of a trellis L, group 0 holding states 0 to 3 and
  // group g the states from 2^(L_MIN+g-1) up
  function automatic logic [GROUPS-1:0] column_groups(int length);
    logic [GROUPS-1:0] groups;
    for (int group = 0; group < GROUPS; group++) begin
      groups[group] = group == 0 || L_MIN + group <= length;
    end
    return groups;
  endfunction

endpackage
