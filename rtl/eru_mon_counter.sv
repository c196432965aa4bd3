// =============================================================================
// eru_mon_counter.sv : saturating monitor counter with snapshot copy
// =============================================================================

module eru_mon_counter
  import eru_pkg::*;
#(
    parameter int WIDTH  = COUNTER_W,
    parameter int STEP_W = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_snapshot,
    input  logic [STEP_W-1:0] i_step,
    output logic [ WIDTH-1:0] o_copy
);

  // ===========================================================================
  // Count
  // ===========================================================================

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [  WIDTH:0] sum;
  logic [WIDTH-1:0] copy_r;

  // A snapshot starts the new interval in its own cycle, so the step of that
  // cycle is the new count. The snapshot selects after the adder to keep it
  // off the carry chain.
  assign sum = {1'b0, count_r} + (WIDTH + 1)'(i_step);

  always_comb begin
    if (i_snapshot) begin
      count_nxt = WIDTH'(i_step);
    end else if (sum[WIDTH]) begin
      count_nxt = '1;
    end else begin
      count_nxt = sum[WIDTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      copy_r  <= '0;
    end else begin
      count_r <= count_nxt;
      if (i_snapshot) begin
        copy_r <= count_r;
      end
    end
  end

  assign o_copy = copy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  initial begin
    assert (STEP_W < WIDTH)
    else $fatal(1, "eru_mon_counter: step of %0d bits on a %0d-bit count", STEP_W, WIDTH);
  end

  a_saturation_holds :
  assert property (@(posedge i_clk) disable iff (in_reset)
      count_r == '1 && !i_snapshot |=> count_r == '1);

  a_never_wraps :
  assert property (@(posedge i_clk) disable iff (in_reset) !i_snapshot |=> count_r >= $past(
      count_r
  ));

  a_snapshot_copy :
  assert property (@(posedge i_clk) disable iff (in_reset) i_snapshot |=> o_copy == $past(
      count_r
  ) && count_r == WIDTH'($past(
      i_step
  )));
`endif

endmodule
