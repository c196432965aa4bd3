// =============================================================================
// reconf_target_check.sv : an L change swaps in L_NEXT of its serve cycle
// =============================================================================

// Simulation form of a_l_change_target of the reconfiguration proof, bound
// into the sequencer
module reconf_target_check
  import eru_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_serve_l_change,
    input logic  i_abandon,
    input mode_t i_next_mode,
    input l_t    i_next_l,
    input logic  i_swap,
    input mode_t i_swap_mode,
    input l_t    i_swap_l
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  localparam int AGE_W = $clog2(PATTERNS + 1);

  logic  [AGE_W-1:0] age_r;
  mode_t             mode_target_r;
  l_t                l_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      age_r         <= '0;
      mode_target_r <= MODE_NRZ;
      l_target_r    <= '0;
    end else if (i_serve_l_change) begin
      age_r         <= AGE_W'(1);
      mode_target_r <= i_next_mode;
      l_target_r    <= i_next_l;
    end else if (age_r != '0 && age_r < AGE_W'(PATTERNS)) begin
      age_r <= age_r + 1'b1;
    end else begin
      age_r <= '0;
    end
  end

  a_l_change_target :
  assert property (@(posedge i_clk) disable iff (in_reset)
      age_r == AGE_W'(PATTERNS) && !i_abandon |-> i_swap && i_swap_mode == mode_target_r && i_swap_l == l_target_r);

endmodule

bind eru_reconf reconf_target_check u_reconf_target_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_serve_l_change(serve_l_change),
    .i_abandon       (serve_switch),
    .i_next_mode     (i_cfg.next_mode),
    .i_next_l        (i_cfg.next_l),
    .i_swap          (o_table_ctrl.swap),
    .i_swap_mode     (o_table_ctrl.mode),
    .i_swap_l        (o_table_ctrl.l)
);
