// =============================================================================
// eru_train_divide.sv : sequential rounding divide for training entries
// =============================================================================

module eru_train_divide
  import eru_pkg::*;
#(
    parameter int SUM_W = TRAIN_SUM_W,
    parameter int SHIFT = 3,
    parameter int OUT_W = REP_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic signed [        SUM_W-1:0] i_sum,
    input  logic        [TRAIN_COUNT_W-1:0] i_count,
    output logic signed [        OUT_W-1:0] o_entry,
    output logic                            o_valid
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // The quotient keeps one bit above the output range, so any quotient that
  // reaches twice the range shows up in its top bit and saturates.
  localparam int ITERATIONS = OUT_W + 1;
  localparam int NUMERATOR_W = SUM_W + SHIFT + 1;
  localparam int MAGNITUDE_W = NUMERATOR_W - 1;
  localparam int DENOMINATOR_W = TRAIN_COUNT_W + 1;
  localparam int PARTIAL_W = DENOMINATOR_W + 1;
  localparam int LOW_W = ITERATIONS - 1;
  localparam int DIVIDE_LAT = ITERATIONS + 2;
  localparam int STEP_W = $clog2(DIVIDE_LAT + 1);

  localparam logic [ITERATIONS-1:0] LIMIT_POSITIVE = ITERATIONS'(2 ** (OUT_W - 1) - 1);
  localparam logic [ITERATIONS-1:0] LIMIT_NEGATIVE = ITERATIONS'(2 ** (OUT_W - 1));

  localparam logic [STEP_W-1:0] STEP_IDLE = '0;
  localparam logic [STEP_W-1:0] STEP_MAGNITUDE = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_DONE = STEP_W'(DIVIDE_LAT);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic        [       STEP_W-1:0] step_r;
  logic        [       STEP_W-1:0] step_nxt;
  logic signed [  NUMERATOR_W-1:0] numerator_r;
  logic signed [  NUMERATOR_W-1:0] numerator_nxt;
  logic        [DENOMINATOR_W-1:0] denominator_r;
  logic        [DENOMINATOR_W-1:0] denominator_nxt;
  logic                            negative_r;
  logic                            negative_nxt;
  logic        [    PARTIAL_W-1:0] partial_r;
  logic        [    PARTIAL_W-1:0] partial_nxt;
  logic        [        LOW_W-1:0] low_r;
  logic        [        LOW_W-1:0] low_nxt;
  logic        [   ITERATIONS-1:0] quotient_r;
  logic        [   ITERATIONS-1:0] quotient_nxt;

  // ===========================================================================
  // Steps
  // ===========================================================================

  // floor((2^SHIFT S + C) / (2 C)) for a negative numerator N is
  // -floor((2 C - 1 - N) / (2 C)), and 2 C - 1 - N is 2 C + ~N, so the
  // divide itself only sees magnitudes. Long division then takes one bit of
  // the magnitude per step into a partial remainder of the divisor's width,
  // and the bit for the next step is shifted in as each step ends.
  logic        [  MAGNITUDE_W-1:0] magnitude;
  logic        [      PARTIAL_W:0] difference;
  logic        [DENOMINATOR_W-1:0] kept;
  logic                            iterate;

  assign magnitude = negative_nxt ? MAGNITUDE_W'(denominator_r) + MAGNITUDE_W'(~numerator_r)
                                  : MAGNITUDE_W'(numerator_r);
  assign iterate = step_r > STEP_MAGNITUDE && step_r < STEP_DONE;
  assign difference = {1'b0, partial_r} - {1'b0, PARTIAL_W'(denominator_r)};
  assign kept = difference[PARTIAL_W] ? partial_r[DENOMINATOR_W-1:0]
                                          : difference[DENOMINATOR_W-1:0];

  // The operands are taken at the start, and the steps run on the step
  // count alone, which keeps the start pulse off the remainder path.
  always_comb begin
    step_nxt        = step_r;
    numerator_nxt   = numerator_r;
    denominator_nxt = denominator_r;
    if (i_start) begin
      step_nxt        = STEP_MAGNITUDE;
      numerator_nxt   = (NUMERATOR_W'(i_sum) <<< SHIFT) + NUMERATOR_W'({1'b0, i_count});
      denominator_nxt = {i_count, 1'b0};
    end else if (step_r != STEP_IDLE && step_r != STEP_DONE) begin
      step_nxt = step_r + 1'b1;
    end
  end

  always_comb begin
    negative_nxt = negative_r;
    partial_nxt  = partial_r;
    low_nxt      = low_r;
    quotient_nxt = quotient_r;
    if (step_r == STEP_MAGNITUDE) begin
      negative_nxt = numerator_r < 0;
      partial_nxt  = PARTIAL_W'(magnitude >> LOW_W);
      low_nxt      = magnitude[LOW_W-1:0];
      quotient_nxt = '0;
    end else if (iterate) begin
      partial_nxt  = {kept, low_r[LOW_W-1]};
      low_nxt      = low_r << 1;
      quotient_nxt = {quotient_r[ITERATIONS-2:0], !difference[PARTIAL_W]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else begin
      step_r <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    numerator_r   <= numerator_nxt;
    denominator_r <= denominator_nxt;
    negative_r    <= negative_nxt;
    partial_r     <= partial_nxt;
    low_r         <= low_nxt;
    quotient_r    <= quotient_nxt;
  end

  // ===========================================================================
  // Saturation and sign
  // ===========================================================================

  logic [ITERATIONS-1:0] limit;
  logic [ITERATIONS-1:0] clamped;

  assign limit   = negative_r ? LIMIT_NEGATIVE : LIMIT_POSITIVE;
  assign clamped = (quotient_r > limit) ? limit : quotient_r;
  assign o_entry = negative_r ? OUT_W'(-clamped) : OUT_W'(clamped);
  assign o_valid = step_r == STEP_DONE;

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

  // the first partial remainder holds the whole top of the magnitude
  initial begin
    a_partial_fits : assert (MAGNITUDE_W - LOW_W <= PARTIAL_W);
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_start ##1 !i_start [* DIVIDE_LAT - 1] |=> o_valid);

  localparam int NUMERATOR_LIMIT = 2 ** (MAGNITUDE_W - 1);

  logic saturating_r;

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_MAGNITUDE + 1'b1) saturating_r <= !difference[PARTIAL_W];
  end

  a_numerator_range :
  assert property (@(posedge i_clk) disable iff (in_reset) step_r == STEP_MAGNITUDE |->
      int'(numerator_r) >= -NUMERATOR_LIMIT && int'(numerator_r) < NUMERATOR_LIMIT);

  // Without saturation the shifted partial remainder stays below twice the
  // divisor
  a_partial_below_divisor :
  assert property (@(posedge i_clk) disable iff (in_reset)
      iterate && step_r != STEP_MAGNITUDE + 1'b1 && !saturating_r
      |-> partial_r < PARTIAL_W'(denominator_r) << 1);
`endif

endmodule
