// =============================================================================
// epoch_step_check.sv : mode selects of one branch metric step
// =============================================================================

// Simulation form of a_load_mode, a_metric_mode and a_pair_mode of the epoch
// proof, bound into every step
module epoch_step_check
  import eru_pkg::*;
  import epoch_word_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input mode_t              i_mode,
    input l_t                 i_l,
    input logic  [GROUPS-1:0] i_load_on,
    input logic               i_metric_valid,
    input mode_t              i_metric_mode,
    input logic               i_high_clear,
    input logic               i_pair_valid,
    input mode_t              i_pair_mode,
    input l_t                 i_pair_l,
    input l_t                 i_pair_width
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  logic [GROUPS-1:0] needed;
  int                pair_width;

  assign needed     = pattern_groups(word_width(i_mode, i_l));
  assign pair_width = word_width(i_pair_mode, i_pair_l);

  a_load_mode :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid |-> (i_load_on & needed) == needed);

  a_metric_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_metric_valid |-> i_high_clear == (i_metric_mode == MODE_PAM4));

  a_pair_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_pair_valid |-> int'(i_pair_width) == pair_width);

endmodule

bind eru_bmu_step epoch_step_check u_epoch_step_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (i_valid),
    .i_mode        (i_mode),
    .i_l           (i_l),
    .i_load_on     (load_on),
    .i_metric_valid(metric_tag_r.valid),
    .i_metric_mode (metric_tag_r.mode),
    .i_high_clear  (high_clear),
    .i_pair_valid  (pair_tag_r.valid),
    .i_pair_mode   (pair_tag_r.mode),
    .i_pair_l      (pair_tag_r.l),
    .i_pair_width  (pair_width_r)
);
