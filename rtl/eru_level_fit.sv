// =============================================================================
// eru_level_fit.sv : gain divide and table rewrite of the level fit
// =============================================================================

module eru_level_fit
  import eru_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  logic         i_abandon,
    input  level_t       i_level,
    input  level_t       i_active_level,
    input  table_t       i_bank,
    output table_write_t o_write,
    output gain_t        o_gain,
    output logic         o_last
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Pipeline stages from the entry read to the write register
  localparam int STAGES = 5;
  localparam int READ_FIRST = FIT_FIRST_WRITE - STAGES;
  localparam int READ_LAST = READ_FIRST + PATTERNS - 1;

  // Divide: 512 a / a_ref is formed in one bit more than the gain, so that
  // its last bit rounds the gain to nearest. A quotient of 2^QUOTIENT_W or
  // more, which a >= 4 a_ref gives, saturates instead.
  localparam int QUOTIENT_W = GAIN_W + 1;
  localparam int DIVIDEND_W = DEV_W + 9;
  localparam int PARTIAL_W = DEV_W + 1;
  localparam int DIVIDE_LAST = QUOTIENT_W;
  localparam int CLAMP = DIVIDE_LAST + 1;

  localparam int COUNT_W = $clog2(FIT_SWAP + 1);

  // Fixed-point widths of the entry update. The multiply forms two partial
  // products, one for each half of the gain, and the next stage adds them.
  localparam int OFFSET_W = REP_W + 1;
  localparam int HALF_W = GAIN_W / 2;
  localparam int PARTIAL_PRODUCT_W = HALF_W + OFFSET_W + 1;
  localparam int PRODUCT_W = GAIN_W + OFFSET_W + 1;
  localparam int SUM_W = PRODUCT_W - 8 + 1;

  localparam int ENTRY_MIN = -(2 ** (REP_W - 1));
  localparam int ENTRY_MAX = 2 ** (REP_W - 1) - 1;

  // The multiply of the first pattern reads the gain two cycles after its
  // read.
  if (CLAMP + 1 > READ_FIRST + 2) begin : g_divide_too_long
    $error("eru_level_fit: the gain is not ready for the first multiply");
  end

  // ===========================================================================
  // Run control
  // ===========================================================================

  logic                   busy_r;
  logic     [COUNT_W-1:0] count_r;
  logic                   read_on;
  pattern_t               read_pattern_r;

  // count_r is k in cycle t + k.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (i_start) begin
      busy_r  <= 1'b1;
      count_r <= COUNT_W'(1);
    end else if (i_abandon || (busy_r && count_r == COUNT_W'(FIT_SWAP))) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (busy_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign read_on = busy_r && count_r >= COUNT_W'(READ_FIRST) && count_r <= COUNT_W'(READ_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) read_pattern_r <= '0;
    else if (read_on) read_pattern_r <= read_pattern_r + 1'b1;
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  level_t level_r;
  level_t reference_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      level_r     <= i_level;
      reference_r <= i_active_level;
    end
  end

  // ===========================================================================
  // Gain divide
  // ===========================================================================

  // Restoring divide of 512 a by a_ref, one quotient bit a cycle from cycle
  // t + 1. The partial remainder starts with the dividend bits above the
  // quotient and stays below a_ref unless the quotient overflows.
  logic  [     DEV_W-1:0] partial_r;
  logic  [QUOTIENT_W-1:0] low_r;
  logic  [QUOTIENT_W-1:0] quotient_r;
  logic  [ PARTIAL_W-1:0] partial_next;
  logic  [ PARTIAL_W-1:0] trial;
  logic                   trial_fits;
  logic                   dividing;
  logic                   overflow;
  logic  [      GAIN_W:0] rounded;
  gain_t                  gain_nxt;
  gain_t                  gain_r;
  logic  [DIVIDEND_W-1:0] dividend;

  assign dividend     = {i_level.dev, 9'b0};
  assign dividing     = busy_r && count_r <= COUNT_W'(DIVIDE_LAST);
  assign partial_next = {partial_r, low_r[QUOTIENT_W-1]};
  assign trial        = partial_next - PARTIAL_W'(reference_r.dev);
  assign trial_fits   = partial_next >= PARTIAL_W'(reference_r.dev);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      partial_r  <= DEV_W'(dividend[DIVIDEND_W-1:QUOTIENT_W]);
      low_r      <= dividend[QUOTIENT_W-1:0];
      quotient_r <= '0;
    end else if (dividing) begin
      partial_r  <= DEV_W'(trial_fits ? trial : partial_next);
      low_r      <= low_r << 1;
      quotient_r <= {quotient_r[QUOTIENT_W-2:0], trial_fits};
    end
  end

  // Round and clamp: (q + 1) >> 1 of q = floor(512 a / a_ref) equals
  // floor((512 a + a_ref) / (2 a_ref)).
  assign overflow = {2'b00, level_r.dev} >= {reference_r.dev, 2'b00};
  assign rounded  = (GAIN_W + 1)'(quotient_r[QUOTIENT_W-1:1]) + (GAIN_W + 1)'(quotient_r[0]);

  always_comb begin
    if (overflow || rounded > (GAIN_W + 1)'(GAIN_MAX)) gain_nxt = gain_t'(GAIN_MAX);
    else if (rounded < (GAIN_W + 1)'(GAIN_MIN)) gain_nxt = gain_t'(GAIN_MIN);
    else gain_nxt = gain_t'(rounded);
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && count_r == COUNT_W'(CLAMP)) gain_r <= gain_nxt;
  end

  // ===========================================================================
  // Entry pipeline
  // ===========================================================================

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [PARTIAL_PRODUCT_W-1:0] partial_product_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic             [STAGES-2:0] valid_r;
  pattern_t         [STAGES-2:0] pattern_r;
  entry_t                        entry_r;
  offset_t          [PHASES-1:0] offset_r;
  partial_product_t [PHASES-1:0] low_product_r;
  partial_product_t [PHASES-1:0] high_product_r;
  product_t         [PHASES-1:0] product;
  sum_t             [PHASES-1:0] sum_r;
  entry_t                        saturated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abandon) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-3:0], read_on};
  end

  always_ff @(posedge i_clk) begin
    pattern_r <= {pattern_r[STAGES-3:0], read_pattern_r};
  end

  // Read
  always_ff @(posedge i_clk) begin
    if (read_on) entry_r <= i_bank[read_pattern_r];
  end

  // Subtract, multiply, round and add
  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      product[phase] = (PRODUCT_W'(high_product_r[phase]) <<< HALF_W) +
          PRODUCT_W'(low_product_r[phase]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int phase = 0; phase < PHASES; phase++) begin
      offset_r[phase] <= OFFSET_W'(entry_r[phase]) - OFFSET_W'(reference_r.mean);
      low_product_r[phase] <= $signed({1'b0, gain_r[HALF_W-1:0]}) * offset_r[phase];
      high_product_r[phase] <= $signed({1'b0, gain_r[GAIN_W-1:HALF_W]}) * offset_r[phase];
      sum_r[phase] <= SUM_W'((product[phase] + PRODUCT_W'(128)) >>> 8) + SUM_W'(level_r.mean);
    end
  end

  // Saturate
  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      if (sum_r[phase] < SUM_W'(ENTRY_MIN)) saturated[phase] = rep_t'(ENTRY_MIN);
      else if (sum_r[phase] > SUM_W'(ENTRY_MAX)) saturated[phase] = rep_t'(ENTRY_MAX);
      else saturated[phase] = rep_t'(sum_r[phase]);
    end
  end

  // ===========================================================================
  // Write and gain outputs
  // ===========================================================================

  logic     write_valid_r;
  pattern_t write_pattern_r;
  entry_t   write_entry_r;
  gain_t    gain_out_r;
  logic     write_nxt;

  assign write_nxt = valid_r[STAGES-2] && !i_abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_valid_r <= 1'b0;
    else write_valid_r <= write_nxt;
  end

  always_ff @(posedge i_clk) begin
    write_pattern_r <= pattern_r[STAGES-2];
    write_entry_r   <= saturated;
  end

  // The gain leaves with the first write, so that a fit abandoned before it
  // leaves the last gain in place.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gain_out_r <= gain_t'(GAIN_ONE);
    else if (write_nxt && pattern_r[STAGES-2] == '0) gain_out_r <= gain_r;
  end

  always_comb begin
    o_write.valid   = write_valid_r;
    o_write.src     = SRC_SEQUENCER;
    o_write.pattern = write_pattern_r;
    o_write.entry   = write_entry_r;
  end

  assign o_gain = gain_out_r;
  assign o_last = write_valid_r && write_pattern_r == pattern_t'(PATTERNS - 1);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The proof front end takes no implication or delay, so these run in the
  // simulators only.
`ifndef FORMAL

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  default clocking @(posedge i_clk);
  endclocking

  int reference_dev;
  int gain_numerator;
  int gain_floor;

  assign reference_dev  = int'(reference_r.dev);
  assign gain_numerator = 512 * int'(level_r.dev) + reference_dev;
  assign gain_floor     = 2 * reference_dev * int'(gain_nxt);

  a_control_known :
  assert property (disable iff (in_reset) !$isunknown({i_start, i_abandon}));

  a_start_idle :
  assert property (disable iff (in_reset) i_start |-> !busy_r && !i_abandon);

  a_operands_known :
  assert property (disable iff (in_reset) i_start |-> !$isunknown({i_level, i_active_level}));

  // verilog_format: off
  a_write_first :
  assert property (disable iff (in_reset)
      i_start ##1 !i_abandon [* FIT_FIRST_WRITE - 1] |=>
          o_write.valid && o_write.pattern == '0);

  a_write_order :
  assert property (disable iff (in_reset)
      o_write.valid && o_write.pattern != pattern_t'(PATTERNS - 1) && !i_abandon |=>
          o_write.valid && o_write.pattern == $past(o_write.pattern) + 1'b1);

  a_write_cycle :
  assert property (disable iff (in_reset)
      o_write.valid |-> busy_r && count_r == COUNT_W'(FIT_FIRST_WRITE) + COUNT_W'(o_write.pattern));

  a_write_known :
  assert property (disable iff (in_reset)
      o_write.valid |-> !$isunknown(o_write) && o_write.src == SRC_SEQUENCER);

  a_no_write_after_abandon :
  assert property (disable iff (in_reset) i_abandon |=> !o_write.valid [* FIT_FIRST_WRITE]);

  a_last :
  assert property (disable iff (in_reset)
      o_last |-> o_write.valid && busy_r && count_r == COUNT_W'(FIT_SWAP));

  a_gain_range :
  assert property (disable iff (in_reset)
      o_gain >= gain_t'(GAIN_MIN) && o_gain <= gain_t'(GAIN_MAX));

  // The gain is floor((512 a + a_ref) / (2 a_ref)) within 128 to 512, so
  // 2 a_ref g <= 512 a + a_ref < 2 a_ref (g + 1) unless a clamp holds it.
  a_gain_nearest :
  assert property (disable iff (in_reset)
      busy_r && count_r == COUNT_W'(CLAMP) |->
          gain_nxt >= gain_t'(GAIN_MIN) && gain_nxt <= gain_t'(GAIN_MAX) &&
          (gain_nxt == gain_t'(GAIN_MIN) || gain_floor <= gain_numerator) &&
          (gain_nxt == gain_t'(GAIN_MAX) || gain_numerator < gain_floor + 2 * reference_dev));
  // verilog_format: on

`endif

endmodule
