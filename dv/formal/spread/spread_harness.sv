// =============================================================================
// spread_harness.sv : proof harness of the trellis metric spread
// =============================================================================

module spread_harness
  import eru_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input logic                               i_clk,
    input bm4_t      [STEPS-1:0][WINDOWS-1:0] i_bm,
    input step_tag_t [STEPS-1:0]              i_step_tags,
    input word_tag_t                          i_tag
);

  localparam int RADIX = 4;
  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int METRIC_SPREAD = ((L_MAX + 1) / 2) * BRANCH_MAX;
  localparam int CANDIDATE_SPREAD = METRIC_SPREAD + BRANCH_MAX;
  localparam int BOUND = 2 ** (PM_W - 1);
  localparam int OFFSET_W = PM_W + 2;

  typedef logic signed [OFFSET_W-1:0] offset_t;

  function automatic int predecessor(int state, int branch, int length);
    if (FORWARD) return (RADIX * state + branch) & ((1 << length) - 1);
    return ((branch << length) + state) >> 2;
  endfunction

  // Offset of a from the reference, read as a signed PM_W-bit number
  function automatic offset_t offset(pm_t a, pm_t reference);
    return OFFSET_W'(signed'(pm_t'(a - reference)));
  endfunction

  // ===========================================================================
  // Reset and inputs
  // ===========================================================================

  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  always_comb begin
    assume (!i_tag.valid || (i_tag.l >= l_t'(L_MIN) && i_tag.l <= l_t'(L_MAX)));
    for (int j = 0; j < STEPS; j++) begin
      for (int w = 0; w < WINDOWS; w++) assume (i_bm[j][w] <= bm4_t'(BRANCH_MAX));
    end
  end

  // ===========================================================================
  // Trellis as shipped, scan clock enable off
  // ===========================================================================

  pm_t       [STATES-1:0] metrics;
  surv_t     [STATES-1:0] survivors;
  word_tag_t              tag;

  eru_trellis #(
      .FORWARD(FORWARD)
  ) u_trellis (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_test_en  (1'b0),
      .i_bm       (i_bm),
      .i_step_tags(i_step_tags),
      .i_tag      (i_tag),
      .o_metrics  (metrics),
      .o_survivors(survivors),
      .o_tag      (tag)
  );

  // Every word in the trellis has a legal L
  logic tags_legal;

  always_comb begin
    tags_legal = 1'b1;
    for (int k = 0; k < TRELLIS_LAT; k++) begin
      if (u_trellis.tag_r[k].valid &&
          (u_trellis.tag_r[k].l < l_t'(L_MIN) || u_trellis.tag_r[k].l > l_t'(L_MAX))) begin
        tags_legal = 1'b0;
      end
    end
  end

  always_comb begin
    a_tags_legal : assert (!rst_n_r || tags_legal);
  end

  // ===========================================================================
  // Spread of every step
  // ===========================================================================

  // Stored metrics after step j belong to the word of tag stage 2j + 1, the
  // pair winners of the add stage to tag stage 2j, and the candidates formed
  // in step j to the word entering stage 2j.
  for (genvar j = 0; j < STEPS; j++) begin : g_step
    pm_t       [STATES-1:0]            stored;
    pm_t       [STATES-1:0][      1:0] pair;
    pm_t       [STATES-1:0][RADIX-1:0] candidate;
    word_tag_t                         stored_tag;
    word_tag_t                         pair_tag;
    word_tag_t                         candidate_tag;

    for (genvar s = 0; s < STATES; s++) begin : g_state
      assign stored[s]    = u_trellis.step_metrics[j][s];
      assign pair[s][0]   = u_trellis.g_step[j].g_state[s].u_acs.low_metric_r;
      assign pair[s][1]   = u_trellis.g_step[j].g_state[s].u_acs.high_metric_r;
      assign candidate[s] = u_trellis.g_step[j].g_state[s].u_acs.candidate;
    end

    assign stored_tag    = u_trellis.tag_r[2*j+1];
    assign pair_tag      = u_trellis.tag_r[2*j];
    assign candidate_tag = u_trellis.stage_tag[2*j];

    // Checks at each L, so that every index is a constant. Every state's
    // predecessors hold a metric within one branch of the least one, which
    // bounds the spread after the next step.
    logic [L_MAX:L_MIN] stored_ok;
    logic [L_MAX:L_MIN] pair_ok;
    logic [L_MAX:L_MIN] candidate_ok;

    for (genvar l = L_MIN; l <= L_MAX; l++) begin : g_length
      localparam int LIVE = 2 ** l;

      // Stored metrics
      offset_t [LIVE-1:0] stored_offset;
      offset_t            stored_high;
      offset_t            stored_low;

      always_comb begin
        stored_high = '0;
        stored_low  = '0;
        for (int s = 0; s < LIVE; s++) begin
          stored_offset[s] = offset(stored[s], stored[0]);
          if (stored_offset[s] > stored_high) stored_high = stored_offset[s];
          if (stored_offset[s] < stored_low) stored_low = stored_offset[s];
        end
        stored_ok[l] = stored_high - stored_low <= offset_t'(METRIC_SPREAD);
        for (int s = 0; s < LIVE; s++) begin
          offset_t reach;
          reach = stored_offset[predecessor(s, 0, l)];
          for (int f = 1; f < RADIX; f++) begin
            if (stored_offset[predecessor(s, f, l)] < reach)
              reach = stored_offset[predecessor(s, f, l)];
          end
          if (reach - stored_low > offset_t'(BRANCH_MAX)) stored_ok[l] = 1'b0;
        end
      end

      // Pair winners lie within one candidate spread above the least state
      // result, and the state results keep the spread and reach above.
      offset_t [LIVE-1:0][1:0] pair_offset;
      offset_t [LIVE-1:0]      result_offset;
      offset_t                 pair_high;
      offset_t                 result_high;
      offset_t                 result_low;

      always_comb begin
        pair_high   = '0;
        result_high = '0;
        result_low  = '0;
        for (int s = 0; s < LIVE; s++) begin
          pair_offset[s][0] = offset(pair[s][0], pair[0][0]);
          pair_offset[s][1] = offset(pair[s][1], pair[0][0]);
          result_offset[s]  = (pair_offset[s][1] < pair_offset[s][0]) ? pair_offset[s][1] :
              pair_offset[s][0];
          if (pair_offset[s][0] > pair_high) pair_high = pair_offset[s][0];
          if (pair_offset[s][1] > pair_high) pair_high = pair_offset[s][1];
          if (result_offset[s] > result_high) result_high = result_offset[s];
          if (result_offset[s] < result_low) result_low = result_offset[s];
        end
        pair_ok[l] = pair_high - result_low <= offset_t'(CANDIDATE_SPREAD) &&
            result_high - result_low <= offset_t'(METRIC_SPREAD);
        for (int s = 0; s < LIVE; s++) begin
          offset_t reach;
          reach = result_offset[predecessor(s, 0, l)];
          for (int f = 1; f < RADIX; f++) begin
            if (result_offset[predecessor(s, f, l)] < reach)
              reach = result_offset[predecessor(s, f, l)];
          end
          if (reach - result_low > offset_t'(BRANCH_MAX)) pair_ok[l] = 1'b0;
        end
      end

      // Candidates of the step
      offset_t candidate_high;
      offset_t candidate_low;

      always_comb begin
        candidate_high = '0;
        candidate_low  = '0;
        for (int s = 0; s < LIVE; s++) begin
          for (int f = 0; f < RADIX; f++) begin
            offset_t candidate_offset;
            candidate_offset = offset(candidate[s][f], candidate[0][0]);
            if (candidate_offset > candidate_high) candidate_high = candidate_offset;
            if (candidate_offset < candidate_low) candidate_low = candidate_offset;
          end
        end
        candidate_ok[l] = candidate_high - candidate_low <= offset_t'(CANDIDATE_SPREAD);
      end
    end

    always_comb begin
      a_stored : assert (!rst_n_r || !stored_tag.valid || stored_ok[stored_tag.l]);
      a_pair : assert (!rst_n_r || !pair_tag.valid || pair_ok[pair_tag.l]);
      a_candidate : assert (!rst_n_r || !candidate_tag.valid || candidate_ok[candidate_tag.l]);
    end
  end

  // The bound is PM_W - 1 bits, so the spread limits checked above leave
  // every compare exact
  if (CANDIDATE_SPREAD >= BOUND) begin : g_bound_check
    $error("candidate spread reaches the compare bound");
  end

endmodule
