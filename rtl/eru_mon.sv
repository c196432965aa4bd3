// =============================================================================
// eru_mon.sv : PRBS31 checker, quality indicator and link counters
// =============================================================================

module eru_mon
  import eru_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Only the lock and window fields of the configuration are read, and the
    // epoch, sequence number and tap position of the tap are not.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                             i_cfg,
    input  logic                             i_snapshot,
    input  tap_t                             i_tap,
    // verilator lint_on UNUSEDSIGNAL
    input  table_t        [             1:0] i_banks,
    input  logic                             i_clip_valid,
    input  logic          [CLIP_COUNT_W-1:0] i_clip_count,
    input  burst_events_t                    i_burst_events,
    output mon_counters_t                    o_counters,
    output logic                             o_locked,
    output irq_t                             o_events
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int WORD_COUNT_W = $clog2(SYMBOLS + 1);
  localparam int CHECK_WORDS_W = $bits(i_cfg.train_check_words);
  localparam int ERR_MAX_W = $bits(i_cfg.train_err_max);
  localparam int MIN_ONES_W = $bits(i_cfg.train_min_ones);
  localparam int WINDOW_FIELD_W = $bits(i_cfg.mon_window);

  // A group holds at most 255 words, so its sums cannot overflow.
  localparam int GROUP_SUM_W = $clog2((2 ** CHECK_WORDS_W - 1) * SYMBOLS + 1);
  localparam int ERRORS_CMP_W = (GROUP_SUM_W > ERR_MAX_W) ? GROUP_SUM_W : ERR_MAX_W;
  localparam int ONES_CMP_W = (GROUP_SUM_W > MIN_ONES_W) ? GROUP_SUM_W : MIN_ONES_W;
  localparam int QUALITY_SUM_W = WINDOW_FIELD_W + BM_W;
  localparam int SHIFT_W = $clog2(PATTERN_W + 1);

  localparam logic [1:0] STATE_UNSEEDED = 2'd0;
  localparam logic [1:0] STATE_SEEDED = 2'd1;
  localparam logic [1:0] STATE_LOCKED = 2'd2;

  // ===========================================================================
  // Tap stage, cycle o(N)
  // ===========================================================================

  logic            [SHIFT_W-1:0] pattern_shift;
  pattern_t                      tap_pattern;

  logic                          tap_valid_r;
  logic                          tap_flagged_r;
  logic                          tap_last_r;
  logic                          tap_squelch_r;
  logic                          tap_unused_r;
  logic            [SYMBOLS-1:0] tap_bits_r;
  entry_t                        tap_entry_r;
  symbol_samples_t               tap_samples_r;

  // decided pattern at the word's own mode and L
  assign pattern_shift = SHIFT_W'(PATTERN_W) - SHIFT_W'(pattern_width(i_tap.tag.mode, i_tap.tag.l));
  assign tap_pattern = i_tap.pattern >> pattern_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= i_tap.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap.valid) begin
      tap_flagged_r <= i_tap.tag.flagged && i_tap.tag.burst_mode;
      tap_last_r    <= i_tap.tag.last && i_tap.tag.burst_mode;
      tap_squelch_r <= |i_tap.tag.squelch;
      tap_unused_r  <= i_tap.tag.tap_unused;
      tap_bits_r    <= i_tap.decisions;
      tap_entry_r   <= i_banks[i_tap.tag.bank][tap_pattern];
      tap_samples_r <= i_tap.tag.tap_samples;
    end
  end

  // ===========================================================================
  // Check stage, cycle o(N) + 1
  // ===========================================================================

  logic        [                  PRBS_W-1:0] history_r;
  logic        [                  PRBS_W-1:0] word_history;
  logic        [                  PRBS_W-1:0] next_history;
  logic        [                  PRBS_W-1:0] seed_history;
  logic        [            WORD_COUNT_W-1:0] word_errors;
  logic        [            WORD_COUNT_W-1:0] word_ones;
  logic        [                 SYMBOLS-1:0] predicted_unused;
  logic        [          SYMBOLS-PRBS_W-1:0] seed_predicted_unused;
  logic        [$clog2(SYMBOLS-PRBS_W+1)-1:0] seed_errors_unused;
  logic        [$clog2(SYMBOLS-PRBS_W+1)-1:0] seed_ones_unused;
  logic signed [                  DIFF_W-1:0] difference            [PHASES];
  logic signed [                2*DIFF_W-1:0] square                [PHASES];
  logic        [                  SQUARE_W:0] metric_sum;
  bm_t                                        word_metric;

  logic                                       check_valid_r;
  logic                                       check_flagged_r;
  logic                                       check_last_r;
  logic                                       check_squelch_r;
  logic                                       check_unused_r;
  logic                                       check_seed_ok_r;
  logic        [            WORD_COUNT_W-1:0] check_errors_r;
  logic        [            WORD_COUNT_W-1:0] check_ones_r;
  logic        [                  PRBS_W-1:0] check_next_history_r;
  logic        [                  PRBS_W-1:0] check_seed_history_r;
  bm_t                                        check_metric_r;
  logic                                       check_saturated_r;

  logic                                       seeded;

  // The word in the apply stage decides which history the word here is
  // checked against. Both candidates are registered, so the apply decision
  // stays out of the popcount path. A word that ends the seeded condition
  // leaves a history that no later word uses, and a flagged word meets an
  // unseeded checker.
  always_comb begin
    if (!check_valid_r) begin
      word_history = history_r;
    end else if (seeded && !check_flagged_r) begin
      word_history = check_next_history_r;
    end else begin
      word_history = check_seed_history_r;
    end
  end

  eru_prbs31 u_check (
      .i_history  (word_history),
      .i_bits     (tap_bits_r),
      .o_predicted(predicted_unused),
      .o_history  (next_history),
      .o_errors   (word_errors),
      .o_ones     (word_ones)
  );

  eru_prbs31 #(
      .WIDTH(SYMBOLS - PRBS_W)
  ) u_seed (
      .i_history  (tap_bits_r[PRBS_W-1:0]),
      .i_bits     (tap_bits_r[SYMBOLS-1:PRBS_W]),
      .o_predicted(seed_predicted_unused),
      .o_history  (seed_history),
      .o_errors   (seed_errors_unused),
      .o_ones     (seed_ones_unused)
  );

  // tap metric
  always_comb begin
    metric_sum = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      difference[phase] = DIFF_W'($signed({tap_samples_r[phase], 2'b00})) -
          DIFF_W'(tap_entry_r[phase]);
      square[phase] = difference[phase] * difference[phase];
      metric_sum = metric_sum + (SQUARE_W + 1)'(square[phase] >> 8);
    end
    word_metric = metric_sum[SQUARE_W] ? bm_t'(BM_MAX) : metric_sum[BM_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r     <= '0;
      check_valid_r <= 1'b0;
    end else begin
      history_r     <= word_history;
      check_valid_r <= tap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_valid_r) begin
      check_flagged_r      <= tap_flagged_r;
      check_last_r         <= tap_last_r;
      check_squelch_r      <= tap_squelch_r;
      check_unused_r       <= tap_unused_r;
      check_seed_ok_r      <= |tap_bits_r[PRBS_W-1:0];
      check_errors_r       <= word_errors;
      check_ones_r         <= word_ones;
      check_next_history_r <= next_history;
      check_seed_history_r <= seed_history;
      check_metric_r       <= tap_unused_r ? '0 : word_metric;
      check_saturated_r    <= !tap_unused_r && word_metric == bm_t'(BM_MAX);
    end
  end

  // ===========================================================================
  // Apply stage, cycle o(N) + 2
  // ===========================================================================

  logic                     usable;
  logic                     squelched;
  logic                     skipped;
  logic                     locked;
  logic [              1:0] state_in;

  logic [              1:0] state_r;
  logic [              1:0] state_nxt;
  logic [CHECK_WORDS_W-1:0] group_words_r;
  logic [CHECK_WORDS_W-1:0] group_words_nxt;
  logic [  GROUP_SUM_W-1:0] group_errors_r;
  logic [  GROUP_SUM_W-1:0] group_errors_nxt;
  logic [  GROUP_SUM_W-1:0] group_ones_r;
  logic [  GROUP_SUM_W-1:0] group_ones_nxt;

  logic [  CHECK_WORDS_W:0] group_words_sum;
  logic [  GROUP_SUM_W-1:0] group_errors_sum;
  logic [  GROUP_SUM_W-1:0] group_ones_sum;
  logic                     group_end;
  logic                     group_clean;
  logic                     group_ones_met;
  logic                     checked;
  logic                     lock_loss;

  assign usable           = check_valid_r && !check_squelch_r;
  assign squelched        = check_valid_r && check_squelch_r;
  // The last word of a burst may end in the dark, so it is not checked.
  assign skipped          = usable && check_last_r;
  assign seeded           = state_r != STATE_UNSEEDED;
  assign locked           = state_r == STATE_LOCKED;

  // A burst boundary unseeds the checker before its flagged word and ends a
  // lock without a loss.
  assign state_in         = (check_valid_r && check_flagged_r) ? STATE_UNSEEDED : state_r;

  assign group_words_sum  = {1'b0, group_words_r} + 1'b1;
  assign group_errors_sum = group_errors_r + GROUP_SUM_W'(check_errors_r);
  assign group_ones_sum   = group_ones_r + GROUP_SUM_W'(check_ones_r);
  assign group_end        = group_words_sum >= {1'b0, i_cfg.train_check_words};
  assign group_clean      = ERRORS_CMP_W'(group_errors_sum) <= ERRORS_CMP_W'(i_cfg.train_err_max);
  assign group_ones_met   = ONES_CMP_W'(group_ones_sum) >= ONES_CMP_W'(i_cfg.train_min_ones);

  always_comb begin
    state_nxt        = state_in;
    group_words_nxt  = group_words_r;
    group_errors_nxt = group_errors_r;
    group_ones_nxt   = group_ones_r;
    checked          = 1'b0;
    lock_loss        = 1'b0;

    if (squelched || skipped) begin
      state_nxt = STATE_UNSEEDED;
    end else if (usable) begin
      case (state_in)
        STATE_UNSEEDED: begin
          if (check_seed_ok_r) begin
            state_nxt        = STATE_SEEDED;
            group_words_nxt  = '0;
            group_errors_nxt = '0;
            group_ones_nxt   = '0;
          end
        end

        STATE_SEEDED: begin
          group_words_nxt  = group_words_sum[CHECK_WORDS_W-1:0];
          group_errors_nxt = group_errors_sum;
          group_ones_nxt   = group_ones_sum;
          if (group_end) begin
            state_nxt        = (group_clean && group_ones_met) ? STATE_LOCKED : STATE_UNSEEDED;
            group_words_nxt  = '0;
            group_errors_nxt = '0;
            group_ones_nxt   = '0;
          end
        end

        STATE_LOCKED: begin
          checked          = 1'b1;
          group_words_nxt  = group_words_sum[CHECK_WORDS_W-1:0];
          group_errors_nxt = group_errors_sum;
          if (group_end) begin
            group_words_nxt  = '0;
            group_errors_nxt = '0;
            if (!group_clean) begin
              state_nxt = STATE_UNSEEDED;
              lock_loss = 1'b1;
            end
          end
        end

        default: state_nxt = STATE_UNSEEDED;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= STATE_UNSEEDED;
      group_words_r  <= '0;
      group_errors_r <= '0;
      group_ones_r   <= '0;
    end else begin
      state_r        <= state_nxt;
      group_words_r  <= group_words_nxt;
      group_errors_r <= group_errors_nxt;
      group_ones_r   <= group_ones_nxt;
    end
  end

  assign o_locked = locked;

  always_comb begin
    o_events                    = '0;
    o_events[IRQ_MON_LOCK_LOSS] = lock_loss;
  end

  // ===========================================================================
  // Quality window
  // ===========================================================================

  logic [WINDOW_FIELD_W-1:0] window_words_r;
  logic [  WINDOW_FIELD_W:0] window_words_sum;
  logic                      window_end;
  logic [ QUALITY_SUM_W-1:0] quality_sum_r;
  logic [ QUALITY_SUM_W-1:0] quality_sum;
  logic [     COUNTER_W-1:0] quality_r;

  // An unused tap leaves the window count alone, and its metric and
  // saturated flag are already zero from the check stage.
  assign window_words_sum = {1'b0, window_words_r} + (WINDOW_FIELD_W + 1)'(!check_unused_r);
  assign window_end       = !check_unused_r && window_words_sum >= {1'b0, i_cfg.mon_window};
  assign quality_sum      = quality_sum_r + QUALITY_SUM_W'(check_metric_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_words_r <= '0;
      quality_sum_r  <= '0;
      quality_r      <= '0;
    end else if (usable) begin
      if (window_end) begin
        window_words_r <= '0;
        quality_sum_r  <= '0;
        quality_r      <= COUNTER_W'(quality_sum);
      end else begin
        window_words_r <= window_words_sum[WINDOW_FIELD_W-1:0];
        quality_sum_r  <= quality_sum;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [WORD_COUNT_W-1:0] bits_step;
  logic [WORD_COUNT_W-1:0] errors_step;
  logic                    saturated_step;
  logic [CLIP_COUNT_W-1:0] clipped_step;

  assign bits_step      = checked ? WORD_COUNT_W'(SYMBOLS) : '0;
  assign errors_step    = checked ? check_errors_r : '0;
  assign saturated_step = usable && check_saturated_r;
  assign clipped_step   = i_clip_valid ? i_clip_count : '0;

  eru_mon_counter #(
      .WIDTH (MON_BITS_W),
      .STEP_W(WORD_COUNT_W)
  ) u_bits (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (bits_step),
      .o_copy    (o_counters.bits)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(WORD_COUNT_W)
  ) u_errors (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (errors_step),
      .o_copy    (o_counters.errors)
  );

  eru_mon_counter #(
      .WIDTH (MON_LOSS_W),
      .STEP_W(1)
  ) u_losses (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (lock_loss),
      .o_copy    (o_counters.losses)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(CLIP_COUNT_W)
  ) u_clipped (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (clipped_step),
      .o_copy    (o_counters.clipped)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(1)
  ) u_saturated (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (saturated_step),
      .o_copy    (o_counters.saturated)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(1)
  ) u_squelched (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (squelched),
      .o_copy    (o_counters.squelched)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(1)
  ) u_bursts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (i_burst_events.burst),
      .o_copy    (o_counters.bursts)
  );

  eru_mon_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(1)
  ) u_late_bursts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_snapshot(i_snapshot),
      .i_step    (i_burst_events.late),
      .o_copy    (o_counters.late_bursts)
  );

  assign o_counters.quality = quality_r;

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

  a_tap_to_apply :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tap.valid |-> ##MON_LAT check_valid_r);

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) state_r != 2'd3);

  a_word_counts :
  assert property (@(posedge i_clk) disable iff (in_reset)
      check_valid_r |-> check_errors_r <= WORD_COUNT_W'(SYMBOLS)
      && check_ones_r <= WORD_COUNT_W'(SYMBOLS));

  a_lock_after_group :
  assert property (@(posedge i_clk) disable iff (in_reset) !locked ##1 locked |-> $past(
      state_in == STATE_SEEDED && usable && group_end
  ));

  a_loss_unlocks :
  assert property (@(posedge i_clk) disable iff (in_reset)
      lock_loss |-> locked ##1 !locked && state_r == STATE_UNSEEDED);

  a_squelch_unseeds :
  assert property (@(posedge i_clk) disable iff (in_reset) squelched |=> state_r == STATE_UNSEEDED);

  a_checked_only_locked :
  assert property (@(posedge i_clk) disable iff (in_reset) checked |-> locked && usable);

  a_only_loss_event :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (o_events & ~(irq_t'(1) << IRQ_MON_LOCK_LOSS)) == '0);

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) window_words_r != '1);

  a_flag_unseeds :
  assert property (@(posedge i_clk) disable iff (in_reset)
      check_valid_r && check_flagged_r |-> !lock_loss && !checked
      ##1 state_r != STATE_LOCKED);

  a_last_word_unchecked :
  assert property (@(posedge i_clk) disable iff (in_reset)
      skipped |-> !checked && !lock_loss ##1 state_r == STATE_UNSEEDED);

  a_last_word_keeps_group :
  assert property (@(posedge i_clk) disable iff (in_reset) skipped |=> $stable(
      group_words_r
  ) && $stable(
      group_errors_r
  ) && $stable(
      group_ones_r
  ));

  a_quality_between_windows :
  assert property (@(posedge i_clk) disable iff (in_reset) !(usable && window_end) |=> $stable(
      quality_r
  ));
`endif

endmodule
