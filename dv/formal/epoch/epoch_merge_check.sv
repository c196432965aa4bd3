// =============================================================================
// epoch_merge_check.sv : trellis L of the merge sum and splice
// =============================================================================

// Simulation form of a_sum_mode and a_splice_mode of the epoch proof, bound
// into every merge
module epoch_merge_check
  import eru_pkg::*;
  import epoch_word_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_valid,
    input mode_t i_mode,
    input l_t    i_l,
    input l_t    i_sum_l,
    input logic  i_splice_valid,
    input mode_t i_splice_mode,
    input l_t    i_splice_word_l,
    input l_t    i_splice_l
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  int sum_length;
  int splice_length;

  assign sum_length    = word_trellis_l(i_mode, i_l);
  assign splice_length = word_trellis_l(i_splice_mode, i_splice_word_l);

  a_sum_mode :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid |-> int'(i_sum_l) == sum_length);

  a_splice_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_splice_valid |-> int'(i_splice_l) == splice_length);

endmodule

bind eru_merge epoch_merge_check u_epoch_merge_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_tag.valid),
    .i_mode         (i_tag.mode),
    .i_l            (i_tag.l),
    .i_sum_l        (sum_l),
    .i_splice_valid (tag_r[MERGE_LAT-2].valid),
    .i_splice_mode  (tag_r[MERGE_LAT-2].mode),
    .i_splice_word_l(tag_r[MERGE_LAT-2].l),
    .i_splice_l     (splice_l)
);
