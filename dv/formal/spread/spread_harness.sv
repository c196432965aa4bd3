// =============================================================================
// spread_harness.sv : proof harness of one trellis step's spread
// =============================================================================

module spread_harness
  import eru_pkg::*;
#(
    parameter bit FORWARD = 1'b1,
    parameter int STEP    = 1,
    parameter int LENGTH  = L_MAX
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input bm4_t      [  STEPS-1:0][WINDOWS-1:0] i_bm,
    input step_tag_t [  STEPS-1:0]              i_step_tags,
    input word_tag_t                            i_tag,
    input pm_t                                  i_floor,
    input logic      [STATE_W-1:0]              i_pick_state,
    input logic      [        1:0]              i_pick_branch,
    input logic      [    L_MAX:1][2*L_MAX-1:0] i_path
);

  // ===========================================================================
  // Bounds of the specification
  // ===========================================================================

  // Branch metrics are at most 2,046, and every state reaches every state in
  // REACH steps, so the stored spread is at most REACH branches and the
  // candidate spread one branch more (8,184 at L = 5).
  localparam int RADIX = 4;
  localparam int BRANCH_LIMIT = 2046;
  localparam int LIVE = 2 ** LENGTH;
  localparam int REACH = (LENGTH + 1) / 2;
  localparam int PRIOR_LIMIT = ((STEP < REACH) ? STEP : REACH) * BRANCH_LIMIT;
  localparam int METRIC_LIMIT = ((STEP + 1 < REACH) ? STEP + 1 : REACH) * BRANCH_LIMIT;
  localparam int CANDIDATE_LIMIT = PRIOR_LIMIT + BRANCH_LIMIT;
  localparam int ADD = 2 * STEP;
  localparam int SELECT = 2 * STEP + 1;

  if (CANDIDATE_LIMIT >= 2 ** (PM_W - 1)) begin : g_bound_check
    $error("candidate spread reaches the compare bound");
  end

  // Previous state of branch f into state s, (4s + f) mod 2^L forward and
  // (f 2^L + s) >> 2 backward, written with bit operations because the state
  // is a free value here
  function automatic logic [STATE_W-1:0] predecessor(logic [STATE_W-1:0] state, logic [1:0] branch);
    if (FORWARD) return ((state << 2) | STATE_W'(branch)) & STATE_W'(LIVE - 1);
    return (state >> 2) | (STATE_W'(branch) << (LENGTH - 2));
  endfunction

  // State that reaches state s in i steps along the branches of a path, the
  // branch of the first step back in its low two bits
  function automatic logic [STATE_W-1:0] ancestor(logic [STATE_W-1:0] state,
                                                  logic [2*L_MAX-1:0] path, int steps);
    logic [STATE_W-1:0] result;
    result = state;
    for (int i = 0; i < steps; i++) result = predecessor(result, path[2*i+:2]);
    return result;
  endfunction

  // a - b read as a signed PM_W-bit number lies in 0 to limit
  function automatic logic in_window(pm_t a, pm_t b, int limit);
    pm_t difference;
    difference = a - b;
    return !difference[PM_W-1] && difference <= pm_t'(limit);
  endfunction

  // ===========================================================================
  // Reset, branch metrics and length
  // ===========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Every word has the trellis length under test: an NRZ word of L = LENGTH
  // or a PAM4 word of L_p = LENGTH / 2, whose trellis the specification
  // makes that of L = 2 L_p. A stored metric depends only on the values its
  // own word met two and one cycles before, so traces that mix lengths add
  // no case.
  function automatic logic of_length(word_tag_t tag);
    if (tag.mode == MODE_PAM4) return 2 * int'(tag.l) == LENGTH && int'(tag.l) <= PAM4_L_MAX;
    return int'(tag.l) == LENGTH;
  endfunction

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (of_length(i_tag));
    for (int w = 0; w < WINDOWS; w++) assume (i_bm[STEP][w] <= bm4_t'(BRANCH_LIMIT));
  end

  // Picked states and branch, held for the whole trace
  logic [STATE_W-1:0] pick_state_r;
  logic [        1:0] pick_branch_r;

  always_ff @(posedge i_clk) begin
    pick_state_r  <= i_pick_state;
    pick_branch_r <= i_pick_branch;
  end

  always_comb begin
    assume (int'(i_pick_state) < LIVE);
    if (started_r) begin
      assume (i_pick_state == pick_state_r);
      assume (i_pick_branch == pick_branch_r);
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
  // Metrics before the step
  // ===========================================================================

  // The job cuts the metric registers of the step before. Their values are
  // assumed to lie in the window that that step's own proof gives: every
  // metric within PRIOR_LIMIT above a floor that one of them equals, and for
  // every i up to REACH a state that reaches the picked state in i steps
  // within REACH - i branches of the floor. The free path of each i names
  // that state, the branch of the first step back in its low two bits.
  pm_t       [LIVE-1:0] prior;
  pm_t                  floor;
  word_tag_t            add_tag;

  assign add_tag = u_trellis.stage_tag[ADD];

  if (STEP == 0) begin : g_start
    assign prior = '0;
    assign floor = '0;
  end else begin : g_cut
    assign prior = u_trellis.step_metrics[STEP-1][LIVE-1:0];
    assign floor = i_floor;

    logic window_ok;
    logic reach_ok;

    always_comb begin
      window_ok = 1'b1;
      for (int t = 0; t < LIVE; t++) begin
        if (!in_window(prior[t], floor, PRIOR_LIMIT)) window_ok = 1'b0;
      end
      reach_ok = 1'b1;
      for (int i = 1; i <= REACH; i++) begin
        if (!in_window(
                prior[ancestor(i_pick_state, i_path[i], i)], floor, (REACH - i) * BRANCH_LIMIT
            ))
          reach_ok = 1'b0;
      end
    end

    always_comb begin
      if (add_tag.valid && of_length(add_tag)) begin
        assume (window_ok);
        assume (reach_ok);
      end
    end
  end

  // Floor and paths of the word in the select stage and in the stored metrics
  pm_t                         pair_floor_r;
  pm_t                         stored_floor_r;
  logic [L_MAX:1][2*L_MAX-1:0] pair_path_r;
  logic [L_MAX:1][2*L_MAX-1:0] stored_path_r;

  always_ff @(posedge i_clk) begin
    pair_floor_r   <= floor;
    stored_floor_r <= pair_floor_r;
    pair_path_r    <= i_path;
    stored_path_r  <= pair_path_r;
  end

  // ===========================================================================
  // Step under proof
  // ===========================================================================

  pm_t       [LIVE-1:0][RADIX-1:0] candidate;
  pm_t       [LIVE-1:0][      1:0] pair;
  pm_t       [LIVE-1:0]            stored;
  word_tag_t                       pair_tag;
  word_tag_t                       stored_tag;

  for (genvar s = 0; s < LIVE; s++) begin : g_state
    assign candidate[s] = u_trellis.g_step[STEP].g_state[s].u_acs.candidate;
    assign pair[s][0]   = u_trellis.g_step[STEP].g_state[s].u_acs.low_metric_r;
    assign pair[s][1]   = u_trellis.g_step[STEP].g_state[s].u_acs.high_metric_r;
    assign stored[s]    = u_trellis.step_metrics[STEP][s];
  end

  assign pair_tag   = u_trellis.tag_r[ADD];
  assign stored_tag = u_trellis.tag_r[SELECT];

  logic candidate_ok;
  logic pair_ok;
  logic window_ok;

  // One candidate, one pair winner and the stored metric of the picked state,
  // each in the window above its word's floor
  always_comb begin
    candidate_ok = in_window(candidate[i_pick_state][i_pick_branch], floor, CANDIDATE_LIMIT);
    pair_ok = in_window(pair[i_pick_state][i_pick_branch[0]], pair_floor_r, CANDIDATE_LIMIT);
    window_ok = in_window(stored[i_pick_state], stored_floor_r, METRIC_LIMIT);
  end

  // For i below REACH, the state that reaches the picked state in i steps
  // along the first i branches of path i + 1 lies within REACH - i branches
  // of the floor. The least stored metric lies at or above the floor, so this
  // gives the assumption of the next step with that metric as its floor.
  for (genvar i = 1; i < REACH; i++) begin : g_reach
    logic reach_ok;

    assign reach_ok = in_window(
        stored[ancestor(
            i_pick_state, stored_path_r[i+1], i
        )],
        stored_floor_r,
        (REACH - i) * BRANCH_LIMIT
    );

    always_comb begin
      if (started_r && stored_tag.valid && of_length(stored_tag)) begin
        a_reach : assert (reach_ok);
      end
    end
  end

  always_comb begin
    if (started_r && add_tag.valid && of_length(add_tag)) begin
      a_candidate : assert (candidate_ok);
    end
    if (started_r && pair_tag.valid && of_length(pair_tag)) begin
      a_pair : assert (pair_ok);
    end
    if (started_r && stored_tag.valid && of_length(stored_tag)) begin
      a_window : assert (window_ok);
    end
  end

  // A PAM4 word reaches the stored metrics of the step, so the assertions
  // above are checked on PAM4 words too. Only the cover task of a job reads
  // this.
  if (LENGTH % 2 == 0 && LENGTH / 2 <= PAM4_L_MAX) begin : g_pam4
    always_comb begin
      if (started_r) c_pam4_stored : cover (stored_tag.valid && stored_tag.mode == MODE_PAM4);
    end
  end

endmodule
