// =============================================================================
// tb_trellis.sv : trellis pair and merge against a reference Viterbi
// =============================================================================

module tb_trellis;
  import eru_pkg::*;
  import tb_util_pkg::*;
  import trellis_model_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RING = 64;
  localparam int MERGE_DUE = TRELLIS_LAT + MERGE_LAT;
  localparam int CYCLE_LIMIT = 60000;
  localparam int NOISE_ROWS = 16;

  localparam int MODES = 2;

  // Words of each metric kind at each mode and L in the opening sweep
  localparam int KIND_WORDS[KIND_COUNT] = '{40, 20, 4, 10, 10, 40, 6};

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   test_en;
  bm4_t      [   DIRECTIONS-1:0][ STEPS-1:0][WINDOWS-1:0] bm;
  step_tag_t [        STEPS-1:0]                          step_tags;
  word_tag_t                                              tag_in;
  pm_t       [   DIRECTIONS-1:0][STATES-1:0]              metrics;
  surv_t     [   DIRECTIONS-1:0][STATES-1:0]              survivors;
  word_tag_t [   DIRECTIONS-1:0]                          trellis_tags;
  logic      [BLOCK_SYMBOLS-1:0]                          bits;
  word_tag_t                                              merge_tag;

  for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
    eru_trellis #(
        .FORWARD(direction == FORWARD_DIR)
    ) u_trellis (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_test_en  (test_en),
        .i_bm       (bm[direction]),
        .i_step_tags(step_tags),
        .i_tag      (tag_in),
        .o_metrics  (metrics[direction]),
        .o_survivors(survivors[direction]),
        .o_tag      (trellis_tags[direction])
    );
  end

  eru_merge u_merge (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_fwd_metrics  (metrics[FORWARD_DIR]),
      .i_fwd_survivors(survivors[FORWARD_DIR]),
      .i_bwd_metrics  (metrics[BACKWARD_DIR]),
      .i_bwd_survivors(survivors[BACKWARD_DIR]),
      .i_tag          (trellis_tags[FORWARD_DIR]),
      .o_bits         (bits),
      .o_tag          (merge_tag)
  );

  initial begin
    clk     = 1'b0;
    rst_n   = 1'b0;
    test_en = 1'b0;
    forever #1 clk = ~clk;
  end

  // The ACS cells have no reset, and at the first rising edge their metrics
  // and branch metrics are still unknown. Assertions are switched on after
  // the first edge that samples reset.
  initial begin
    $assertoff;
    do @(posedge clk); while (rst_n !== 1'b0);
    @(negedge clk);
    $asserton;
  end

  // ===========================================================================
  // Plan
  // ===========================================================================

  plan_item_t                plan     [         $];
  int unsigned               seed = 1;
  bm4_t        [WINDOWS-1:0] noise    [NOISE_ROWS];

  function automatic void add_item(item_kind_t kind, int count);
    plan_item_t item;
    item.kind    = kind;
    item.metric_kind = KIND_SYMBOL;
    item.mode    = MODE_NRZ;
    item.length  = L_MAX;
    item.count   = count;
    plan.push_back(item);
  endfunction

  function automatic void add_word(kind_t metric_kind, mode_t mode, int length);
    plan_item_t item;
    item.kind    = ITEM_WORD;
    item.metric_kind = metric_kind;
    item.mode    = mode;
    item.length  = length;
    item.count   = 1;
    plan.push_back(item);
  endfunction

  function automatic kind_t random_kind();
    int roll = pick(0, 99);
    if (roll < 40) return KIND_SYMBOL;
    if (roll < 55) return KIND_UNIFORM;
    if (roll < 70) return KIND_WRAP;
    if (roll < 80) return KIND_BINARY;
    if (roll < 88) return KIND_PAIRS;
    if (roll < 94) return KIND_EQUAL;
    return KIND_CONE;
  endfunction

  // About a third of the random words are PAM4, so that both modes and every
  // L meet back to back
  function automatic void add_random_word();
    if (pick(0, 2) == 0) add_word(random_kind(), MODE_PAM4, pick_l(MODE_PAM4));
    else add_word(random_kind(), MODE_NRZ, pick_l(MODE_NRZ));
  endfunction

  function automatic void add_gap();
    int roll = pick(0, 99);
    if (roll < 50) return;
    if (roll < 85) add_item(ITEM_IDLE, pick(1, 3));
    else add_item(ITEM_IDLE, pick(4, 40));
  endfunction

  initial begin
    seed = plusarg_seed();
    seed_xorshift_star(seed);
    for (int i = 0; i < NOISE_ROWS * WINDOWS; i++)
    noise[i/WINDOWS][i%WINDOWS] = bm4_t'(next_random());
    add_item(ITEM_RESET, 4);

    // Every mode, L and kind of metric, back to back
    for (int l = L_MIN; l <= L_MAX; l++) begin
      for (int kind = 0; kind < KIND_COUNT; kind++) begin
        repeat (KIND_WORDS[kind]) add_word(kind_t'(kind), MODE_NRZ, l);
      end
    end
    for (int l = PAM4_L_MIN; l <= PAM4_L_MAX; l++) begin
      for (int kind = 0; kind < KIND_COUNT; kind++) begin
        repeat (KIND_WORDS[kind]) add_word(kind_t'(kind), MODE_PAM4, l);
      end
    end

    // Mode and L changing on every word
    repeat (1500) add_random_word();

    // Gaps
    repeat (1500) begin
      add_gap();
      add_random_word();
    end

    // Gates forced open
    add_item(ITEM_TEST_EN, 1);
    repeat (300) begin
      add_gap();
      add_random_word();
    end
    add_item(ITEM_TEST_EN, 0);

    // Reset with words in flight, and a word right after it
    repeat (3) begin
      repeat (pick(5, 40)) add_random_word();
      add_item(ITEM_RESET, pick(1, 3));
      repeat (60) add_random_word();
    end
  end

  // ===========================================================================
  // Drive and check
  // ===========================================================================

  word_case ring             [      RING];
  int       cycle;
  int       idle_left;
  int       reset_left;
  int       last_issue = -1;
  int       last_l;
  mode_t    last_mode;
  int       issued;
  int       discarded;
  int       checked;
  int       words_per_length [     MODES] [   L_MAX+1];
  int       acs_ties;
  int       merge_ties;
  int       wraps            [DIRECTIONS];
  int       widest           [     MODES] [DIRECTIONS];
  int       full_pam4_metric;
  int       l_changes;
  int       mode_changes;
  int       back_to_back;
  int       gaps;
  int       open_gate_words;
  int       resets_in_flight;

  function automatic void check_trellis(word_case expected);
    for (int d = 0; d < DIRECTIONS; d++) begin
      if (expected == null) begin
        if (trellis_tags[d].valid) begin
          $fatal(1, "tb_trellis: cycle %0d, direction %0d: unexpected valid tag", cycle, d);
        end
      end else begin
        if (trellis_tags[d] !== expected.tag) begin
          $fatal(1, "tb_trellis: cycle %0d, direction %0d: tag %h, expected %h", cycle, d,
                 trellis_tags[d], expected.tag);
        end
        for (int s = 0; s < 2 ** expected.l; s++) begin
          if (metrics[d][s] !== pm_t'(expected.final_metric[d][s])) begin
            $fatal(
                1,
                "tb_trellis: cycle %0d, direction %0d, %s L %0d, %s: metric %0d is %0d, expected %0d mod 2^%0d",
                cycle, d, expected.mode.name(), expected.length, expected.kind.name(), s,
                metrics[d][s], expected.final_metric[d][s], PM_W);
          end
        end
      end
    end
  endfunction

  function automatic void check_merge(word_case expected);
    if (expected == null) begin
      if (merge_tag.valid) $fatal(1, "tb_trellis: cycle %0d: unexpected merge output", cycle);
      return;
    end
    if (merge_tag !== expected.tag) begin
      $fatal(1, "tb_trellis: cycle %0d: merge tag %h, expected %h", cycle, merge_tag, expected.tag);
    end
    if (bits !== expected.bits) begin
      $fatal(1, "tb_trellis: cycle %0d, %s L %0d, %s: bits %h, expected %h (winner %0d)", cycle,
             expected.mode.name(), expected.length, expected.kind.name(), bits, expected.bits,
             expected.winner);
    end

    checked++;
    words_per_length[expected.mode][expected.length]++;
    acs_ties += expected.acs_ties;
    if (expected.merge_tie) merge_ties++;
    for (int d = 0; d < DIRECTIONS; d++) begin
      if (expected.wrapped[d]) wraps[d]++;
      if (expected.max_spread[d] > widest[expected.mode][d]) begin
        widest[expected.mode][d] = expected.max_spread[d];
      end
    end
    if (expected.mode == MODE_PAM4 && expected.kind inside {KIND_EQUAL, KIND_CONE}) begin
      for (int w = 0; w < 2 ** (expected.l + 2); w++) begin
        if (expected.bm[FORWARD_DIR][0][w] == BM_MAX) begin
          full_pam4_metric++;
          break;
        end
      end
    end
  endfunction

  function automatic void drive();
    word_case   word = null;
    word_case   slot;
    plan_item_t item;

    rst_n = 1'b1;
    forever begin
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
        break;
      end
      if (idle_left > 0) begin
        idle_left--;
        break;
      end
      if (plan.size() == 0) break;
      item = plan.pop_front();
      case (item.kind)
        ITEM_TEST_EN: test_en = item.count != 0;
        ITEM_IDLE:    idle_left = item.count;
        ITEM_RESET:   reset_left = item.count;
        default: begin
          word = new(item.metric_kind, item.mode, item.length);
          break;
        end
      endcase
    end

    // Reset drops every word in flight
    if (!rst_n) begin
      int in_flight = 0;
      for (int age = 1; age < MERGE_DUE; age++) begin
        if (ring[(cycle+RING-age)%RING] != null) in_flight++;
      end
      foreach (ring[i]) ring[i] = null;
      if (in_flight > 0) resets_in_flight++;
      discarded += in_flight;
    end

    ring[cycle%RING] = word;
    if (word != null) begin
      issued++;
      if (last_issue == cycle - 1) back_to_back++;
      else if (last_issue >= 0) gaps++;
      if (last_issue == cycle - 1 && last_l != word.l) l_changes++;
      if (last_issue == cycle - 1 && last_mode != word.mode) mode_changes++;
      if (test_en) open_gate_words++;
      last_issue = cycle;
      last_l     = word.l;
      last_mode  = word.mode;
    end

    tag_in = (word != null) ? word.tag : '0;
    for (int j = 0; j < STEPS; j++) begin
      slot = ring[(cycle+RING-2*j)%RING];
      if (slot != null) begin
        step_tags[j].valid = 1'b1;
        step_tags[j].bank  = slot.tag.bank;
        step_tags[j].epoch = slot.tag.epoch;
        step_tags[j].mode  = slot.tag.mode;
        step_tags[j].l     = slot.tag.l;
        for (int d = 0; d < DIRECTIONS; d++) bm[d][j] = slot.rows[d][j];
      end else begin
        step_tags[j] = '0;
        for (int d = 0; d < DIRECTIONS; d++) bm[d][j] = noise[pick(0, NOISE_ROWS-1)];
      end
    end
  endfunction

  function automatic void finish();
    if (checked != issued - discarded) begin
      $fatal(1, "tb_trellis: %0d words checked, %0d issued, %0d discarded", checked, issued,
             discarded);
    end
    for (int l = L_MIN; l <= L_MAX; l++) begin
      if (words_per_length[MODE_NRZ][l] == 0) $fatal(1, "tb_trellis: no NRZ word at L = %0d", l);
    end
    for (int l = PAM4_L_MIN; l <= PAM4_L_MAX; l++) begin
      if (words_per_length[MODE_PAM4][l] == 0) begin
        $fatal(1, "tb_trellis: no PAM4 word at L_p = %0d", l);
      end
    end
    if (acs_ties == 0 || merge_ties == 0) $fatal(1, "tb_trellis: ties not reached");
    if (wraps[FORWARD_DIR] == 0 || wraps[BACKWARD_DIR] == 0) begin
      $fatal(1, "tb_trellis: no final metrics across a 2^%0d wrap", PM_W);
    end
    if (widest[MODE_NRZ][FORWARD_DIR] < CONE_SPREAD ||
        widest[MODE_NRZ][BACKWARD_DIR] < CONE_SPREAD) begin
      $fatal(1, "tb_trellis: NRZ candidate spread reached %0d and %0d, not %0d",
             widest[MODE_NRZ][FORWARD_DIR], widest[MODE_NRZ][BACKWARD_DIR], CONE_SPREAD);
    end
    if (widest[MODE_PAM4][FORWARD_DIR] < PAM4_CONE_SPREAD ||
        widest[MODE_PAM4][BACKWARD_DIR] < PAM4_CONE_SPREAD) begin
      $fatal(1, "tb_trellis: PAM4 candidate spread reached %0d and %0d, not %0d",
             widest[MODE_PAM4][FORWARD_DIR], widest[MODE_PAM4][BACKWARD_DIR], PAM4_CONE_SPREAD);
    end
    if (full_pam4_metric == 0) $fatal(1, "tb_trellis: no PAM4 branch metric of %0d", BM_MAX);
    if (l_changes == 0 || mode_changes == 0 || back_to_back == 0 || gaps == 0 ||
        open_gate_words == 0 || resets_in_flight == 0) begin
      $fatal(1, "tb_trellis: sequence cases missing");
    end

    $display("PASS tb_trellis seed=%0d words=%0d cycles=%0d discarded=%0d", seed, checked, cycle,
             discarded, " pam4=%0d", words_per_length[MODE_PAM4].sum(),
             " acs_ties=%0d merge_ties=%0d", acs_ties, merge_ties, " wraps=%0d/%0d",
             wraps[FORWARD_DIR], wraps[BACKWARD_DIR], " spread=%0d/%0d pam4_spread=%0d/%0d",
             widest[MODE_NRZ][FORWARD_DIR], widest[MODE_NRZ][BACKWARD_DIR],
             widest[MODE_PAM4][FORWARD_DIR], widest[MODE_PAM4][BACKWARD_DIR],
             " l_changes=%0d mode_changes=%0d gaps=%0d", l_changes, mode_changes, gaps,
             " open_gate=%0d resets=%0d", open_gate_words, resets_in_flight);
    $finish;
  endfunction

  // Random initial values can give a falling edge at time 0, before any
  // rising edge has sampled reset, so checks start after the first reset edge.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Outputs are read and inputs written on the falling edge
  always @(negedge clk) begin
    if (reset_seen) begin
      cycle++;
      if (cycle > CYCLE_LIMIT) $fatal(1, "tb_trellis: watchdog at cycle %0d", cycle);

      check_trellis(ring[(cycle+RING-TRELLIS_LAT)%RING]);
      check_merge(ring[(cycle+RING-MERGE_DUE)%RING]);
      drive();

      if (plan.size() == 0 && idle_left == 0 && reset_left == 0 &&
          cycle > last_issue + MERGE_DUE) begin
        finish();
      end
    end
  end

endmodule
