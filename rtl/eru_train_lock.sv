// =============================================================================
// eru_train_lock.sv : PRBS31 seeding, check groups and lock of the trainer
// =============================================================================

module eru_train_lock
  import eru_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // partly read input
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t         i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  train_tap_t   i_tap,
    input  train_step_t  i_step,
    output pattern_t     o_pattern,
    output train_check_t o_check
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int WORD_COUNT_W = $clog2(SYMBOLS + 1);
  localparam int CHECK_W = $bits(i_cfg.train_check_words);
  localparam int TIMEOUT_W = $bits(i_cfg.train_timeout);
  localparam int MIN_ONES_W = $bits(i_cfg.train_min_ones);
  localparam int GROUP_W = $clog2((2 ** CHECK_W - 1) * SYMBOLS + 1) + 1;
  localparam int SEQUENCE_W = SYMBOLS + L_MAX;
  localparam int SEED_W = SYMBOLS - PRBS_W;
  localparam int SEQUENCE_INDEX_W = $clog2(SEQUENCE_W);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                    seeded_r;
  logic                    seeded_nxt;
  logic                    confirm_r;
  logic                    confirm_nxt;
  logic [     CHECK_W-1:0] group_words_r;
  logic [     CHECK_W-1:0] group_words_nxt;
  logic [     GROUP_W-1:0] group_errors_r;
  logic [     GROUP_W-1:0] group_errors_nxt;
  logic [     GROUP_W-1:0] group_ones_r;
  logic [     GROUP_W-1:0] group_ones_nxt;
  logic [   TIMEOUT_W-1:0] lock_words_r;
  logic [   TIMEOUT_W-1:0] lock_words_nxt;

  // ===========================================================================
  // Stage two: prediction, errors and predicted pattern
  // ===========================================================================

  logic                    word_seedable_r;
  logic                    word_burst_r;
  logic [WORD_COUNT_W-1:0] word_errors_r;
  logic [WORD_COUNT_W-1:0] word_ones_r;
  logic [      PRBS_W-1:0] word_history_r;
  logic [      PRBS_W-1:0] word_seed_history_r;

  // The history for this word is the one left by the last word that entered
  // stage three, and whether that word was a seed is settled as it enters,
  // so the select comes straight from a register.
  logic                    history_select_r;
  logic                    history_select_nxt;
  logic [      PRBS_W-1:0] history_in;
  logic [     SYMBOLS-1:0] predicted;
  logic [      PRBS_W-1:0] predicted_history;
  logic [WORD_COUNT_W-1:0] errors;
  logic [WORD_COUNT_W-1:0] ones;
  logic [      PRBS_W-1:0] seed_history;
  logic [  SEQUENCE_W-1:0] sequence_bits;

  assign history_in = history_select_r ? word_seed_history_r : word_history_r;

  eru_prbs31 u_predict (
      .i_history  (history_in),
      .i_bits     (i_tap.bits),
      .o_predicted(predicted),
      .o_history  (predicted_history),
      .o_errors   (errors),
      .o_ones     (ones)
  );

  // seed history only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEED_W-1:0] seed_predicted;
  logic [$clog2(SEED_W+1)-1:0] seed_errors;
  logic [$clog2(SEED_W+1)-1:0] seed_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  eru_prbs31 #(
      .WIDTH(SEED_W)
  ) u_seed (
      .i_history  (i_tap.bits[PRBS_W-1:0]),
      .i_bits     (i_tap.bits[SYMBOLS-1:PRBS_W]),
      .o_predicted(seed_predicted),
      .o_history  (seed_history),
      .o_errors   (seed_errors),
      .o_ones     (seed_ones)
  );

  // Positions below 0 are the last predicted bits of the word before, which
  // are the newest bits of the history.
  logic tap_seedable;

  assign tap_seedable = |i_tap.bits[PRBS_W-1:0];
  assign sequence_bits = {predicted, history_in[PRBS_W-1-:L_MAX]};
  assign o_pattern = sequence_bits[SEQUENCE_INDEX_W'(i_tap.position)+:PATTERN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_select_r <= 1'b0;
    end else begin
      history_select_r <= history_select_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap.valid) begin
      word_seedable_r     <= tap_seedable;
      word_burst_r        <= i_tap.burst_mode;
      word_errors_r       <= errors;
      word_ones_r         <= ones;
      word_history_r      <= predicted_history;
      word_seed_history_r <= seed_history;
    end
  end

  // ===========================================================================
  // Stage three: check groups and lock
  // ===========================================================================

  logic [  CHECK_W:0] group_words_next;
  logic [GROUP_W-1:0] group_errors_next;
  logic [GROUP_W-1:0] group_ones_next;
  logic               group_end;
  logic               errors_ok;
  logic               ones_ok;
  logic               group_passed;
  logic               confirm_start;
  logic               lock;
  logic [TIMEOUT_W:0] lock_words_next;
  logic               timeout;
  logic               group_failed;

  assign group_words_next = {1'b0, group_words_r} + 1'b1;
  assign group_errors_next = group_errors_r + GROUP_W'(word_errors_r);
  assign group_ones_next = group_ones_r + GROUP_W'(word_ones_r);
  assign group_end = group_words_next >= {1'b0, i_cfg.train_check_words};
  assign errors_ok = group_errors_next <= GROUP_W'(i_cfg.train_err_max);
  assign ones_ok = {{(MIN_ONES_W + 1 - GROUP_W) {1'b0}}, group_ones_next}
      >= {1'b0, i_cfg.train_min_ones};

  // A first group that passes on a burst-mode word starts a second group
  // instead of locking, because a seed word with one bit error often passes
  // one group before its prediction errors grow.
  assign group_passed = i_step.locking && seeded_r && i_step.usable && group_end && errors_ok
      && ones_ok;
  assign confirm_start = group_passed && word_burst_r && !confirm_r;
  assign lock = group_passed && !confirm_start;
  assign lock_words_next = {1'b0, lock_words_r} + 1'b1;
  assign timeout = i_step.locking && !i_step.paused && !lock
      && lock_words_next >= {1'b0, i_cfg.train_timeout};
  assign group_failed = i_step.accumulate && group_end && !errors_ok;

  assign history_select_nxt = i_tap.valid ? i_tap.usable && tap_seedable
      && i_step.state_next == TRAIN_LOCK && !seeded_nxt : history_select_r;

  always_comb begin
    seeded_nxt       = seeded_r;
    confirm_nxt      = confirm_r;
    group_words_nxt  = group_words_r;
    group_errors_nxt = group_errors_r;
    group_ones_nxt   = group_ones_r;
    lock_words_nxt   = lock_words_r;

    // lock state
    if (i_step.locking) begin
      if (!i_step.paused) lock_words_nxt = lock_words_next[TIMEOUT_W-1:0];
      if (!i_step.usable) begin
        seeded_nxt = 1'b0;
      end else if (!seeded_r) begin
        seeded_nxt       = word_seedable_r;
        group_words_nxt  = '0;
        group_errors_nxt = '0;
        group_ones_nxt   = '0;
      end else if (group_end) begin
        seeded_nxt       = group_passed;
        confirm_nxt      = confirm_start;
        group_words_nxt  = '0;
        group_errors_nxt = '0;
        group_ones_nxt   = '0;
      end else begin
        group_words_nxt  = group_words_next[CHECK_W-1:0];
        group_errors_nxt = group_errors_next;
        group_ones_nxt   = group_ones_next;
      end

      if (lock) begin
        lock_words_nxt = '0;
      end else if (timeout) begin
        lock_words_nxt = '0;
        seeded_nxt     = 1'b0;
      end
    end

    // accumulate state
    if (i_step.accumulate) begin
      if (group_end) begin
        group_words_nxt  = '0;
        group_errors_nxt = '0;
        group_ones_nxt   = '0;
      end else begin
        group_words_nxt  = group_words_next[CHECK_W-1:0];
        group_errors_nxt = group_errors_next;
      end
      if (i_step.load) seeded_nxt = 1'b0;
    end

    // pause, drop and restart
    if (i_step.paused || i_step.drop || i_step.restart) begin
      seeded_nxt       = 1'b0;
      group_words_nxt  = '0;
      group_errors_nxt = '0;
      group_ones_nxt   = '0;
    end

    if (i_step.restart) lock_words_nxt = '0;

    // second group only while seeded
    if (!seeded_nxt) confirm_nxt = 1'b0;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seeded_r       <= 1'b0;
      confirm_r      <= 1'b0;
      group_words_r  <= '0;
      group_errors_r <= '0;
      group_ones_r   <= '0;
      lock_words_r   <= '0;
    end else begin
      seeded_r       <= seeded_nxt;
      confirm_r      <= confirm_nxt;
      group_words_r  <= group_words_nxt;
      group_errors_r <= group_errors_nxt;
      group_ones_r   <= group_ones_nxt;
      lock_words_r   <= lock_words_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_check.lock         = lock;
  assign o_check.timeout      = timeout;
  assign o_check.group_failed = group_failed;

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

  a_step_exclusive :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(i_step.locking && i_step.accumulate) && (!i_step.load || i_step.accumulate));

  // The trainer's state arrives here as it will be in the next cycle, so the
  // checks that tie it to the checker compare next values.
  a_checker_by_state :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (i_step.state_next == TRAIN_ACCUMULATE |-> seeded_nxt)
      and (i_step.state_next == TRAIN_IDLE || i_step.state_next == TRAIN_LOAD |-> !seeded_nxt));

  a_lock_words_in_lock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_step.state_next != TRAIN_LOCK |-> lock_words_nxt == '0);

  a_history_select :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tap.valid && !i_step.restart |=> history_select_r == (
      i_step.locking && !seeded_r && i_step.usable && word_seedable_r));

  // burst mode
  a_pause_not_counted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_step.paused && !i_step.restart |-> !timeout ##1 $stable(
      lock_words_r
  ));

  a_pause_unseeds :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_step.paused && !i_step.restart |-> i_step.state_next == TRAIN_LOCK && !seeded_nxt);

  // second check group
  logic passed_since_seed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_since_seed_r <= 1'b0;
    end else begin
      passed_since_seed_r <= seeded_nxt && (passed_since_seed_r || group_passed);
    end
  end

  a_burst_lock_confirmed :
  assert property (@(posedge i_clk) disable iff (in_reset)
      lock && word_burst_r |-> confirm_r && passed_since_seed_r);

  a_confirm_seeded :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (confirm_r |-> seeded_r && passed_since_seed_r)
      and (confirm_nxt |-> seeded_nxt && i_step.state_next == TRAIN_LOCK));

  a_continuous_lock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      group_passed && !word_burst_r |-> lock && !confirm_nxt);

  a_second_group_locks :
  assert property (@(posedge i_clk) disable iff (in_reset) group_passed && confirm_r |-> lock);

  a_second_group_starts :
  assert property (@(posedge i_clk) disable iff (in_reset)
      confirm_start && !timeout && !i_step.restart
      |=> confirm_r && seeded_r && group_words_r == '0 && group_errors_r == '0
      && group_ones_r == '0);

  a_second_group_fails :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_step.locking && confirm_r && i_step.usable && group_end && !(errors_ok && ones_ok)
      |-> !seeded_nxt && !confirm_nxt && i_step.state_next != TRAIN_ACCUMULATE);
`endif

endmodule
