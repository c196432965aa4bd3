// =============================================================================
// merge_harness.sv : proof harness of the meeting-point argmin
// =============================================================================

module merge_harness
  import eru_pkg::*;
#(
    localparam int TRUE_W = PM_W + 1
) (
    input logic                                 i_clk,
    input pm_t         [STATES-1:0]             i_fwd_metrics,
    input pm_t         [STATES-1:0]             i_bwd_metrics,
    input logic signed [STATES-1:0][TRUE_W-1:0] i_fwd_true,
    input logic signed [STATES-1:0][TRUE_W-1:0] i_bwd_true,
    input logic signed [TRUE_W-1:0]             i_fwd_low,
    input logic signed [TRUE_W-1:0]             i_bwd_low,
    input surv_t       [STATES-1:0]             i_fwd_survivors,
    input surv_t       [STATES-1:0]             i_bwd_survivors,
    input word_tag_t                            i_tag
);

  localparam int BOUND = 2 ** (PM_W - 1);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  // ===========================================================================
  // Mode and L of a word
  // ===========================================================================

  // Allowed pairs and trellis L as the specification gives them, so that no
  // check leans on the decode of the shipped package: L of 2 to L_MAX in
  // NRZ, and L = 2 L_p with L_p of 1 to PAM4_L_MAX in PAM4.
  function automatic logic word_allowed(mode_t mode, l_t l);
    if (mode == MODE_PAM4) return int'(l) >= 1 && int'(l) <= PAM4_L_MAX;
    return int'(l) >= 2 && int'(l) <= L_MAX;
  endfunction

  function automatic l_t word_trellis_l(mode_t mode, l_t l);
    return (mode == MODE_PAM4) ? l_t'(2 * int'(l)) : l;
  endfunction

  // ===========================================================================
  // True metrics
  // ===========================================================================

  // True metrics are taken relative to state 0 of their direction. They are
  // congruent to the stored metrics modulo 2^PM_W, and all of them lie in a
  // window below the bound.
  always_comb begin
    assume (word_allowed(i_tag.mode, i_tag.l));
    assume (i_fwd_true[0] == '0 && i_bwd_true[0] == '0);
    for (int s = 0; s < STATES; s++) begin
      if ((s >> word_trellis_l(i_tag.mode, i_tag.l)) == 0) begin
        assume (pm_t'(i_fwd_true[s]) == pm_t'(i_fwd_metrics[s] - i_fwd_metrics[0]));
        assume (pm_t'(i_bwd_true[s]) == pm_t'(i_bwd_metrics[s] - i_bwd_metrics[0]));
        assume (i_fwd_true[s] >= i_fwd_low && i_fwd_true[s] - i_fwd_low < TRUE_W'(BOUND));
        assume (i_bwd_true[s] >= i_bwd_low && i_bwd_true[s] - i_bwd_low < TRUE_W'(BOUND));
      end
    end
  end

  // ===========================================================================
  // Merge as shipped
  // ===========================================================================

  logic      [BLOCK_SYMBOLS-1:0] bits;
  word_tag_t                     tag;

  eru_merge u_merge (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_fwd_metrics  (i_fwd_metrics),
      .i_fwd_survivors(i_fwd_survivors),
      .i_bwd_metrics  (i_bwd_metrics),
      .i_bwd_survivors(i_bwd_survivors),
      .i_tag          (i_tag),
      .o_bits         (bits),
      .o_tag          (tag)
  );

  // ===========================================================================
  // Stage one: relative sums are exact
  // ===========================================================================

  // The relative sum of a state, taken from the true metrics, is its true
  // sum less the true sum of state 0, so it orders the states as the true
  // sums do.
  localparam int SUM_W = PM_W + 1;

  logic signed [STATES-1:0][SUM_W-1:0] exact_sum;
  logic signed [STATES-1:0][SUM_W-1:0] exact_sum_r;
  logic        [   L_W-1:0]            length_r;
  logic                                valid_r;

  always_comb begin
    for (int s = 0; s < STATES; s++) exact_sum[s] = SUM_W'(i_fwd_true[s] + i_bwd_true[s]);
  end

  always_ff @(posedge i_clk) begin
    exact_sum_r <= exact_sum;
    length_r    <= word_trellis_l(i_tag.mode, i_tag.l);
    valid_r     <= i_tag.valid;
  end

  logic sums_exact;

  always_comb begin
    sums_exact = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      if ((s >> length_r) == 0 && u_merge.sum_r[s] != exact_sum_r[s]) sums_exact = 1'b0;
    end
  end

  // ===========================================================================
  // Stage four: the winner has the least relative sum
  // ===========================================================================

  logic signed [MERGE_LAT-2:0][STATES-1:0][SUM_W-1:0] sum_r;
  surv_t       [MERGE_LAT-1:0][STATES-1:0]            fwd_survivors_r;
  surv_t       [MERGE_LAT-1:0][STATES-1:0]            bwd_survivors_r;
  word_tag_t   [MERGE_LAT-1:0]                        tag_r;

  always_ff @(posedge i_clk) begin
    sum_r           <= {sum_r[MERGE_LAT-3:0], u_merge.sum_r};
    fwd_survivors_r <= {fwd_survivors_r[MERGE_LAT-2:0], i_fwd_survivors};
    bwd_survivors_r <= {bwd_survivors_r[MERGE_LAT-2:0], i_bwd_survivors};
    tag_r           <= {tag_r[MERGE_LAT-2:0], i_tag};
    if (!rst_n_r) tag_r <= '0;
  end

  // The state's own bits are symbols 16 - L to 15. Forward survivor bit i is
  // symbol 15 - L - i, and backward survivor bit i is symbol 16 + i.
  int                              length;
  logic        [      STATE_W-1:0] winner;
  logic signed [        SUM_W-1:0] winner_sum;
  logic                            winner_least;
  logic        [BLOCK_SYMBOLS-1:0] expected;

  always_comb begin
    length = int'(word_trellis_l(tag.mode, tag.l));
    winner = '0;
    for (int i = 0; i < STATE_W; i++) begin
      if (i < length) winner[i] = bits[HALF-length+i];
    end

    winner_sum   = sum_r[MERGE_LAT-2][winner];
    winner_least = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      if ((s >> length) == 0) begin
        if (sum_r[MERGE_LAT-2][s] < winner_sum) winner_least = 1'b0;
        if (s < int'(winner) && sum_r[MERGE_LAT-2][s] == winner_sum) winner_least = 1'b0;
      end
    end

    expected = '0;
    for (int m = 0; m < HALF; m++) begin
      if (m >= HALF - length) expected[m] = winner[m-(HALF-length)];
      else expected[m] = fwd_survivors_r[MERGE_LAT-1][winner][HALF-1-length-m];
      expected[HALF+m] = bwd_survivors_r[MERGE_LAT-1][winner][m];
    end
  end

  always_comb begin
    if (rst_n_r) begin
      a_sums_exact : assert (!valid_r || sums_exact);
      a_least_sum : assert (!tag.valid || (winner_least && bits == expected));
      a_tag : assert (tag == tag_r[MERGE_LAT-1]);
    end
  end

endmodule
