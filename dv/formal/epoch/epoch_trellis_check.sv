// =============================================================================
// epoch_trellis_check.sv : trellis L and open columns of every stage
// =============================================================================

// Simulation form of a_trellis_mode of the epoch proof, bound into every
// trellis
module epoch_trellis_check
  import eru_pkg::*;
  import epoch_word_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input word_tag_t [TRELLIS_LAT-1:0]             i_stage_tag,
    input l_t        [TRELLIS_LAT-1:0]             i_stage_l,
    input logic      [TRELLIS_LAT-1:0][GROUPS-1:0] i_gate_enable
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  for (genvar stage = 0; stage < TRELLIS_LAT; stage++) begin : g_stage
    int                length;
    logic [GROUPS-1:0] columns;

    assign length  = word_trellis_l(i_stage_tag[stage].mode, i_stage_tag[stage].l);
    assign columns = column_groups(length);

    a_trellis_mode :
    assert property (@(posedge i_clk) disable iff (in_reset)
        i_stage_tag[stage].valid |->
        int'(i_stage_l[stage]) == length && (i_gate_enable[stage] & columns) == columns);
  end

endmodule

bind eru_trellis epoch_trellis_check u_epoch_trellis_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_stage_tag  (stage_tag),
    .i_stage_l    (stage_l),
    .i_gate_enable(gate_enable)
);
