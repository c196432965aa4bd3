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

  // One port, no write mask. A read returns the row after the clock edge
  // and holds it until the next access. A write leaves the output unknown,
  // as the macro does not define it, so no user may read it then.
  logic [WIDTH-1:0] rows_r  [ROWS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (i_write) begin
        rows_r[i_addr] <= i_wdata;
        rdata_r        <= 'x;
      end else begin
        rdata_r <= rows_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
