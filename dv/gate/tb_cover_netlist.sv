// =============================================================================
// tb_cover_netlist.sv : cover points left out of netlist runs
// =============================================================================

// The cover points of the test plan read registers and structure fields
// inside the units, which the synthesized netlist does not keep. Netlist runs
// take this module in place of tb_cover, so they count no cover point, and
// their verdict comes from the testbench's own checks alone.
module tb_cover
  import eru_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_psel,
    input logic                      i_penable,
    input logic                      i_pwrite,
    input logic     [APB_ADDR_W-1:0] i_paddr,
    input logic     [APB_DATA_W-1:0] i_pwdata,
    input logic                      i_pready,
    input logic     [APB_DATA_W-1:0] i_prdata,
    input logic                      i_pslverr,
    input logic                      i_adc_valid,
    input logic                      i_adc_burst,
    input logic                      i_burst_next_valid,
    input profile_t                  i_burst_next_profile
);
endmodule
