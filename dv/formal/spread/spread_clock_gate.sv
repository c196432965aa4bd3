// =============================================================================
// spread_clock_gate.sv : clock gate held open for the spread proof
// =============================================================================

// The proof runs on one clock, so every gated register is clocked every
// cycle. An active register of a valid word is clocked in the same cycles as
// behind the real gate, and no valid word reads a register of another word,
// so the metrics of valid words are those of the shipped trellis.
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
