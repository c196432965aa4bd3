// =============================================================================
// reconf_abandon_check.sv : a burst switch ends the operation it abandons
// =============================================================================

// Simulation form of a_abandon, a_abandon_end and a_install_kept of the
// reconfiguration proof, bound into the sequencer
module reconf_abandon_check
  import eru_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_serve_l_change,
    input logic         i_serve_fit,
    input logic         i_serve_install,
    input logic         i_serve_switch,
    input logic         i_flag,
    input table_ctrl_t  i_ctrl,
    input table_write_t i_write,
    input irq_t         i_events,
    input logic         i_locked,
    input reconf_kind_t i_kind,
    input mode_t        i_target_mode,
    input mode_t        i_active_mode
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  localparam int AGE_W = $clog2(FIT_SWAP + 2);

  // ===========================================================================
  // Operation before its swap
  // ===========================================================================

  // An L change runs to its swap in s + PATTERNS and a level fit in
  // s + FIT_SWAP. A flag ends a fit before its swap, and its copy follows in
  // the next cycle.
  logic [AGE_W-1:0] age_r;
  logic             l_change_r;
  logic             cut_r;
  logic [AGE_W-1:0] swap_age;
  logic             abandon;

  assign swap_age = l_change_r ? AGE_W'(PATTERNS) : AGE_W'(FIT_SWAP);
  assign abandon  = i_serve_switch && (age_r != '0 || cut_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_serve_switch) begin
      age_r      <= '0;
      l_change_r <= 1'b0;
      cut_r      <= 1'b0;
    end else if (i_serve_l_change || i_serve_fit) begin
      age_r      <= AGE_W'(1);
      l_change_r <= i_serve_l_change;
      cut_r      <= 1'b0;
    end else if (age_r != '0 && !l_change_r && i_flag) begin
      age_r <= '0;
      cut_r <= 1'b1;
    end else if (age_r != '0 && age_r < swap_age) begin
      age_r <= age_r + 1'b1;
      cut_r <= 1'b0;
    end else begin
      age_r <= '0;
      cut_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default clocking @(posedge i_clk);
  endclocking

  // the swap of s is the switch's, and nothing of the operation completes
  a_abandon :
  assert property (disable iff (in_reset)
      abandon |-> i_ctrl.swap && i_ctrl.prefetch && !i_ctrl.copy
      && !i_events[IRQ_L_CHANGE_DONE] && !i_events[IRQ_FIT_DONE]
      && (i_events[IRQ_CANCELLED] || !l_change_r));

  // from s + 1 only the switch's drain runs
  a_abandon_end :
  assert property (disable iff (in_reset)
      abandon |=> !(i_write.valid && i_write.src == SRC_SEQUENCER) && !i_ctrl.swap && !i_ctrl.copy
      && i_locked && i_kind == KIND_SWITCH && i_target_mode == i_active_mode);

  // an install has swapped in its serve cycle, so no switch abandons it
  a_install_kept :
  assert property (disable iff (in_reset)
      i_serve_install |=> !i_serve_switch [* INSTALL_BOUND - 1]);

  c_abandon_l_change :
  cover property (disable iff (in_reset) abandon && l_change_r);

endmodule

bind eru_reconf reconf_abandon_check u_reconf_abandon_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_serve_l_change(serve_l_change),
    .i_serve_fit     (serve_fit),
    .i_serve_install (serve_install),
    .i_serve_switch  (serve_switch),
    .i_flag          (flag),
    .i_ctrl          (o_table_ctrl),
    .i_write         (o_table_write),
    .i_events        (o_events),
    .i_locked        (locked),
    .i_kind          (kind_r),
    .i_target_mode   (o_target_mode),
    .i_active_mode   (i_table_info.active_mode)
);
