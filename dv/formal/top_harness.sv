// =============================================================================
// top_harness.sv : the top under proof, driven by free inputs
// =============================================================================

module top_harness
  import eru_pkg::*;
  import top_harness_pkg::*;
#(
    // 0 holds the burst flag and announcement ports at 0
    parameter bit BURST_PORTS = 1'b1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  top_inputs_t                  i_top,
    output logic                         o_dec_valid,
    output logic                         o_dec_squelch,
    output logic                         o_dec_burst,
    output epoch_t                       o_dec_epoch,
    output logic        [   SYMBOLS-1:0] o_dec_data,
    output logic                         o_pready,
    output logic        [APB_DATA_W-1:0] o_prdata,
    output logic                         o_pslverr,
    output logic                         o_irq
);

  // ===========================================================================
  // Burst ports
  // ===========================================================================

  logic     adc_burst;
  logic     burst_next_valid;
  profile_t burst_next_profile;

  assign adc_burst          = BURST_PORTS && i_top.adc_burst;
  assign burst_next_valid   = BURST_PORTS && i_top.burst_next_valid;
  assign burst_next_profile = BURST_PORTS ? i_top.burst_next_profile : '0;

  // ===========================================================================
  // Top
  // ===========================================================================

  eru_top u_top (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_test_en           (i_top.test_en),
      .i_adc_valid         (i_top.adc_valid),
      .i_adc_los           (i_top.adc_los),
      .i_adc_burst         (adc_burst),
      .i_adc_data          (i_top.adc_data),
      .i_burst_next_valid  (burst_next_valid),
      .i_burst_next_profile(burst_next_profile),
      .o_dec_valid         (o_dec_valid),
      .o_dec_squelch       (o_dec_squelch),
      .o_dec_burst         (o_dec_burst),
      .o_dec_epoch         (o_dec_epoch),
      .o_dec_data          (o_dec_data),
      .i_psel              (i_top.psel),
      .i_penable           (i_top.penable),
      .i_pwrite            (i_top.pwrite),
      .i_paddr             (i_top.paddr),
      .i_pwdata            (i_top.pwdata),
      .i_pstrb             (i_top.pstrb),
      .i_pprot             (i_top.pprot),
      .o_pready            (o_pready),
      .o_prdata            (o_prdata),
      .o_pslverr           (o_pslverr),
      .o_irq               (o_irq)
  );

endmodule
