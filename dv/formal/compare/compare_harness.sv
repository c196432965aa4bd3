// =============================================================================
// compare_harness.sv : proof harness of the radix-4 compare leaf
// =============================================================================

module compare_harness
  import eru_pkg::*;
#(
    localparam int TRUE_W = PM_W + 6
) (
    input logic                        i_clk,
    input logic [3:0][TRUE_W-1:0]      i_true_metrics,
    input bm4_t [3:0]                  i_bm
);

  localparam int BOUND = 2 ** (PM_W - 1);
  localparam int NARROW_W = PM_W - 1;
  localparam int SPEC_SPREAD = 4 * 2 * BM_MAX;

  // ===========================================================================
  // True candidates and their spread
  // ===========================================================================

  logic [3:0][TRUE_W-1:0] exact;
  logic      [TRUE_W-1:0] exact_high;
  logic      [TRUE_W-1:0] exact_low;
  logic      [       1:0] best;

  always_comb begin
    exact_high = '0;
    exact_low  = '1;
    best       = '0;
    for (int f = 0; f < 4; f++) begin
      exact[f] = i_true_metrics[f] + TRUE_W'(i_bm[f]);
      if (exact[f] > exact_high) exact_high = exact[f];
      if (exact[f] < exact_low) exact_low = exact[f];
    end
    for (int f = 3; f >= 0; f--) begin
      if (exact[f] == exact_low) best = 2'(f);
    end
  end

  // No candidate wraps the wide metric, and the spread is below the bound
  always_comb begin
    for (int f = 0; f < 4; f++) begin
      assume (i_true_metrics[f] <= {2'b00, {(TRUE_W - 2) {1'b1}}});
    end
    assume (exact_high - exact_low < TRUE_W'(BOUND));
  end

  // ===========================================================================
  // Leaf as shipped, both stages on one clock
  // ===========================================================================

  pm_t  [3:0] metrics;
  pm_t        metric;
  logic [1:0] decision;
  logic       survivor;

  always_comb begin
    for (int f = 0; f < 4; f++) metrics[f] = pm_t'(i_true_metrics[f]);
  end

  eru_acs4 #(
      .PREFIX_W   (0),
      .CHECK_EXACT(1'b0)
  ) u_acs (
      .i_add_clk   (i_clk),
      .i_select_clk(i_clk),
      .i_metrics   (metrics),
      .i_bm        (i_bm),
      .i_survivors ('0),
      .o_metric    (metric),
      .o_decision  (decision),
      .o_survivor  (survivor)
  );

  // ===========================================================================
  // Reference two cycles behind
  // ===========================================================================

  logic [1:0]       filled_r = '0;
  pm_t  [1:0]       metric_r;
  logic [1:0][1:0]  best_r;

  always_ff @(posedge i_clk) begin
    filled_r <= {filled_r[0], 1'b1};
    metric_r <= {metric_r[0], pm_t'(exact_low)};
    best_r   <= {best_r[0], best};
  end

  a_true_order :
  assert property (@(posedge i_clk) !filled_r[1] || (decision == best_r[1] && metric == metric_r[1]));

  // ===========================================================================
  // One bit less
  // ===========================================================================

  // A compare of the low PM_W - 1 bits of two candidates that lie within the
  // specification's candidate spread gets their order wrong.
  logic [NARROW_W-1:0] narrow_difference;
  logic                narrow_wrong;

  always_comb begin
    narrow_difference = NARROW_W'(exact[1] - exact[0]);
    narrow_wrong = narrow_difference[NARROW_W-1] != (exact[1] < exact[0]);
  end

  always_comb begin
    c_narrow_wrong : cover (narrow_wrong && exact_high - exact_low <= TRUE_W'(SPEC_SPREAD));
  end

endmodule
