// =============================================================================
// shadow_mode_check.sv : a mode change writes its target's reset table
// =============================================================================

// Simulation form of a_mode_write of the shadow proof, bound into the
// sequencer
module shadow_mode_check
  import eru_pkg::*;
  import shadow_reset_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_serve_l_change,
    input logic         i_abandon,
    input mode_t        i_next_mode,
    input l_t           i_next_l,
    input mode_t        i_active_mode,
    input table_write_t i_table_write
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  localparam int AGE_W = $clog2(PATTERNS + 1);

  logic                 mode_serve;
  logic     [AGE_W-1:0] age_r;
  mode_t                mode_target_r;
  l_t                   l_target_r;
  pattern_t             pattern;
  entry_t               entry;

  assign mode_serve = i_serve_l_change && i_next_mode != i_active_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) begin
      age_r         <= '0;
      mode_target_r <= MODE_NRZ;
      l_target_r    <= '0;
    end else if (mode_serve) begin
      age_r         <= AGE_W'(1);
      mode_target_r <= i_next_mode;
      l_target_r    <= i_next_l;
    end else if (age_r != '0 && age_r < AGE_W'(PATTERNS)) begin
      age_r <= age_r + 1'b1;
    end else begin
      age_r <= '0;
    end
  end

  assign pattern = pattern_t'(age_r - 1'b1);

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      entry[phase] = reset_entry(mode_target_r, l_target_r, int'(pattern), phase);
    end
  end

  a_mode_write :
  assert property (@(posedge i_clk) disable iff (in_reset)
      age_r != '0 |-> i_table_write.valid && i_table_write.src == SRC_SEQUENCER
      && i_table_write.pattern == pattern && i_table_write.entry == entry);

endmodule

bind eru_reconf shadow_mode_check u_shadow_mode_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_serve_l_change(serve_l_change),
    .i_abandon       (serve_switch),
    .i_next_mode     (i_cfg.next_mode),
    .i_next_l        (i_cfg.next_l),
    .i_active_mode   (i_table_info.active_mode),
    .i_table_write   (o_table_write)
);
