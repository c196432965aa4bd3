// =============================================================================
// burst_clock_gate.sv : clock gate held open for the burst proof
// =============================================================================

// The proof runs on one clock, so the table banks are clocked every cycle.
// Every bank register already takes a new value only under the conditions
// that open its gate, so the banks hold the same values as behind the gate.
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
