// =============================================================================
// eru_acs4.sv : radix-4 add-compare-select cell
// =============================================================================

module eru_acs4
  import eru_pkg::*;
#(
    parameter  int PREFIX_W    = 0,
    parameter  bit CHECK_EXACT = 1'b1,
    localparam int PORT_W      = (PREFIX_W > 0) ? PREFIX_W : 1
) (
    input  logic                          i_add_clk,
    input  logic                          i_select_clk,
    input  pm_t  [       3:0]             i_metrics,
    input  bm4_t [       3:0]             i_bm,
    // Unused at the first survivor step, which has no prefix to carry
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       3:0][PORT_W-1:0] i_survivors,
    /* verilator lint_on UNUSEDSIGNAL */
    output pm_t                           o_metric,
    output logic [       1:0]             o_decision,
    output logic [PORT_W-1:0]             o_survivor
);

  localparam int RADIX = 4;
  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int METRIC_SPREAD = ((L_MAX + 1) / 2) * BRANCH_MAX;
  localparam int WIDE_W = PM_W + 3;

  // a < b for metrics held modulo 2^PM_W
  function automatic logic less_mod(pm_t a, pm_t b);
    pm_t difference;
    difference = a - b;
    return difference[PM_W-1];
  endfunction

  // ===========================================================================
  // Stage one: add, compare pairs
  // ===========================================================================

  pm_t  [RADIX-1:0] candidate;
  logic             pick_one;
  logic             pick_three;
  pm_t              low_metric_r;
  pm_t              high_metric_r;
  logic             low_pick_r;
  logic             high_pick_r;

  always_comb begin
    for (int f = 0; f < RADIX; f++) begin
      candidate[f] = i_metrics[f] + pm_t'(i_bm[f]);
    end
  end

  assign pick_one   = less_mod(candidate[1], candidate[0]);
  assign pick_three = less_mod(candidate[3], candidate[2]);

  always_ff @(posedge i_add_clk) begin
    low_metric_r  <= pick_one ? candidate[1] : candidate[0];
    low_pick_r    <= pick_one;
    high_metric_r <= pick_three ? candidate[3] : candidate[2];
    high_pick_r   <= pick_three;
  end

  // ===========================================================================
  // Stage two: compare winners, select
  // ===========================================================================

  logic       pick_high;
  logic [1:0] decision_nxt;
  pm_t        metric_r;
  logic [1:0] decision_r;

  assign pick_high    = less_mod(high_metric_r, low_metric_r);
  assign decision_nxt = pick_high ? {1'b1, high_pick_r} : {1'b0, low_pick_r};

  always_ff @(posedge i_select_clk) begin
    metric_r   <= pick_high ? high_metric_r : low_metric_r;
    decision_r <= decision_nxt;
  end

  assign o_metric   = metric_r;
  assign o_decision = decision_r;

  if (PREFIX_W > 0) begin : g_survivor
    logic [PREFIX_W-1:0] survivor_r;

    always_ff @(posedge i_select_clk) begin
      survivor_r <= i_survivors[decision_nxt];
    end

    assign o_survivor = survivor_r;
  end else begin : g_no_survivor
    assign o_survivor = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Exact candidates, rebuilt from the offsets to predecessor 0. They are
  // exact while the predecessors lie within the metric spread bound.
  if (CHECK_EXACT) begin : g_check_exact
    logic signed [WIDE_W-1:0] offset        [RADIX];
    logic signed [WIDE_W-1:0] exact         [RADIX];
    logic signed [WIDE_W-1:0] offset_high;
    logic signed [WIDE_W-1:0] offset_low;
    logic                     within_bound;
    logic                     exact_one;
    logic                     exact_three;
    logic                     exact_high;
    logic                     compare_exact;

    always_comb begin
      offset_high  = '0;
      offset_low   = '0;
      within_bound = 1'b1;
      for (int f = 0; f < RADIX; f++) begin
        offset[f] = WIDE_W'(signed'(pm_t'(i_metrics[f] - i_metrics[0])));
        exact[f]  = offset[f] + signed'(WIDE_W'(i_bm[f]));
        if (offset[f] > offset_high) offset_high = offset[f];
        if (offset[f] < offset_low) offset_low = offset[f];
        if (i_bm[f] > bm4_t'(BRANCH_MAX)) within_bound = 1'b0;
      end
      if (offset_high - offset_low > signed'(WIDE_W'(METRIC_SPREAD))) within_bound = 1'b0;

      exact_one = exact[1] < exact[0];
      exact_three = exact[3] < exact[2];
      exact_high = (exact_three ? exact[3] : exact[2]) < (exact_one ? exact[1] : exact[0]);
      compare_exact = !within_bound || (pick_one == exact_one && pick_three == exact_three &&
          less_mod(pick_three ? candidate[3] : candidate[2],
                   pick_one ? candidate[1] : candidate[0]) == exact_high);
    end

    // Modulo compare equals the true compare under the spread bound, for both
    // pair compares and for the compare of their winners. The metrics have no
    // reset, and the gated clock can tick on unknown enables in the cycle
    // before the first reset reaches the trellis, so simulation leaves
    // unknown candidates out. A proof has no unknown values.
`ifdef FORMAL
    a_compare_exact :
    assert property (@(posedge i_add_clk) compare_exact);
`else
    a_compare_exact :
    assert property (@(posedge i_add_clk) $isunknown(candidate) || compare_exact);
`endif
  end

endmodule
