// =============================================================================
// epoch_window_check.sv : sample placement by the released word's mode
// =============================================================================

// Simulation form of a_place_mode of the epoch proof, bound into the window
module epoch_window_check
  import eru_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_release,
    input logic  i_pam4,
    input mode_t i_mode
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  logic placed_pam4_r;

  always_ff @(posedge i_clk) placed_pam4_r <= i_pam4;

  a_place_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_release |=> (i_mode == MODE_PAM4) == placed_pam4_r);

endmodule

bind eru_window epoch_window_check u_epoch_window_check (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_release(release_word),
    .i_pam4   (pam4),
    .i_mode   (o_tag.mode)
);
