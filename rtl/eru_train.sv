// =============================================================================
// eru_train.sv : PRBS31-locked table trainer and its install request
// =============================================================================

module eru_train
  import eru_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // partly read inputs
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t          i_cfg,
    input  tap_t          i_tap,
    input  table_info_t   i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          i_retrain,
    input  mode_t         i_target_mode,
    input  logic          i_mode_restart,
    output logic          o_load_request,
    input  logic          i_load_grant,
    input  logic          i_load_done,
    output train_result_t o_result,
    output train_status_t o_status,
    output logic          o_track_hold,
    output irq_t          o_events
);

  // ===========================================================================
  // State
  // ===========================================================================

  train_state_t                                                             state_r;
  train_state_t                                                             state_nxt;
  logic                                                                     failed_r;
  logic                                                                     failed_nxt;
  logic                                                                     done_r;
  logic                                                                     done_nxt;
  logic          [   TRAIN_COUNT_W-1:0]                                     count_r;
  logic          [   TRAIN_COUNT_W-1:0]                                     count_nxt;
  logic                                                                     served_r;
  logic                                                                     served_nxt;
  logic                                                                     retrain_pending_r;
  logic                                                                     retrain_pending_nxt;
  mode_t                                                                    run_mode_r;
  mode_t                                                                    run_mode_nxt;
  profile_tag_t                                                             run_profile_r;
  profile_tag_t                                                             run_profile_nxt;

  // Per-pattern sums at L_MAX
  logic signed   [        PATTERNS-1:0][       PHASES-1:0][TRAIN_SUM_W-1:0] sums_r;
  logic signed   [        PATTERNS-1:0][       PHASES-1:0][TRAIN_SUM_W-1:0] sums_nxt;
  logic          [        PATTERNS-1:0][TRAIN_COUNT_W-1:0]                  counts_r;
  logic          [        PATTERNS-1:0][TRAIN_COUNT_W-1:0]                  counts_nxt;

  // Level sums, the references of each accumulated word's bank
  logic signed   [TRAIN_MEAN_SUM_W-1:0]                                     mean_sum_r;
  logic signed   [TRAIN_MEAN_SUM_W-1:0]                                     mean_sum_nxt;
  logic          [ TRAIN_DEV_SUM_W-1:0]                                     dev_sum_r;
  logic          [ TRAIN_DEV_SUM_W-1:0]                                     dev_sum_nxt;

  // ===========================================================================
  // Restart and install handshake
  // ===========================================================================

  // A RETRAIN that meets a served install, or its grant, waits for the
  // install's done event, because the sequencer has already locked the
  // shadow for it. A mode change needs no such wait, because the sequencer
  // serves it neither during an install nor beside a grant.
  logic                                                                     load_state;
  logic                                                                     run_active;
  logic                                                                     result_ready;
  logic                                                                     result_current;
  logic                                                                     redivide;
  logic                                                                     grant;
  logic                                                                     mode_retrain;
  logic                                                                     retrain;
  logic                                                                     retrain_kept;
  logic                                                                     restart;
  logic                                                                     finish;
  logic                                                                     divide_due_r;
  train_result_t                                                            result;

  // A complete buffer is installed only at the active mode and L, and only
  // while the active bank is in the run's mode. Otherwise it is divided
  // again at the active mode and L, once the run's profile is active.
  assign load_state = state_r == TRAIN_LOAD;
  assign run_active = !i_cfg.burst_enable || run_profile_r == i_table_info.active_profile;
  assign result_ready = load_state && !served_r && result.valid && run_active
      && i_table_info.active_mode == run_mode_r;
  assign result_current = result.mode == i_table_info.active_mode
      && result.l == i_table_info.active_l;
  assign redivide = result_ready && !result_current;
  assign grant = load_state && !served_r && i_load_grant;
  assign mode_retrain = i_mode_restart && state_r != TRAIN_IDLE;
  assign retrain = i_retrain || mode_retrain;
  assign retrain_kept = i_retrain && load_state && (served_r || i_load_grant);
  assign restart = (retrain && !retrain_kept)
      || (i_load_done && served_r && (retrain_pending_r || i_retrain));
  assign finish = i_load_done && served_r && !restart;

  // ===========================================================================
  // Stage one: tap capture
  // ===========================================================================

  // A word that arrives while the trainer is idle or loading can never be
  // used, because only a restart leaves those states and it drops every word
  // up to its own cycle.
  logic                           tap_valid_r;
  logic                           tap_valid_nxt;
  logic                           tap_pause;
  logic                           tap_usable;
  level_t                         tap_level;
  logic                           tap_pause_r;
  logic                           tap_usable_r;
  logic                           tap_burst_r;
  logic            [ SYMBOLS-1:0] tap_bits_r;
  logic            [SYMBOL_W-1:0] tap_position_r;
  symbol_samples_t                tap_samples_r;
  level_t                         tap_level_r;
  l_t                             tap_l_r;

  assign tap_valid_nxt = i_tap.valid && !restart
      && (state_r == TRAIN_LOCK || state_r == TRAIN_ACCUMULATE);
  // A burst-mode word outside the run's profile, in the guard, at the end of
  // a burst or, with LEVEL set, before its burst's fit pauses the run and is
  // neither usable nor a reason to clear the sums.
  assign tap_pause = i_tap.tag.burst_mode && (i_tap.tag.squelch.profile
      || i_tap.tag.squelch.los || i_tap.tag.profile != run_profile_r || i_tap.tag.last
      || (i_cfg.burst_level && !i_tap.tag.fitted));
  assign tap_usable = !(i_tap.tag.squelch.absent || i_tap.tag.squelch.los
      || i_tap.tag.squelch.stuck) && i_tap.tag.mode == run_mode_r && !tap_pause;

  // The word's bank is read now, like the monitor's tap entries, because
  // the drain keeps it intact only until then.
  assign tap_level = (i_tap.tag.bank == i_table_info.bank) ? i_table_info.active_level
                                                            : i_table_info.shadow_level;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= tap_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_valid_nxt) begin
      tap_pause_r    <= tap_pause;
      tap_usable_r   <= tap_usable;
      tap_burst_r    <= i_tap.tag.burst_mode;
      tap_bits_r     <= i_tap.decisions;
      tap_position_r <= i_tap.tag.tap_pos;
      tap_samples_r  <= i_tap.tag.tap_samples;
      tap_level_r    <= tap_level;
      tap_l_r        <= i_tap.tag.l;
    end
  end

  // ===========================================================================
  // Stage two: word flags, pattern select and samples
  // ===========================================================================

  // The pattern leaves this stage decoded, so that the sums are read and
  // written by single registers.
  logic                           word_valid_r;
  logic                           word_pause_r;
  logic                           word_usable_r;
  logic            [PATTERNS-1:0] word_select_r;
  symbol_samples_t                word_samples_r;
  level_t                         word_level_r;
  l_t                             word_l_r;
  pattern_t                       predicted_pattern;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= tap_valid_r && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_valid_r) begin
      word_pause_r   <= tap_pause_r;
      word_usable_r  <= tap_usable_r;
      word_select_r  <= PATTERNS'(1) << predicted_pattern;
      word_samples_r <= tap_samples_r;
      word_level_r   <= tap_level_r;
      word_l_r       <= tap_l_r;
    end
  end

  // ===========================================================================
  // Stage three: trainer state
  // ===========================================================================

  logic                             taken;
  logic                             locking;
  logic                             paused;
  logic                             accumulate;
  logic                             drop;
  logic         [TRAIN_COUNT_W-1:0] count_next;
  logic                             count_full;
  logic                             clear;
  train_check_t                     check;

  assign taken = word_valid_r && (state_r == TRAIN_LOCK || state_r == TRAIN_ACCUMULATE);
  assign locking = taken && state_r == TRAIN_LOCK;
  assign paused = taken && word_pause_r;

  assign accumulate = taken && state_r == TRAIN_ACCUMULATE && word_usable_r;
  assign drop = taken && state_r == TRAIN_ACCUMULATE
      && ((!word_usable_r && !word_pause_r) || check.group_failed);
  assign count_next = count_r + 1'b1;
  assign count_full = accumulate && !check.group_failed && count_next >= i_cfg.train_count;
  assign clear = restart || drop;

  always_comb begin
    state_nxt           = state_r;
    failed_nxt          = failed_r;
    done_nxt            = done_r;
    count_nxt           = count_r;
    served_nxt          = served_r || grant;
    retrain_pending_nxt = retrain_pending_r || retrain_kept;
    run_mode_nxt        = run_mode_r;
    run_profile_nxt     = run_profile_r;

    // lock state
    if (locking) begin
      if (check.lock) begin
        state_nxt = TRAIN_ACCUMULATE;
      end else if (check.timeout) begin
        state_nxt  = TRAIN_IDLE;
        failed_nxt = 1'b1;
      end
    end

    // accumulate state
    if (accumulate) begin
      count_nxt = count_next;
      if (count_full) state_nxt = TRAIN_LOAD;
    end

    // pause
    if (paused) state_nxt = TRAIN_LOCK;

    if (drop) begin
      state_nxt = TRAIN_LOCK;
      count_nxt = '0;
    end

    // load state
    if (finish) begin
      state_nxt           = TRAIN_IDLE;
      done_nxt            = 1'b1;
      served_nxt          = 1'b0;
      retrain_pending_nxt = 1'b0;
    end

    if (restart) begin
      state_nxt           = TRAIN_LOCK;
      failed_nxt          = 1'b0;
      done_nxt            = 1'b0;
      count_nxt           = '0;
      served_nxt          = 1'b0;
      retrain_pending_nxt = 1'b0;
      run_mode_nxt        = i_target_mode;
      run_profile_nxt     = i_table_info.active_profile;
    end
  end

  // ===========================================================================
  // PRBS31 lock
  // ===========================================================================

  train_tap_t  tap_word;
  train_step_t step;

  assign tap_word.valid      = tap_valid_r;
  assign tap_word.usable     = tap_usable_r;
  assign tap_word.burst_mode = tap_burst_r;
  assign tap_word.bits       = tap_bits_r;
  assign tap_word.position   = tap_position_r;

  assign step.restart        = restart;
  assign step.locking        = locking;
  assign step.accumulate     = accumulate;
  assign step.paused         = paused;
  assign step.drop           = drop;
  assign step.load           = count_full;
  assign step.usable         = word_usable_r;
  assign step.state_next     = state_nxt;

  eru_train_lock u_lock (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_tap    (tap_word),
      .i_step   (step),
      .o_pattern(predicted_pattern),
      .o_check  (check)
  );

  // ===========================================================================
  // Accumulation
  // ===========================================================================

  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] selected_sums;
  logic        [TRAIN_COUNT_W-1:0]                  selected_count;

  // one-hot read of the word's pattern
  always_comb begin
    selected_sums  = '0;
    selected_count = '0;
    for (int p = 0; p < PATTERNS; p++) begin
      if (word_select_r[p]) begin
        selected_sums  = selected_sums | sums_r[p];
        selected_count = selected_count | counts_r[p];
      end
    end
  end

  always_comb begin
    sums_nxt     = sums_r;
    counts_nxt   = counts_r;
    mean_sum_nxt = mean_sum_r;
    dev_sum_nxt  = dev_sum_r;
    if (clear) begin
      sums_nxt     = '0;
      counts_nxt   = '0;
      mean_sum_nxt = '0;
      dev_sum_nxt  = '0;
    end else if (accumulate) begin
      mean_sum_nxt = mean_sum_r + TRAIN_MEAN_SUM_W'(word_level_r.mean);
      dev_sum_nxt  = dev_sum_r + TRAIN_DEV_SUM_W'(word_level_r.dev);
      for (int p = 0; p < PATTERNS; p++) begin
        if (word_select_r[p]) begin
          for (int phase = 0; phase < PHASES; phase++) begin
            sums_nxt[p][phase] = selected_sums[phase] + TRAIN_SUM_W'(word_samples_r[phase]);
          end
          counts_nxt[p] = selected_count + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Divide into the result buffer
  // ===========================================================================

  // The divide starts in the first cycle of the load state at the L of the
  // word that reached TRAIN_COUNT, because in burst mode the active bank may
  // already hold another profile then. It starts again at the active mode and
  // L when the buffer no longer fits the active bank. Restarts and the
  // install's end drop the buffer.
  l_t divide_l_r;
  mode_t divide_mode;
  l_t divide_l;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divide_due_r <= 1'b0;
    end else begin
      divide_due_r <= count_full && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_full) divide_l_r <= word_l_r;
  end

  assign divide_mode = divide_due_r ? run_mode_r : i_table_info.active_mode;
  assign divide_l    = divide_due_r ? divide_l_r : i_table_info.active_l;

  eru_train_result u_result (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_due_r || redivide),
      .i_stop    (restart || finish),
      .i_mode    (divide_mode),
      .i_l       (divide_l),
      .i_sums    (sums_r),
      .i_counts  (counts_r),
      .i_mean_sum(mean_sum_r),
      .i_dev_sum (dev_sum_r),
      .i_count   (count_r),
      .o_result  (result)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= TRAIN_IDLE;
      failed_r          <= 1'b0;
      done_r            <= 1'b0;
      count_r           <= '0;
      served_r          <= 1'b0;
      retrain_pending_r <= 1'b0;
      run_mode_r        <= MODE_NRZ;
      run_profile_r     <= '0;
      sums_r            <= '0;
      counts_r          <= '0;
      mean_sum_r        <= '0;
      dev_sum_r         <= '0;
    end else begin
      state_r           <= state_nxt;
      failed_r          <= failed_nxt;
      done_r            <= done_nxt;
      count_r           <= count_nxt;
      served_r          <= served_nxt;
      retrain_pending_r <= retrain_pending_nxt;
      run_mode_r        <= run_mode_nxt;
      run_profile_r     <= run_profile_nxt;
      sums_r            <= sums_nxt;
      counts_r          <= counts_nxt;
      mean_sum_r        <= mean_sum_nxt;
      dev_sum_r         <= dev_sum_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_load_request  = result_ready && result_current;
  assign o_result        = result;
  assign o_track_hold    = state_r != TRAIN_IDLE && run_active;

  assign o_status.state  = state_r;
  assign o_status.failed = failed_r;
  assign o_status.done   = done_r;
  assign o_status.count  = count_r;
  assign o_status.locked = state_r == TRAIN_ACCUMULATE || state_r == TRAIN_LOAD;

  // Only RETRAIN and a mode change restart a trainer in TRAIN_LOCK, because
  // an install is served in TRAIN_LOAD alone. The fail event takes those
  // terms alone, so that it waits on no handshake with the sequencer.
  always_comb begin
    o_events                 = '0;
    o_events[IRQ_TRAIN_FAIL] = check.timeout && !i_retrain && !i_mode_restart && i_rst_n;
  end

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

  localparam int TRAIN_COUNT_MAX = 2 ** (TRAIN_COUNT_W - 1);
  localparam int MEAN_MAX = 2 ** (REP_W - 1);
  localparam int DEV_MAX = 2 ** DEV_W - 1;

  logic [TRAIN_COUNT_W+PATTERN_W-1:0] counts_total;

  always_comb begin
    counts_total = '0;
    for (int p = 0; p < PATTERNS; p++)
    counts_total = counts_total + (TRAIN_COUNT_W + PATTERN_W)'(counts_r[p]);
  end

  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (in_reset) i_load_grant |-> o_load_request);

  a_request_drops :
  assert property (@(posedge i_clk) disable iff (in_reset) grant |=> !o_load_request);

  a_request_complete :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_load_request |-> load_state && result.valid && result.mode == i_table_info.active_mode
      && result.l == i_table_info.active_l && run_mode_r == i_table_info.active_mode);

  a_grant_l :
  assert property (@(posedge i_clk) disable iff (in_reset) grant |-> l_allowed(
      i_table_info.active_mode, i_table_info.active_l
  ));

  a_done_served :
  assert property (@(posedge i_clk) disable iff (in_reset) i_load_done |-> served_r);

  a_served_in_load :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (served_r || retrain_pending_r) |-> load_state && served_r);

  a_result_in_load :
  assert property (@(posedge i_clk) disable iff (in_reset) result.valid |-> load_state);

  a_divide_at_load :
  assert property (@(posedge i_clk) disable iff (in_reset)
      state_r != TRAIN_LOAD ##1 state_r == TRAIN_LOAD |-> divide_due_r && !result.valid);

  l_t tap_l_check_r;
  l_t word_l_check_r;

  always_ff @(posedge i_clk) begin
    if (tap_valid_nxt) tap_l_check_r <= i_tap.tag.l;
    if (tap_valid_r) word_l_check_r <= tap_l_check_r;
  end

  a_divide_at_word_l :
  assert property (@(posedge i_clk) disable iff (in_reset)
      count_full && !restart |=> divide_mode == run_mode_r && divide_l == $past(
      word_l_check_r
  ));

  a_redivide_drops :
  assert property (@(posedge i_clk) disable iff (in_reset)
      redivide |-> !o_load_request ##1 !result.valid);

  a_served_result_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
      grant && !restart |=> result.valid && $stable(
      result
  ));

  a_count_held_in_lock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      state_r == TRAIN_LOCK && !restart |=> state_r != TRAIN_LOCK || $stable(
      count_r
  ));

  a_lock_entered_clear :
  assert property (@(posedge i_clk) disable iff (in_reset)
      state_r != TRAIN_LOCK ##1 state_r == TRAIN_LOCK && count_r != '0 |-> $past(
      paused
  ));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      count_r <= TRAIN_COUNT_W'(TRAIN_COUNT_MAX));

  a_counts_add_up :
  assert property (@(posedge i_clk) disable iff (in_reset)
      counts_total == (TRAIN_COUNT_W + PATTERN_W)'(count_r));

  a_load_at_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      count_full && !restart |=> state_r == TRAIN_LOAD && count_r == $past(
      count_next
  ));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (in_reset) accumulate |-> $onehot(word_select_r));

  a_unserved_in_lock :
  assert property (@(posedge i_clk) disable iff (in_reset) state_r == TRAIN_LOCK |-> !served_r);

  a_fail_event_restart :
  assert property (@(posedge i_clk) disable iff (in_reset)
      check.timeout |-> o_events[IRQ_TRAIN_FAIL] == !restart);

  a_fail_event :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_events[IRQ_TRAIN_FAIL] |=> state_r == TRAIN_IDLE && failed_r);

  // level sums
  a_level_sums_follow :
  assert property (@(posedge i_clk) disable iff (in_reset)
      accumulate && !clear |=> mean_sum_r == $past(
      mean_sum_r
  ) + TRAIN_MEAN_SUM_W'($past(
      word_level_r.mean
  )) && dev_sum_r == $past(
      dev_sum_r
  ) + TRAIN_DEV_SUM_W'($past(
      word_level_r.dev
  )));

  a_level_sums_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      longint'(mean_sum_r) >= -longint'(MEAN_MAX) * longint'(count_r)
      && longint'(mean_sum_r) <= (longint'(MEAN_MAX) - 1) * longint'(count_r)
      && longint'(dev_sum_r) <= longint'(DEV_MAX) * longint'(count_r));

  a_level_sums_clear :
  assert property (@(posedge i_clk) disable iff (in_reset)
      clear |=> mean_sum_r == '0 && dev_sum_r == '0);

  // RETRAIN and the install handshake
  a_retrain_withdraws :
  assert property (@(posedge i_clk) disable iff (in_reset)
      retrain && load_state && !served_r && !i_load_grant
      |=> !o_load_request && !result.valid && state_r == TRAIN_LOCK);

  a_load_runs :
  assert property (@(posedge i_clk) disable iff (in_reset)
      served_r && !i_load_done |=> state_r == TRAIN_LOAD && served_r);

  a_load_restart :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_load_done && served_r && (retrain_pending_r || i_retrain)
      |=> state_r == TRAIN_LOCK && !done_r && !served_r && !result.valid);

  a_load_finish :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_load_done && served_r && !retrain_pending_r && !i_retrain
      |=> state_r == TRAIN_IDLE && done_r && !served_r && !result.valid);

  // run mode
  mode_t tap_mode_r;
  mode_t word_mode_r;

  always_ff @(posedge i_clk) begin
    if (tap_valid_nxt) tap_mode_r <= i_tap.tag.mode;
    if (tap_valid_r) word_mode_r <= tap_mode_r;
  end

  a_sums_in_run_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      accumulate && !clear |-> word_mode_r == run_mode_r);

  a_restart_takes_mode :
  assert property (@(posedge i_clk) disable iff (in_reset) restart |=> run_mode_r == $past(
      i_target_mode
  ));

  a_mode_restart_unserved :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_mode_restart |-> !served_r && !i_load_grant);

  a_retrain_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_retrain && (grant || served_r) && !i_load_done |=> retrain_pending_r);

  // burst mode
  a_paused_run_keeps_sums :
  assert property (@(posedge i_clk) disable iff (in_reset) paused && !restart |=> $stable(
      sums_r
  ) && $stable(
      counts_r
  ) && $stable(
      count_r
  ) && $stable(
      mean_sum_r
  ) && $stable(
      dev_sum_r
  ));

  a_request_in_run_profile :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (o_load_request || redivide) && i_cfg.burst_enable
      |-> run_profile_r == i_table_info.active_profile);

  a_last_word_pauses :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tap.valid && i_tap.tag.burst_mode && i_tap.tag.last |-> tap_pause && !tap_usable);

  a_unfitted_word_pauses :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tap.valid && i_tap.tag.burst_mode && i_cfg.burst_level && !i_tap.tag.fitted
      |-> tap_pause && !tap_usable);

  a_continuous_no_pause :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tap.valid && !i_tap.tag.burst_mode |-> !tap_pause);

  a_restart_takes_profile :
  assert property (@(posedge i_clk) disable iff (in_reset) restart |=> run_profile_r == $past(
      i_table_info.active_profile
  ));
`endif

endmodule
