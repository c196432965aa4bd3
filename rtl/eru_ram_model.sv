// =============================================================================
// eru_ram_model.sv : behaviour of the one-port RAM macro
// =============================================================================

module eru_ram_model #(
    parameter int ROWS  = 2048,
    parameter int WIDTH = 36
) (
    input  logic                    i_clk,
    input  logic                    i_enable,
    input  logic                    i_write,
    input  logic [$clog2(ROWS)-1:0] i_addr,
    input  logic [       WIDTH-1:0] i_wdata,
    output logic [       WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Array
  // ===========================================================================

  // One port, no write mask. A read returns the row in the cycle after the
  // read and only then. The macro defines its output after no other
  // access, so the model makes it unknown after a write and after an idle
  // cycle, and a user that relied on a held value fails.
  logic [WIDTH-1:0] rows_r  [ROWS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_enable && i_write) rows_r[i_addr] <= i_wdata;
    if (i_enable && !i_write) rdata_r <= rows_r[i_addr];
    else rdata_r <= 'x;
  end

  assign o_rdata = rdata_r;

endmodule
