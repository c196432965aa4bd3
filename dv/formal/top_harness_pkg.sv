// =============================================================================
// top_harness_pkg.sv : free inputs of the top in its proofs
// =============================================================================

package top_harness_pkg;
  import eru_pkg::*;

  // Every input of the top but its clock and reset
  typedef struct packed {
    logic                        test_en;
    logic                        adc_valid;
    logic                        adc_los;
    logic                        adc_burst;
    logic [SAMPLES*SAMPLE_W-1:0] adc_data;
    logic                        burst_next_valid;
    profile_t                    burst_next_profile;
    logic                        psel;
    logic                        penable;
    logic                        pwrite;
    logic [APB_ADDR_W-1:0]       paddr;
    logic [APB_DATA_W-1:0]       pwdata;
    logic [APB_DATA_W/8-1:0]     pstrb;
    logic [2:0]                  pprot;
  } top_inputs_t;

endpackage
