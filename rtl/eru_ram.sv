// =============================================================================
// eru_ram.sv : single-port RAM wrapper
// =============================================================================

module eru_ram #(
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
  // Macro or model
  // ===========================================================================

  // Layout and synthesis define ERU_RAM_MACRO and take the ASAP7 macro,
  // which has 39 data bits. Simulation, lint and proofs take the model,
  // which behaves as the macro does. A size that the macro does not fit,
  // such as the reduced build's, is built from registers.
`ifdef ERU_RAM_MACRO
  localparam int MACRO_ROWS = 2048;
  localparam int MACRO_WIDTH = 39;

  if (ROWS == MACRO_ROWS && WIDTH <= MACRO_WIDTH) begin : g_macro
    logic [MACRO_WIDTH-1:0] read_word;

    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (MACRO_WIDTH'(i_wdata)),
        .rd_out (read_word)
    );

    assign o_rdata = read_word[WIDTH-1:0];
  end else begin : g_model
    eru_ram_model #(
        .ROWS (ROWS),
        .WIDTH(WIDTH)
    ) u_model (
        .i_clk   (i_clk),
        .i_enable(i_enable),
        .i_write (i_write),
        .i_addr  (i_addr),
        .i_wdata (i_wdata),
        .o_rdata (o_rdata)
    );
  end
`else
  eru_ram_model #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_model (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_write (i_write),
      .i_addr  (i_addr),
      .i_wdata (i_wdata),
      .o_rdata (o_rdata)
  );
`endif

endmodule
