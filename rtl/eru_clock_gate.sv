// =============================================================================
// eru_clock_gate.sv : clock gate wrapper, behavioural model
// =============================================================================

module eru_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_en,
    output logic o_gclk
);

  logic enable_latched;

  // Latch transparent while the clock is low, so the enable cannot glitch
  // the gated clock. Synthesis replaces this module with the library ICG.
  always_latch begin
    if (!i_clk) enable_latched = i_enable | i_test_en;
  end

  assign o_gclk = i_clk & enable_latched;

endmodule
