// =============================================================================
// tb_cover_netlist.sv : cover points left out of netlist runs
// =============================================================================

// The cover points of the test plan read registers and structure fields
// inside the units, which the synthesized netlist does not keep. Netlist runs
// take this module in place of tb_cover, so they count no cover point, and
// their verdict comes from the testbench's own checks alone.
module tb_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite
);
endmodule
