// =============================================================================
// eru_train.sv : PRBS31-locked table trainer and training load
// =============================================================================

module eru_train
  import eru_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // partly read inputs
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                i_cfg,
    input  tap_t                i_tap,
    input  table_info_t         i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_retrain,
    input  mode_t               i_target_mode,
    input  logic                i_mode_restart,
    input  table_t        [1:0] i_banks,
    output logic                o_load_request,
    input  logic                i_load_grant,
    input  logic                i_load_done,
    input  logic                i_load_abandon,
    output table_write_t        o_table_write,
    output train_status_t       o_status,
    output logic                o_track_hold,
    output irq_t                o_events
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SPAN_MAX = L_MAX - L_MIN;
  localparam int SLOT_W = PATTERN_W + 1;
  localparam int POSITION_W = $clog2(LOAD_SLOT);
  localparam int MERGE_FIRST = 1;
  localparam int DIVIDE_START = LOAD_SLOT - 1;

  localparam logic [POSITION_W-1:0] POSITION_FIRST = POSITION_W'(MERGE_FIRST);
  localparam logic [POSITION_W-1:0] POSITION_DIVIDE = POSITION_W'(DIVIDE_START);
  localparam logic [POSITION_W-1:0] POSITION_LAST = POSITION_W'(LOAD_SLOT - 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(PATTERNS);

  // ===========================================================================
  // State
  // ===========================================================================

  train_state_t                                                         state_r;
  train_state_t                                                         state_nxt;
  logic                                                                 failed_r;
  logic                                                                 failed_nxt;
  logic                                                                 done_r;
  logic                                                                 done_nxt;
  logic         [TRAIN_COUNT_W-1:0]                                     count_r;
  logic         [TRAIN_COUNT_W-1:0]                                     count_nxt;
  logic                                                                 served_r;
  logic                                                                 served_nxt;
  logic                                                                 retrain_pending_r;
  logic                                                                 retrain_pending_nxt;
  mode_t                                                                run_mode_r;
  mode_t                                                                run_mode_nxt;
  profile_tag_t                                                         run_profile_r;
  profile_tag_t                                                         run_profile_nxt;

  // Per-pattern sums at L_MAX
  logic signed  [     PATTERNS-1:0][       PHASES-1:0][TRAIN_SUM_W-1:0] sums_r;
  logic signed  [     PATTERNS-1:0][       PHASES-1:0][TRAIN_SUM_W-1:0] sums_nxt;
  logic         [     PATTERNS-1:0][TRAIN_COUNT_W-1:0]                  counts_r;
  logic         [     PATTERNS-1:0][TRAIN_COUNT_W-1:0]                  counts_nxt;

  // ===========================================================================
  // Restart and load handshake
  // ===========================================================================

  // A RETRAIN that meets a served load, or its grant, waits for the load's
  // done event, because the sequencer has already locked the shadow for it.
  // A mode change needs no such wait, because the sequencer serves it
  // neither during a load nor beside a grant.
  logic                                                                 load_state;
  logic                                                                 run_active;
  logic                                                                 grant;
  logic                                                                 abandon;
  logic                                                                 mode_retrain;
  logic                                                                 retrain;
  logic                                                                 retrain_kept;
  logic                                                                 restart;
  logic                                                                 finish;

  assign load_state = state_r == TRAIN_LOAD;
  assign run_active = !i_cfg.burst_enable || run_profile_r == i_table_info.active_profile;
  assign grant = load_state && !served_r && i_load_grant;
  assign abandon = served_r && i_load_abandon;
  assign mode_retrain = i_mode_restart && state_r != TRAIN_IDLE;
  assign retrain = i_retrain || mode_retrain;
  assign retrain_kept = i_retrain && load_state && (served_r || i_load_grant);
  assign restart = (retrain && !retrain_kept)
      || ((i_load_done || abandon) && served_r && (retrain_pending_r || i_retrain));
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
  logic                           tap_pause_r;
  logic                           tap_usable_r;
  logic            [ SYMBOLS-1:0] tap_bits_r;
  logic            [SYMBOL_W-1:0] tap_position_r;
  symbol_samples_t                tap_samples_r;

  assign tap_valid_nxt = i_tap.valid && !restart
      && (state_r == TRAIN_LOCK || state_r == TRAIN_ACCUMULATE);
  // A burst-mode word outside the run's profile, or in the guard, pauses the
  // run and is neither usable nor a reason to clear the sums.
  assign tap_pause = i_tap.tag.burst_mode && (i_tap.tag.squelch.profile
      || i_tap.tag.squelch.los || i_tap.tag.profile != run_profile_r);
  assign tap_usable = !(i_tap.tag.squelch.absent || i_tap.tag.squelch.los
      || i_tap.tag.squelch.stuck) && i_tap.tag.mode == run_mode_r && !tap_pause;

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
      tap_bits_r     <= i_tap.decisions;
      tap_position_r <= i_tap.tag.tap_pos;
      tap_samples_r  <= i_tap.tag.tap_samples;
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
    if (abandon) served_nxt = 1'b0;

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

  assign tap_word.valid    = tap_valid_r;
  assign tap_word.usable   = tap_usable_r;
  assign tap_word.bits     = tap_bits_r;
  assign tap_word.position = tap_position_r;

  assign step.restart      = restart;
  assign step.locking      = locking;
  assign step.accumulate   = accumulate;
  assign step.paused       = paused;
  assign step.drop         = drop;
  assign step.load         = count_full;
  assign step.usable       = word_usable_r;
  assign step.state_next   = state_nxt;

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
    sums_nxt   = sums_r;
    counts_nxt = counts_r;
    if (clear) begin
      sums_nxt   = '0;
      counts_nxt = '0;
    end else if (accumulate) begin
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
  // Training load: merge
  // ===========================================================================

  // Slot q (12 cycles from s + 12q) merges pattern q, the next slot divides
  // it, and the write follows at the start of slot q + 2. Position 0 of slot
  // 0 is the grant cycle itself. Each merge read is planned a cycle ahead and
  // added a cycle after, so the table mux runs from register to register.
  logic                                             loading_r;
  logic                                             loading_nxt;
  l_t                                               load_width_r;
  l_t                                               load_width_nxt;
  logic        [       SLOT_W-1:0]                  slot_r;
  logic        [       SLOT_W-1:0]                  slot_nxt;
  logic        [   POSITION_W-1:0]                  position_r;
  logic        [   POSITION_W-1:0]                  position_nxt;
  logic                                             merge_read_r;
  logic                                             merge_read_nxt;
  logic                                             merge_first_r;
  logic                                             merge_first_nxt;
  pattern_t                                         merge_pattern_r;
  pattern_t                                         merge_pattern_nxt;
  logic                                             merge_add_r;
  logic                                             merge_add_first_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_read_sums_r;
  logic        [TRAIN_COUNT_W-1:0]                  merge_read_count_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_sums_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_sums_nxt;
  logic        [TRAIN_COUNT_W-1:0]                  merge_count_r;
  logic        [TRAIN_COUNT_W-1:0]                  merge_count_nxt;

  l_t                                               span;
  logic        [   POSITION_W-1:0]                  merge_offset;
  logic                                             slot_end;

  assign span = l_t'(PATTERN_W) - load_width_r;
  assign merge_offset = position_r - POSITION_FIRST;
  assign merge_read_nxt = loading_r && slot_r < SLOT_LAST && position_r >= POSITION_FIRST
      && {{(SPAN_MAX + 1) {1'b0}}, merge_offset} < (POSITION_W + SPAN_MAX + 1)'(1) << span;
  assign merge_first_nxt = position_r == POSITION_FIRST;
  assign merge_pattern_nxt = PATTERN_W'(slot_r << span) | PATTERN_W'(merge_offset);
  assign slot_end = position_r == POSITION_LAST;

  always_comb begin
    loading_nxt     = loading_r;
    load_width_nxt  = load_width_r;
    slot_nxt        = slot_r;
    position_nxt    = position_r;
    merge_sums_nxt  = merge_sums_r;
    merge_count_nxt = merge_count_r;

    if (grant) begin
      loading_nxt    = 1'b1;
      load_width_nxt = pattern_width(i_table_info.active_mode, i_table_info.active_l);
      slot_nxt       = '0;
      position_nxt   = POSITION_FIRST;
    end else if (loading_r) begin
      position_nxt = slot_end ? '0 : position_r + 1'b1;
      slot_nxt     = slot_end ? slot_r + 1'b1 : slot_r;
      if (slot_end && slot_r == SLOT_LAST) loading_nxt = 1'b0;
    end

    if (merge_add_r) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        merge_sums_nxt[phase] = merge_read_sums_r[phase]
            + (merge_add_first_r ? '0 : merge_sums_r[phase]);
      end
      merge_count_nxt = merge_read_count_r + (merge_add_first_r ? '0 : merge_count_r);
    end

    if (restart || abandon) loading_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (merge_read_r) begin
      merge_read_sums_r  <= sums_r[merge_pattern_r];
      merge_read_count_r <= counts_r[merge_pattern_r];
    end
  end

  // ===========================================================================
  // Training load: divide and write
  // ===========================================================================

  logic                      divide_start;
  pattern_t                  divide_pattern_r;
  logic                      divide_keep_r;
  rep_t         [PHASES-1:0] divide_entry;
  logic         [PHASES-1:0] divide_valid;
  logic                      write_load;
  table_write_t              write_r;
  table_write_t              write_nxt;
  entry_t                    active_entry_r;

  assign divide_start = loading_r && position_r == POSITION_DIVIDE && slot_r < SLOT_LAST;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_divide
    eru_train_divide u_divide (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(divide_start),
        .i_sum  (merge_sums_r[phase]),
        .i_count(merge_count_r),
        .o_entry(divide_entry[phase]),
        .o_valid(divide_valid[phase])
    );
  end

  // An empty or unused pattern keeps its active entry. That entry is read a
  // cycle before the write, which is safe because the active bank cannot
  // change during the load, and keeps the bank select off the write path.
  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      divide_pattern_r <= slot_r[PATTERN_W-1:0];
      divide_keep_r <= merge_count_r == '0 || (slot_r >> load_width_r) != '0;
    end
    active_entry_r <= i_banks[i_table_info.bank][divide_pattern_r];
  end

  assign write_load = loading_r && !abandon && position_r == POSITION_DIVIDE && slot_r != '0;

  always_comb begin
    write_nxt = '0;
    if (write_load) begin
      write_nxt.valid   = 1'b1;
      write_nxt.src     = SRC_TRAIN;
      write_nxt.pattern = divide_pattern_r;
      write_nxt.entry   = divide_keep_r ? active_entry_r : divide_entry;
    end
  end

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
      loading_r         <= 1'b0;
      load_width_r      <= l_t'(PATTERN_W);
      slot_r            <= '0;
      position_r        <= '0;
      merge_read_r      <= 1'b0;
      merge_first_r     <= 1'b0;
      merge_add_r       <= 1'b0;
      merge_add_first_r <= 1'b0;
      merge_pattern_r   <= '0;
      merge_sums_r      <= '0;
      merge_count_r     <= '0;
      write_r           <= '0;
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
      loading_r         <= loading_nxt;
      load_width_r      <= load_width_nxt;
      slot_r            <= slot_nxt;
      position_r        <= position_nxt;
      merge_read_r      <= merge_read_nxt;
      merge_first_r     <= merge_first_nxt;
      merge_add_r       <= merge_read_r;
      merge_add_first_r <= merge_first_r;
      merge_pattern_r   <= merge_pattern_nxt;
      merge_sums_r      <= merge_sums_nxt;
      merge_count_r     <= merge_count_nxt;
      write_r           <= write_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_load_request  = load_state && !served_r && run_active;
  assign o_table_write   = write_r;
  assign o_track_hold    = state_r != TRAIN_IDLE && run_active;

  assign o_status.state  = state_r;
  assign o_status.failed = failed_r;
  assign o_status.done   = done_r;
  assign o_status.count  = count_r;
  assign o_status.locked = state_r == TRAIN_ACCUMULATE || state_r == TRAIN_LOAD;

  // Only RETRAIN and a mode change restart a trainer in TRAIN_LOCK, because
  // a load is served in TRAIN_LOAD alone. The fail event takes those terms
  // alone, so that it waits on no handshake with the sequencer.
  always_comb begin
    o_events                 = '0;
    o_events[IRQ_TRAIN_FAIL] = check.timeout && !i_retrain && !i_mode_restart && i_rst_n;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int AGE_W = $clog2(LOAD_BOUND + 1);
  localparam int TRAIN_COUNT_MAX = 2 ** (TRAIN_COUNT_W - 1);

  logic [AGE_W-1:0] load_age_r;
  logic [SLOT_W-1:0] writes_r;
  logic [TRAIN_COUNT_W+PATTERN_W-1:0] counts_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_age_r <= '0;
      writes_r   <= '0;
    end else if (grant) begin
      load_age_r <= AGE_W'(1);
      writes_r   <= '0;
    end else if (served_r) begin
      load_age_r <= load_age_r + 1'b1;
      writes_r   <= writes_r + SLOT_W'(o_table_write.valid);
    end
  end

  always_comb begin
    counts_total = '0;
    for (int p = 0; p < PATTERNS; p++)
    counts_total = counts_total + (TRAIN_COUNT_W + PATTERN_W)'(counts_r[p]);
  end

  initial begin
    a_schedule_fits :
    assert (LOAD_FIRST_WRITE == 2 * LOAD_SLOT && MERGE_FIRST + 2 ** SPAN_MAX + 1 < DIVIDE_START);
  end

  a_write_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_write.valid |-> load_state && served_r);

  a_write_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_write.valid |-> load_age_r == AGE_W'(
      LOAD_FIRST_WRITE + LOAD_SLOT * int'(o_table_write.pattern)
  ));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_write.valid |-> SLOT_W'(o_table_write.pattern) == writes_r);

  a_writes_before_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      served_r && load_age_r == AGE_W'(LOAD_SWAP + 1) |-> writes_r == SLOT_LAST);

  a_divide_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_load |-> &divide_valid);

  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_grant |-> o_load_request);

  a_request_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |=> !o_load_request);

  a_grant_l :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> l_allowed(
      i_table_info.active_mode, i_table_info.active_l
  ));

  a_grant_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> run_mode_r == i_table_info.active_mode);

  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_done |-> served_r && !loading_r && load_age_r > AGE_W'(LOAD_SWAP));

  a_served_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (served_r || loading_r || retrain_pending_r) |-> load_state && served_r);

  a_count_held_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TRAIN_LOCK && !restart |=> state_r != TRAIN_LOCK || $stable(
      count_r
  ));

  a_lock_entered_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != TRAIN_LOCK ##1 state_r == TRAIN_LOCK && count_r != '0 |-> $past(
      paused
  ));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= TRAIN_COUNT_W'(TRAIN_COUNT_MAX));

  a_counts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counts_total == (TRAIN_COUNT_W + PATTERN_W)'(count_r));

  a_load_at_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_full && !restart |=> state_r == TRAIN_LOAD && count_r == $past(
      count_next
  ));

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accumulate |-> $onehot(word_select_r));

  a_unserved_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == TRAIN_LOCK |-> !served_r);

  a_fail_event_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check.timeout |-> o_events[IRQ_TRAIN_FAIL] == !restart);

  a_fail_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_events[IRQ_TRAIN_FAIL] |=> state_r == TRAIN_IDLE && failed_r);

  // RETRAIN and the load handshake
  a_retrain_withdraws :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retrain && o_load_request && !i_load_grant |=> !o_load_request && state_r == TRAIN_LOCK);

  a_load_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      served_r && !i_load_done && !i_load_abandon |=> state_r == TRAIN_LOAD && served_r);

  a_load_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_done && served_r && (retrain_pending_r || i_retrain)
      |=> state_r == TRAIN_LOCK && !done_r && !served_r);

  a_load_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_done && served_r && !retrain_pending_r && !i_retrain
      |=> state_r == TRAIN_IDLE && done_r && !served_r);

  // run mode
  mode_t tap_mode_r;
  mode_t word_mode_r;

  always_ff @(posedge i_clk) begin
    if (tap_valid_nxt) tap_mode_r <= i_tap.tag.mode;
    if (tap_valid_r) word_mode_r <= tap_mode_r;
  end

  a_sums_in_run_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accumulate && !clear |-> word_mode_r == run_mode_r);

  a_restart_takes_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |=> run_mode_r == $past(
      i_target_mode
  ));

  a_mode_restart_unserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mode_restart |-> !served_r && !i_load_grant);

  a_retrain_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retrain && (grant || served_r) && !i_load_done && !abandon |=> retrain_pending_r);

  // burst mode
  a_paused_run_keeps_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) paused && !restart |=> $stable(
      sums_r
  ) && $stable(
      counts_r
  ) && $stable(
      count_r
  ));

  a_request_in_run_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_request && i_cfg.burst_enable |-> run_profile_r == i_table_info.active_profile);

  a_abandon_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_abandon |-> served_r);

  a_abandon_withdraws :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abandon && !restart |=> state_r == TRAIN_LOAD && !served_r && !loading_r
      && $stable(
      sums_r
  ) && $stable(
      counts_r
  ) && $stable(
      count_r
  ));

  a_no_write_after_abandon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abandon |=> !o_table_write.valid);

  a_restart_takes_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |=> run_profile_r == $past(
      i_table_info.active_profile
  ));
`endif

endmodule
