// =============================================================================
// eru_clock_gate_asap7.sv : clock gate wrapper bound to the ASAP7 ICG
// =============================================================================

module eru_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_en,
    output logic o_gclk
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );

endmodule
