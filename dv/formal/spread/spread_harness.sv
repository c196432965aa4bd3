// =============================================================================
// spread_harness.sv : proof harness of the trellis metric spread
// =============================================================================

module spread_harness
  import eru_pkg::*;
#(
    parameter bit FORWARD = 1'b1,
    parameter bit ODD     = 1'b1
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input bm4_t      [STEPS-1:0][WINDOWS-1:0] i_bm,
    input step_tag_t [STEPS-1:0]              i_step_tags,
    input word_tag_t                          i_tag
);

  localparam int RADIX = 4;
  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int BOUND = 2 ** (PM_W - 1);

  // Steps after which every state reaches every state at memory L
  function automatic int reach_steps(int length);
    return (length + 1) / 2;
  endfunction

  function automatic int predecessor(int state, int branch, int length);
    if (FORWARD) return (RADIX * state + branch) % (2 ** length);
    return ((branch << length) + state) >> 2;
  endfunction

  // States from which state s is reached in i steps at memory L
  function automatic logic [STATES-1:0] ancestors(int state, int steps, int length);
    logic [STATES-1:0] set;
    logic [STATES-1:0] next;
    set = '0;
    set[state] = 1'b1;
    for (int i = 0; i < steps; i++) begin
      next = '0;
      for (int p = 0; p < 2 ** length; p++) begin
        if (set[p]) begin
          for (int f = 0; f < RADIX; f++) next[predecessor(p, f, length)] = 1'b1;
        end
      end
      set = next;
    end
    return set;
  endfunction

  // a - b read as a signed PM_W-bit number is at most limit
  function automatic logic at_most(pm_t a, pm_t b, int limit);
    return signed'(pm_t'(a - b)) <= signed'(PM_W'(limit));
  endfunction

  // a and b differ by at most limit. Both bounds are checked, because a
  // difference of 2^(PM_W-1) reads as negative in either order.
  function automatic logic close(pm_t a, pm_t b, int limit);
    return signed'(pm_t'(a - b)) <= signed'(PM_W'(limit)) &&
        signed'(pm_t'(a - b)) >= signed'(PM_W'(-limit));
  endfunction

  // ===========================================================================
  // Reset and branch metrics
  // ===========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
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
      .i_rst_n    (i_rst_n),
      .i_test_en  (1'b0),
      .i_bm       (i_bm),
      .i_step_tags(i_step_tags),
      .i_tag      (i_tag),
      .o_metrics  (metrics),
      .o_survivors(survivors),
      .o_tag      (tag)
  );

  // ===========================================================================
  // Spread of every step
  // ===========================================================================

  // The metrics after step j belong to the word of tag stage 2j + 1, the pair
  // winners to tag stage 2j, and the candidates to the word entering stage
  // 2j. Each check is made at every legal L, so that every index is a
  // constant, and holds for a valid word of that L.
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

    for (genvar l = L_MIN; l <= L_MAX; l++) begin : g_length
      localparam int LIVE = 2 ** l;
      localparam int REACH = reach_steps(l);
      localparam int METRIC_LIMIT = ((j + 1 < REACH) ? j + 1 : REACH) * BRANCH_MAX;
      localparam int CANDIDATE_LIMIT = ((j < REACH) ? j : REACH) * BRANCH_MAX + BRANCH_MAX;

      if (CANDIDATE_LIMIT >= BOUND) begin : g_bound_check
        $error("candidate spread reaches the compare bound");
      end

      logic stored_ok;
      logic pair_ok;
      logic candidate_ok;

      // Stored metrics: the spread, and for every i below REACH the least
      // metric of the states that reach a state in i steps lies within
      // REACH - i branches of the least metric of all. The second part makes
      // the check inductive over one step.
      always_comb begin
        stored_ok = 1'b1;
        for (int s = 0; s < LIVE; s++) begin
          for (int t = s + 1; t < LIVE; t++) begin
            if (!close(stored[s], stored[t], METRIC_LIMIT)) stored_ok = 1'b0;
          end
        end
        for (int i = 1; i < REACH; i++) begin
          for (int s = 0; s < LIVE; s++) begin
            logic [STATES-1:0] set;
            set = ancestors(s, i, l);
            for (int t = 0; t < LIVE; t++) begin
              logic near;
              near = 1'b0;
              for (int p = 0; p < LIVE; p++) begin
                if (set[p] && at_most(stored[p], stored[t], (REACH - i) * BRANCH_MAX)) near = 1'b1;
              end
              if (!near) stored_ok = 1'b0;
            end
          end
        end
      end

      // Pair winners, the candidates of the second compare
      always_comb begin
        pair_ok = 1'b1;
        for (int s = 0; s < LIVE; s++) begin
          if (!close(pair[s][0], pair[s][1], CANDIDATE_LIMIT)) pair_ok = 1'b0;
        end
      end

      // Candidates of the pair compares
      always_comb begin
        candidate_ok = 1'b1;
        for (int s = 0; s < LIVE; s++) begin
          for (int f = 0; f < RADIX; f++) begin
            for (int g = f + 1; g < RADIX; g++) begin
              if (!close(candidate[s][f], candidate[s][g], CANDIDATE_LIMIT)) candidate_ok = 1'b0;
            end
          end
        end
      end

      // Steps of the other parity are cut at their metric registers, and their
      // own check is assumed on the free values
      if ((j % 2 == 1) == ODD) begin : g_proved
        always_comb begin
          a_stored :
          assert (!started_r || !stored_tag.valid || stored_tag.l != l_t'(l) || stored_ok);
          a_pair : assert (!started_r || !pair_tag.valid || pair_tag.l != l_t'(l) || pair_ok);
          a_candidate :
          assert (!started_r || !candidate_tag.valid || candidate_tag.l != l_t'(l) || candidate_ok);
        end
      end else begin : g_cut
        always_comb begin
          assume (!stored_tag.valid || stored_tag.l != l_t'(l) || stored_ok);
        end
      end
    end
  end

endmodule
