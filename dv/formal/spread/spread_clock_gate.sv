// =============================================================================
// spread_clock_gate.sv : clock gate held open for the spread proof
// =============================================================================

// The proof runs on one clock, so every gated register is clocked every cycle.
// No valid word reads a register that its stage wrote while idle, so the
// spread of valid words is the same as behind the real gate.
module eru_clock_gate (
    input  logic i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_enable,
    input  logic i_test_en,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_gclk
);

  assign o_gclk = i_clk;

endmodule
