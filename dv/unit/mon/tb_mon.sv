// =============================================================================
// tb_mon.sv : unit testbench of the link monitor
// =============================================================================

module tb_mon;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLE_LIMIT = 300_000;
  localparam int METRIC_LIMIT = 1023;
  localparam int SAMPLE_MIN = -64;
  localparam int SAMPLE_MAX = 63;
  localparam int ENTRY_MIN = -256;
  localparam int ENTRY_MAX = 255;
  localparam int APPLY_DELAY = 2;  // o(N) to the cycle in which word N is applied
  localparam int PRESET_QUIET = 300;  // cycles without a snapshot after a preset

  // Lock rule reset values
  localparam int DEFAULT_CHECK_WORDS = 4;
  localparam int DEFAULT_ERR_MAX = 128;
  localparam int DEFAULT_MIN_ONES = 128;
  localparam int DEFAULT_WINDOW = 1024;

  // The reduced build has a quarter of the bits in a word, so the lock rule of
  // most segments is scaled with the word to keep the same error rate.
  localparam int SEGMENT_ERR_MAX = DEFAULT_ERR_MAX * SYMBOLS / 128;
  localparam int SEGMENT_MIN_ONES = DEFAULT_MIN_ONES * SYMBOLS / 128;

  localparam int COUNTERS = 8;
  localparam int COUNTER_BITS = 0;
  localparam int COUNTER_ERRORS = 1;
  localparam int COUNTER_LOSSES = 2;
  localparam int COUNTER_CLIPPED = 3;
  localparam int COUNTER_SATURATED = 4;
  localparam int COUNTER_SQUELCHED = 5;
  localparam int COUNTER_BURSTS = 6;
  localparam int COUNTER_LATE = 7;

  localparam int STATE_UNSEEDED = 0;
  localparam int STATE_SEEDED = 1;
  localparam int STATE_LOCKED = 2;

  // Kinds of event that a snapshot must meet in its own cycle
  localparam int MEETS = 9;
  localparam int MEET_CHECKED = 0;
  localparam int MEET_LOSS = 1;
  localparam int MEET_CLIP = 2;
  localparam int MEET_SATURATED = 3;
  localparam int MEET_SQUELCHED = 4;
  localparam int MEET_WINDOW = 5;
  localparam int MEET_LOCK = 6;
  localparam int MEET_BURST = 7;
  localparam int MEET_LATE = 8;

  // Word sources
  localparam int SOURCE_PRBS = 0;
  localparam int SOURCE_ZERO = 1;
  localparam int SOURCE_ONES = 2;
  localparam int SOURCE_RANDOM = 3;
  localparam int SOURCE_MIXED = 4;

  // ===========================================================================
  // Clock and device under test
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  cfg_t                             cfg;
  logic                             snapshot;
  tap_t                             tap;
  table_t        [             1:0] banks;
  logic                             clip_valid;
  logic          [CLIP_COUNT_W-1:0] clip_count;
  burst_events_t                    burst_events;
  mon_counters_t                    counters;
  logic                             locked;
  irq_t                             events;

  eru_mon u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_snapshot    (snapshot),
      .i_tap         (tap),
      .i_banks       (banks),
      .i_clip_valid  (clip_valid),
      .i_clip_count  (clip_count),
      .i_burst_events(burst_events),
      .o_counters    (counters),
      .o_locked      (locked),
      .o_events      (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Line source
  // ===========================================================================

  // PRBS31 line, t(n) = t(n-31) xor t(n-28), line_bits[i] = t(n-31+i)
  bit line_bits[PRBS_W];

  function automatic bit line_next();
    bit value;
    value = line_bits[0] ^ line_bits[3];
    for (int i = 0; i < PRBS_W - 1; i++) line_bits[i] = line_bits[i+1];
    line_bits[PRBS_W-1] = value;
    return value;
  endfunction

  function automatic void line_reseed();
    bit any;
    any = 1'b0;
    for (int i = 0; i < PRBS_W; i++) begin
      line_bits[i] = 1'(next_random() % 2);
      any |= line_bits[i];
    end
    if (!any) line_bits[0] = 1'b1;
  endfunction

  function automatic logic [SYMBOLS-1:0] line_word();
    logic [SYMBOLS-1:0] word;
    for (int k = 0; k < SYMBOLS; k++) word[k] = line_next();
    return word;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int unsigned        apply_cycle;
    bit                 squelch;
    bit                 unused;
    bit                 flagged;       // flag of a word accepted in burst mode
    bit                 flag_ignored;  // flag of a word accepted outside it
    bit                 last;          // last word of a burst, in burst mode
    bit                 last_ignored;  // last mark of a word outside burst mode
    logic [SYMBOLS-1:0] bits;
    int                 metric;
    int                 pam4_l;        // 0 for an NRZ word
  } word_t;

  word_t  in_flight          [       $];

  int     model_state;
  bit     model_line         [  PRBS_W];  // predicted t(n-31) .. t(n-1)
  int     model_group_words;
  int     model_group_errors;
  int     model_group_ones;
  longint model_live         [COUNTERS];
  longint model_copy         [COUNTERS];
  longint counter_max        [COUNTERS];
  longint model_quality_sum;
  int     model_window_words;
  longint model_quality;

  // outcome of the current cycle
  bit     model_loss;
  bit     model_checked;
  bit     model_lock;
  bit     model_window_end;
  bit     model_saturated;
  bit     model_squelched;

  function automatic int reference_metric(int x0, int x1, int r0, int r1);
    int d0;
    int d1;
    int metric;
    d0     = 4 * x0 - r0;
    d1     = 4 * x1 - r1;
    metric = (d0 * d0) / 256 + (d1 * d1) / 256;
    return (metric > METRIC_LIMIT) ? METRIC_LIMIT : metric;
  endfunction

  function automatic bit model_predict();
    bit value;
    value = model_line[0] ^ model_line[3];
    for (int i = 0; i < PRBS_W - 1; i++) model_line[i] = model_line[i+1];
    model_line[PRBS_W-1] = value;
    return value;
  endfunction

  function automatic void model_add(int counter, longint step);
    model_live[counter] += step;
    if (model_live[counter] > counter_max[counter]) model_live[counter] = counter_max[counter];
  endfunction

  function automatic void model_reset();
    model_state        = STATE_UNSEEDED;
    model_group_words  = 0;
    model_group_errors = 0;
    model_group_ones   = 0;
    model_quality_sum  = 0;
    model_window_words = 0;
    model_quality      = 0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      model_live[counter] = 0;
      model_copy[counter] = 0;
    end
    for (int i = 0; i < PRBS_W; i++) model_line[i] = 1'b0;
    in_flight.delete();
  endfunction

  // ===========================================================================
  // Coverage
  // ===========================================================================

  longint words_sent;
  longint words_applied;
  longint back_to_back;
  longint after_gap;
  longint locks;
  longint losses;
  longint squelch_unlocks;
  longint flag_unlocks;
  longint flag_squelch_unlocks;
  longint flag_group_restarts;
  longint flagged_seeds;
  longint flagged_zero_seeds;
  longint flags_ignored;
  longint last_unlocks;
  longint last_group_restarts;
  longint last_unseeded;
  longint last_flagged;
  longint last_squelched;
  longint last_ignored_checked;
  longint failed_on_errors;
  longint failed_on_ones;
  longint zero_seeds_skipped;
  longint windows_of_one;
  longint windows_longer;
  longint saturated_words;
  longint unused_words;
  longint unused_saturated;
  longint unused_window_ends;
  longint pam4_metrics         [PAM4_L_MAX+1];
  longint long_group_losses;
  longint meets                [       MEETS];
  longint saturation_reached   [    COUNTERS];
  longint saturation_held      [    COUNTERS];
  longint saturation_copied    [    COUNTERS];
  longint presets;
  longint resets;
  longint cfg_changes;
  longint bank_changes;
  longint first_cycle_words;
  longint quiet_checks;

  // ===========================================================================
  // Word apply
  // ===========================================================================

  function automatic void model_apply(word_t word);
    int errors;
    int ones;
    int check_words;
    int err_max;
    int min_ones;
    int window;

    check_words = int'(cfg.train_check_words);
    err_max     = int'(cfg.train_err_max);
    min_ones    = int'(cfg.train_min_ones);
    window      = int'(cfg.mon_window);
    words_applied++;

    // A burst flag unseeds the checker before the word is used, with no loss.
    if (word.flagged) begin
      if (model_state == STATE_LOCKED) begin
        if (word.squelch) flag_squelch_unlocks++;
        else flag_unlocks++;
      end else if (model_state == STATE_SEEDED && !word.squelch) begin
        flag_group_restarts++;
      end
      model_state = STATE_UNSEEDED;
    end
    if (word.flag_ignored && model_state != STATE_UNSEEDED && !word.squelch) flags_ignored++;

    if (word.squelch) begin
      model_add(COUNTER_SQUELCHED, 1);
      model_squelched = 1'b1;
      if (model_state == STATE_LOCKED) squelch_unlocks++;
      if (word.last) last_squelched++;
      model_state = STATE_UNSEEDED;
      return;
    end

    // quality window and saturated words, none for an unused tap
    if (word.unused) begin
      unused_words++;
      if (word.metric == METRIC_LIMIT) unused_saturated++;
      if (model_window_words + 1 >= window) unused_window_ends++;
    end else if (word.metric == METRIC_LIMIT) begin
      model_add(COUNTER_SATURATED, 1);
      model_saturated = 1'b1;
      saturated_words++;
    end
    if (!word.unused) begin
      model_quality_sum += longint'(word.metric);
      model_window_words++;
      if (word.pam4_l != 0) pam4_metrics[word.pam4_l]++;
    end
    if (!word.unused && model_window_words >= window) begin
      model_quality      = model_quality_sum;
      model_quality_sum  = 0;
      model_window_words = 0;
      model_window_end   = 1'b1;
      if (window == 1) windows_of_one++;
      else windows_longer++;
    end

    // The last word of a burst unseeds the checker with no loss and is not
    // checked. Its tap metric counts as for any word.
    if (word.last) begin
      if (word.flagged) last_flagged++;
      if (model_state == STATE_LOCKED) last_unlocks++;
      else if (model_state == STATE_SEEDED) last_group_restarts++;
      else last_unseeded++;
      model_state = STATE_UNSEEDED;
      return;
    end
    if (word.last_ignored && model_state == STATE_LOCKED) last_ignored_checked++;

    // PRBS31 checker
    if (model_state == STATE_UNSEEDED) begin
      if (word.bits[PRBS_W-1:0] == '0) begin
        zero_seeds_skipped++;
        if (word.flagged) flagged_zero_seeds++;
        return;
      end
      if (word.flagged) flagged_seeds++;
      for (int i = 0; i < PRBS_W; i++) model_line[i] = word.bits[i];
      for (int k = PRBS_W; k < SYMBOLS; k++) void'(model_predict());
      model_state        = STATE_SEEDED;
      model_group_words  = 0;
      model_group_errors = 0;
      model_group_ones   = 0;
      return;
    end

    errors = 0;
    ones   = 0;
    for (int k = 0; k < SYMBOLS; k++) begin
      if (model_predict() != word.bits[k]) errors++;
      if (word.bits[k]) ones++;
    end
    model_group_words++;
    model_group_errors += errors;
    model_group_ones += ones;

    if (model_state == STATE_LOCKED) begin
      model_add(COUNTER_BITS, longint'(SYMBOLS));
      model_add(COUNTER_ERRORS, longint'(errors));
      model_checked = 1'b1;
    end

    if (model_group_words >= check_words) begin
      if (model_state == STATE_SEEDED) begin
        if (model_group_errors <= err_max && model_group_ones >= min_ones) begin
          model_state = STATE_LOCKED;
          model_lock  = 1'b1;
          locks++;
        end else begin
          model_state = STATE_UNSEEDED;
          if (model_group_errors > err_max) failed_on_errors++;
          else failed_on_ones++;
        end
      end else if (model_group_errors > err_max) begin
        model_state = STATE_UNSEEDED;
        model_add(COUNTER_LOSSES, 1);
        model_loss = 1'b1;
        if (check_words > 128) long_group_losses++;
        losses++;
      end
      model_group_words  = 0;
      model_group_errors = 0;
      model_group_ones   = 0;
    end
  endfunction

  // Effects of one cycle in the order the specification gives: the snapshot
  // closes the interval, then the events of the cycle count in the new one.
  function automatic void model_cycle(int unsigned cycle);
    longint live_before[COUNTERS];

    model_loss       = 1'b0;
    model_checked    = 1'b0;
    model_lock       = 1'b0;
    model_window_end = 1'b0;
    model_saturated  = 1'b0;
    model_squelched  = 1'b0;

    if (snapshot) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (model_live[counter] == counter_max[counter]) saturation_copied[counter]++;
        model_copy[counter] = model_live[counter];
        model_live[counter] = 0;
      end
    end
    live_before = model_live;

    if (in_flight.size() > 0 && in_flight[0].apply_cycle == cycle) begin
      model_apply(in_flight.pop_front());
    end
    if (clip_valid) model_add(COUNTER_CLIPPED, longint'(clip_count));
    if (burst_events.burst) model_add(COUNTER_BURSTS, 1);
    if (burst_events.late) model_add(COUNTER_LATE, 1);

    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (model_live[counter] == counter_max[counter]) begin
        if (live_before[counter] != counter_max[counter]) saturation_reached[counter]++;
        else if (counter_step(counter)) saturation_held[counter]++;
      end
    end

    if (snapshot) begin
      if (model_checked) meets[MEET_CHECKED]++;
      if (model_loss) meets[MEET_LOSS]++;
      if (clip_valid && clip_count != 0) meets[MEET_CLIP]++;
      if (model_saturated) meets[MEET_SATURATED]++;
      if (model_squelched) meets[MEET_SQUELCHED]++;
      if (model_window_end) meets[MEET_WINDOW]++;
      if (model_lock) meets[MEET_LOCK]++;
      if (burst_events.burst) meets[MEET_BURST]++;
      if (burst_events.late) meets[MEET_LATE]++;
    end
  endfunction

  // whether the counter had an event in this cycle
  function automatic bit counter_step(int counter);
    case (counter)
      COUNTER_BITS:      return model_checked;
      COUNTER_ERRORS:    return model_checked;
      COUNTER_LOSSES:    return model_loss;
      COUNTER_CLIPPED:   return clip_valid && clip_count != 0;
      COUNTER_SATURATED: return model_saturated;
      COUNTER_SQUELCHED: return model_squelched;
      COUNTER_BURSTS:    return burst_events.burst;
      default:           return burst_events.late;
    endcase
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned cycle;
  int          errors;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
      if (errors > 20) $fatal(1, "tb_mon: too many errors");
    end
  endtask

  function automatic longint dut_copy(int counter);
    case (counter)
      COUNTER_BITS:      return longint'(counters.bits);
      COUNTER_ERRORS:    return longint'(counters.errors);
      COUNTER_LOSSES:    return longint'(counters.losses);
      COUNTER_CLIPPED:   return longint'(counters.clipped);
      COUNTER_SATURATED: return longint'(counters.saturated);
      COUNTER_SQUELCHED: return longint'(counters.squelched);
      COUNTER_BURSTS:    return longint'(counters.bursts);
      default:           return longint'(counters.late_bursts);
    endcase
  endfunction

  // The running counts are not visible at the ports. They are read inside the
  // design so that a wrong count is caught in the cycle it goes wrong rather
  // than at the next snapshot.
  function automatic longint dut_live(int counter);
    case (counter)
      COUNTER_BITS:      return longint'(u_dut.u_bits.count_r);
      COUNTER_ERRORS:    return longint'(u_dut.u_errors.count_r);
      COUNTER_LOSSES:    return longint'(u_dut.u_losses.count_r);
      COUNTER_CLIPPED:   return longint'(u_dut.u_clipped.count_r);
      COUNTER_SATURATED: return longint'(u_dut.u_saturated.count_r);
      COUNTER_SQUELCHED: return longint'(u_dut.u_squelched.count_r);
      COUNTER_BURSTS:    return longint'(u_dut.u_bursts.count_r);
      default:           return longint'(u_dut.u_late_bursts.count_r);
    endcase
  endfunction

  // Outputs at the falling edge show the state at the end of the cycle before.
  task automatic check_state();
    string names[COUNTERS] = '{
        "bits",
        "errors",
        "losses",
        "clipped",
        "saturated",
        "squelched",
        "bursts",
        "late bursts"
    };
    for (int counter = 0; counter < COUNTERS; counter++) begin
      check(dut_copy(counter) == model_copy[counter], $sformatf(
            "MON register %s is %0d, expected %0d",
            names[counter],
            dut_copy(
                counter
            ),
            model_copy[counter]
            ));
      check(dut_live(counter) == model_live[counter], $sformatf(
            "running %s count is %0d, expected %0d",
            names[counter],
            dut_live(
                counter
            ),
            model_live[counter]
            ));
    end
    check(longint'(counters.quality) == model_quality, $sformatf(
          "MON_QUALITY is %0d, expected %0d", counters.quality, model_quality));
    check(locked == (model_state == STATE_LOCKED), $sformatf(
          "MON_LOCKED is %0b, expected %0b", locked, model_state == STATE_LOCKED));
  endtask

  task automatic require(longint count, string what);
    if (count == 0) $fatal(1, "tb_mon: no %s", what);
  endtask

  // Events are combinational in the cycle they are applied.
  task automatic check_events();
    irq_t expected;
    expected = '0;
    expected[IRQ_MON_LOCK_LOSS] = model_loss;
    check(events == expected, $sformatf("events are %b, expected %b", events, expected));
  endtask

  // ===========================================================================
  // Counter presets
  // ===========================================================================

  // Saturation cannot be reached in a run of useful length, so the running
  // count is forced near its top for one instant and released. The design
  // then counts on from the forced value, which the model takes as well.
  longint preset_value;  // static, as the right side of a force must be

  `define TB_MON_PRESET(COUNT, WIDTH) \
  begin \
    force COUNT = WIDTH'(preset_value); \
    release COUNT; \
  end

  task automatic preset_counter(int counter, longint below_top);
    preset_value = counter_max[counter] - below_top;
    case (counter)
      COUNTER_BITS:      `TB_MON_PRESET(u_dut.u_bits.count_r, MON_BITS_W)
      COUNTER_ERRORS:    `TB_MON_PRESET(u_dut.u_errors.count_r, COUNTER_W)
      COUNTER_LOSSES:    `TB_MON_PRESET(u_dut.u_losses.count_r, MON_LOSS_W)
      COUNTER_CLIPPED:   `TB_MON_PRESET(u_dut.u_clipped.count_r, COUNTER_W)
      COUNTER_SATURATED: `TB_MON_PRESET(u_dut.u_saturated.count_r, COUNTER_W)
      COUNTER_SQUELCHED: `TB_MON_PRESET(u_dut.u_squelched.count_r, COUNTER_W)
      COUNTER_BURSTS:    `TB_MON_PRESET(u_dut.u_bursts.count_r, COUNTER_W)
      default:           `TB_MON_PRESET(u_dut.u_late_bursts.count_r, COUNTER_W)
    endcase
    model_live[counter] = preset_value;
    presets++;
  endtask
  `undef TB_MON_PRESET

  // distance below the top, a few events of the counter
  function automatic longint preset_offset(int counter);
    case (counter)
      COUNTER_BITS:    return longint'(pick(1, 3 * SYMBOLS));
      COUNTER_ERRORS:  return longint'(pick(1, 40));
      COUNTER_CLIPPED: return longint'(pick(1, 3 * SAMPLES));
      default:         return longint'(pick(1, 3));
    endcase
  endfunction

  // ===========================================================================
  // Scenario
  // ===========================================================================

  typedef struct {
    string name;
    int    cycles;
    int    tap_percent;
    int    source;
    int    error_permille;  // bit errors on the line
    int    burst_percent;  // words with many errors
    int    slip_percent;  // words after which the line jumps
    int    squelch_percent;
    int    unused_percent;  // words whose tap is unused
    int    pam4_percent;  // PAM4 words
    int    snapshot_percent;
    int    clip_percent;
    int    flag_percent;  // flagged words, most of them in burst mode
    int    last_percent;  // last words of a burst, with a dark half at times
    int    burst_event_percent;  // cycles with a burst event
    int    late_percent;  // burst events that are late
    int    rail_percent;  // tap samples and entries at the rails
    int    bank_percent;  // bank rewrites
    int    cfg_percent;  // lock rule and window changes
    int    check_words;
    int    err_max;
    int    min_ones;
    int    window;
    bit    never_lock;  // the segment must not lock
    bit    reset_inside;
    int    reset_cycles;  // reset at the start of the segment
    int    preset_mask;  // counters preset at the start
  } segment_t;

  segment_t plan[$];

  function automatic segment_t make_segment(string name, int cycles, int source);
    segment_t segment;
    segment.name                = name;
    segment.cycles              = cycles;
    segment.tap_percent         = 100;
    segment.source              = source;
    segment.error_permille      = 0;
    segment.burst_percent       = 0;
    segment.slip_percent        = 0;
    segment.squelch_percent     = 0;
    segment.unused_percent      = 0;
    segment.pam4_percent        = 0;
    segment.snapshot_percent    = 3;
    segment.clip_percent        = 20;
    segment.flag_percent        = 0;
    segment.last_percent        = 0;
    segment.burst_event_percent = 0;
    segment.late_percent        = 0;
    segment.rail_percent        = 5;
    segment.bank_percent        = 2;
    segment.cfg_percent         = 0;
    segment.check_words         = DEFAULT_CHECK_WORDS;
    segment.err_max             = SEGMENT_ERR_MAX;
    segment.min_ones            = SEGMENT_MIN_ONES;
    segment.window              = DEFAULT_WINDOW;
    segment.never_lock          = 1'b0;
    segment.reset_inside        = 1'b0;
    segment.reset_cycles        = 0;
    segment.preset_mask         = 0;
    return segment;
  endfunction

  function automatic segment_t quiet_segment(string name, int source);
    segment_t segment;
    segment = make_segment(name, 400, source);
    segment.never_lock = 1'b1;
    return segment;
  endfunction

  function automatic segment_t long_group_segment(string name, int cycles);
    segment_t segment;
    segment             = make_segment(name, cycles, SOURCE_PRBS);
    segment.check_words = 200;
    segment.err_max     = 255;
    segment.min_ones    = SYMBOLS;
    return segment;
  endfunction

  function automatic segment_t random_segment(int index);
    segment_t segment;
    segment = make_segment($sformatf("random %0d", index), pick(500, 3000),
                           chance(70) ? SOURCE_PRBS : SOURCE_MIXED);
    segment.tap_percent = chance(50) ? 100 : pick(20, 100);
    segment.error_permille = pick(0, 30);
    segment.burst_percent = pick(0, 5);
    segment.slip_percent = pick(0, 3);
    segment.squelch_percent = pick(0, 10);
    segment.unused_percent = pick(0, 10);
    segment.pam4_percent = chance(30) ? pick(0, 100) : 0;
    segment.snapshot_percent = pick(0, 30);
    segment.clip_percent = pick(0, 100);
    segment.flag_percent = chance(40) ? pick(1, 8) : 0;
    segment.last_percent = chance(40) ? pick(1, 8) : 0;
    segment.burst_event_percent = chance(50) ? pick(1, 30) : 0;
    segment.late_percent = pick(0, 100);
    segment.rail_percent = pick(0, 40);
    segment.bank_percent = pick(0, 10);
    segment.cfg_percent = pick(0, 3);
    segment.check_words = chance(80) ? pick(1, 8) : pick(9, 255);
    segment.err_max = pick(0, 255);
    segment.min_ones = pick(0, segment.check_words * SYMBOLS / 2);
    segment.window = chance(30) ? 1 : pick(2, 300);
    segment.reset_inside = chance(25);
    return segment;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  segment_t                segment;
  logic        [L_MAX-1:0] previous_bits;
  int unsigned             words_released;
  int                      word_bank_at   [4];  // bank of the word output in a cycle, or -1
  bit                      force_squelch;

  function automatic rep_t random_entry(bit rail);
    if (rail) return rep_t'(pick_end(ENTRY_MIN, ENTRY_MAX));
    return rep_t'(pick(ENTRY_MIN, ENTRY_MAX));
  endfunction

  function automatic sample_t random_sample(bit rail);
    if (rail) return sample_t'(pick_end(SAMPLE_MIN, SAMPLE_MAX));
    return sample_t'(pick(SAMPLE_MIN, SAMPLE_MAX));
  endfunction

  function automatic void rewrite_bank(int bank);
    bit rail;
    rail = chance(segment.rail_percent);
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        banks[bank][pattern][phase] = random_entry(rail && chance(70));
      end
    end
    bank_changes++;
  endfunction

  function automatic logic [SYMBOLS-1:0] next_word();
    logic [SYMBOLS-1:0] word;
    int source;
    int flips;

    source = segment.source;
    if (source == SOURCE_MIXED) begin
      case (pick(
          0, 9
      ))
        0:       source = SOURCE_ZERO;
        1:       source = SOURCE_ONES;
        2:       source = SOURCE_RANDOM;
        default: source = SOURCE_PRBS;
      endcase
    end

    case (source)
      SOURCE_ZERO: word = '0;
      SOURCE_ONES: word = '1;
      SOURCE_RANDOM: begin
        for (int k = 0; k < SYMBOLS; k++) word[k] = 1'(next_random() % 2);
      end
      default: begin
        word = line_word();
        for (int k = 0; k < SYMBOLS; k++) begin
          if (chance_permille(segment.error_permille)) word[k] = !word[k];
        end
        if (chance(segment.burst_percent)) begin
          flips = pick(SYMBOLS / 4, SYMBOLS);
          for (int flip = 0; flip < flips; flip++) word[pick(0, SYMBOLS-1)] ^= 1'b1;
        end
        // a seed candidate whose first 31 bits are zero
        if (segment.source == SOURCE_MIXED && chance(5)) word[PRBS_W-1:0] = '0;
        if (chance(segment.slip_percent)) begin
          if (chance(50)) line_reseed();
          else for (int skip = pick(1, SYMBOLS - 1); skip > 0; skip--) void'(line_next());
        end
      end
    endcase
    return word;
  endfunction

  // decided pattern at L_MAX: the six bits up to the tap's newest bit, which
  // is T in NRZ and 2T + 1 in PAM4
  function automatic pattern_t decided_pattern(logic [SYMBOLS-1:0] bits, int newest);
    pattern_t pattern;
    int symbol;
    for (int back = 0; back <= L_MAX; back++) begin
      symbol = newest - back;
      pattern[L_MAX-back] = (symbol >= 0) ? bits[symbol] : previous_bits[L_MAX+symbol];
    end
    return pattern;
  endfunction

  // Drives every input of one cycle and queues the word it presents.
  task automatic drive_cycle(bit in_reset, int count);
    word_t word;
    int    bank;
    int    length;
    int    width;
    int    index;
    int    slot;
    bit    rail;
    bit    pam4;

    // lock rule and window
    if (chance(segment.cfg_percent)) begin
      cfg.train_check_words = 8'(chance(80) ? pick(1, 8) : pick(1, 255));
      cfg.train_err_max     = 8'(pick(0, 255));
      cfg.train_min_ones    = 16'(chance(90) ? pick(0, 4 * SYMBOLS) : pick(0, 65535));
      cfg.mon_window        = 16'(chance(30) ? 1 : pick(1, 64));
      if (in_flight.size() > 0) cfg_changes++;
    end

    // Bank rewrites keep the bank of every word steady from its output cycle
    // to its apply cycle, as the drain of the sequencer does.
    slot = int'(cycle % 4);
    for (int candidate = 0; candidate < 2; candidate++) begin
      if (chance(
              segment.bank_percent
          ) && word_bank_at[(slot+3)%4] != candidate && word_bank_at[(slot+2)%4] != candidate) begin
        rewrite_bank(candidate);
      end
    end

    // no snapshot until the preset counters have saturated and held
    snapshot = chance(segment.snapshot_percent) &&
        !(segment.preset_mask != 0 && count < PRESET_QUIET);
    clip_valid = chance(segment.clip_percent);
    if (chance(20)) clip_count = CLIP_COUNT_W'(chance(50) ? SAMPLES : 0);
    else clip_count = CLIP_COUNT_W'(pick(0, SAMPLES));

    // burst events, late only with a burst
    burst_events = '0;
    if (chance(segment.burst_event_percent)) begin
      burst_events.burst = 1'b1;
      burst_events.late  = chance(segment.late_percent);
    end

    // egress tap, with junk in the fields while it is not valid
    word_bank_at[slot] = -1;
    if (chance(segment.tap_percent)) begin
      rail = chance(segment.rail_percent);
      tap = '0;
      tap.valid = 1'b1;
      tap.tag.valid = 1'b1;
      tap.tag.bank = 1'(pick(0, 1));
      tap.tag.epoch = epoch_t'(pick(0, 15));
      pam4 = chance(segment.pam4_percent);
      tap.tag.mode = pam4 ? MODE_PAM4 : MODE_NRZ;
      tap.tag.l = l_t'(pick_l(tap.tag.mode));
      tap.tag.tap_pos        = SYMBOL_W'(pam4 ? 2 * (words_released % (SYMBOLS / 2)) + 1 :
                                                words_released % SYMBOLS);
      tap.tag.seq = seq_t'(words_released);
      tap.tag.tap_samples[0] = random_sample(rail && chance(80));
      tap.tag.tap_samples[1] = random_sample(rail && chance(80));
      if (force_squelch || chance(segment.squelch_percent)) begin
        tap.tag.squelch = squelch_t'(pick(1, 2 ** $bits(squelch_t) - 1));
      end
      force_squelch = 1'b0;
      tap.tag.tap_unused = chance(segment.unused_percent);

      // A flag in burst mode starts a burst from another transmitter, so the
      // line mostly jumps there and only a reseed at the flag keeps the lock.
      tap.tag.flagged = chance(segment.flag_percent);
      tap.tag.burst_mode = tap.tag.flagged ? chance(80) : chance(50);
      if (tap.tag.flagged && tap.tag.burst_mode && chance(70)) line_reseed();
      tap.decisions = next_word();

      // A burst may end inside its last word, whose dark part decides zeros.
      tap.tag.last  = chance(segment.last_percent);
      if (tap.tag.last && tap.tag.burst_mode && chance(60)) begin
        tap.decisions[SYMBOLS-1-:SYMBOLS/2] = '0;
      end
      tap.previous  = previous_bits;
      tap.pattern   = decided_pattern(tap.decisions, int'(tap.tag.tap_pos));
      previous_bits = tap.decisions[SYMBOLS-1-:L_MAX];
      words_released++;

      bank = int'(tap.tag.bank);
      length = int'(tap.tag.l);
      width = pam4 ? 2 * length + 2 : length + 1;
      index = int'(tap.pattern) >> (L_MAX + 1 - width);
      word.apply_cycle = cycle + APPLY_DELAY;
      word.squelch = tap.tag.squelch != '0;
      word.unused = tap.tag.tap_unused;
      word.flagged = tap.tag.flagged && tap.tag.burst_mode;
      word.flag_ignored = tap.tag.flagged && !tap.tag.burst_mode;
      word.last = tap.tag.last && tap.tag.burst_mode;
      word.last_ignored = tap.tag.last && !tap.tag.burst_mode;
      word.bits = tap.decisions;
      word.pam4_l = pam4 ? length : 0;
      word.metric = reference_metric(
          int'(tap.tag.tap_samples[0]),
          int'(tap.tag.tap_samples[1]),
          int'(banks[bank][index][0]),
          int'(banks[bank][index][1])
      );
      word_bank_at[slot] = bank;
      if (!in_reset) begin
        in_flight.push_back(word);
        words_sent++;
        if (word_bank_at[(slot+3)%4] >= 0) back_to_back++;
        else after_gap++;
      end
    end else if (chance(50)) begin
      tap           = '0;
      tap.tag       = word_tag_t'(next_random_wide());
      tap.tag.valid = 1'b0;
      tap.decisions = {(SYMBOLS / 32) {next_random()}};
      tap.pattern   = pattern_t'(next_random());
      tap.previous  = L_MAX'(next_random());
    end else begin
      tap = '0;
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int       seed;
    int       reset_at;
    bit       armed;
    bit       in_reset;
    bit       was_reset;
    segment_t lock_up;

    seed = plusarg_seed();
    seed_xorshift(64'h2545_F491_4F6C_DD1D, seed);

    counter_max[COUNTER_BITS]      = (longint'(1) << MON_BITS_W) - 1;
    counter_max[COUNTER_ERRORS]    = (longint'(1) << COUNTER_W) - 1;
    counter_max[COUNTER_LOSSES]    = (longint'(1) << MON_LOSS_W) - 1;
    counter_max[COUNTER_CLIPPED]   = (longint'(1) << COUNTER_W) - 1;
    counter_max[COUNTER_SATURATED] = (longint'(1) << COUNTER_W) - 1;
    counter_max[COUNTER_SQUELCHED] = (longint'(1) << COUNTER_W) - 1;
    counter_max[COUNTER_BURSTS]    = (longint'(1) << COUNTER_W) - 1;
    counter_max[COUNTER_LATE]      = (longint'(1) << COUNTER_W) - 1;

    // clean lock, then errors, squelch, gaps and slips
    plan.push_back(make_segment("clean lock", 300, SOURCE_PRBS));
    plan[0].reset_cycles = 3;
    plan[0].window = 1;

    segment = make_segment("errors and squelch", 1500, SOURCE_PRBS);
    segment.tap_percent = 60;
    segment.error_permille = 10;
    segment.squelch_percent = 3;
    segment.snapshot_percent = 10;
    segment.window = 16;
    plan.push_back(segment);

    segment = make_segment("slips", 2500, SOURCE_PRBS);
    segment.slip_percent = 6;
    segment.check_words = 2;
    segment.err_max = 20;
    segment.min_ones = SYMBOLS / 2;
    segment.window = 1;
    segment.snapshot_percent = 25;
    plan.push_back(segment);

    // groups past 128 words, locked and then lost
    plan.push_back(long_group_segment("long check groups", 600));
    segment = long_group_segment("long group loss", 300);
    segment.burst_percent = 60;
    plan.push_back(segment);

    segment = make_segment("bursts and rule changes", 2500, SOURCE_PRBS);
    segment.error_permille = 5;
    segment.burst_percent = 8;
    segment.cfg_percent = 5;
    segment.tap_percent = 80;
    segment.snapshot_percent = 20;
    plan.push_back(segment);

    // all-zero, all-one and random words must not lock with the reset lock rule
    plan.push_back(quiet_segment("zero words", SOURCE_ZERO));
    plan.push_back(quiet_segment("one words", SOURCE_ONES));
    plan.push_back(quiet_segment("random words", SOURCE_RANDOM));

    segment = quiet_segment("too few ones", SOURCE_PRBS);
    segment.min_ones = DEFAULT_CHECK_WORDS * SYMBOLS - 8;
    segment.err_max = 255;
    plan.push_back(segment);

    // a limit above any group's ones, with its low bits within reach
    segment = quiet_segment("ones limit high bit", SOURCE_PRBS);
    segment.min_ones = 32768 + SEGMENT_MIN_ONES;
    segment.err_max = 255;
    plan.push_back(segment);

    segment = make_segment("mixed words", 2000, SOURCE_MIXED);
    segment.error_permille = 3;
    segment.squelch_percent = 2;
    segment.snapshot_percent = 15;
    segment.window = 3;
    plan.push_back(segment);

    segment = make_segment("rails", 2000, SOURCE_PRBS);
    segment.rail_percent = 60;
    segment.bank_percent = 10;
    segment.window = 50;
    segment.snapshot_percent = 20;
    plan.push_back(segment);

    segment = make_segment("snapshot storm", 4000, SOURCE_MIXED);
    segment.error_permille = 8;
    segment.burst_percent = 5;
    segment.slip_percent = 3;
    segment.squelch_percent = 8;
    segment.snapshot_percent = 45;
    segment.clip_percent = 60;
    segment.rail_percent = 40;
    segment.check_words = 1;
    segment.err_max = 30;
    segment.min_ones = SYMBOLS / 4;
    segment.window = 1;
    segment.cfg_percent = 1;
    plan.push_back(segment);

    // Unused taps leave the quality window and the saturated count alone,
    // and the checker goes on with them.
    segment = make_segment("unused taps", 1500, SOURCE_PRBS);
    segment.error_permille = 3;
    segment.squelch_percent = 2;
    segment.unused_percent = 30;
    segment.rail_percent = 50;
    segment.window = 2;
    segment.snapshot_percent = 10;
    plan.push_back(segment);

    // PAM4 words at every L_p, alone and mixed with NRZ words, with a window
    // of one word so that each tap metric is seen
    segment = make_segment("PAM4 words", 1500, SOURCE_PRBS);
    segment.pam4_percent = 100;
    segment.error_permille = 3;
    segment.squelch_percent = 2;
    segment.unused_percent = 5;
    segment.rail_percent = 30;
    segment.window = 1;
    plan.push_back(segment);

    segment = make_segment("PAM4 and NRZ words", 1500, SOURCE_PRBS);
    segment.pam4_percent = 50;
    segment.error_permille = 3;
    segment.rail_percent = 30;
    segment.bank_percent = 10;
    segment.window = 2;
    plan.push_back(segment);

    // Burst flags end a lock or a check group without a loss and seed the
    // checker with the flagged word, among burst events and snapshots.
    segment = make_segment("burst flags", 3000, SOURCE_PRBS);
    segment.flag_percent = 4;
    segment.error_permille = 3;
    segment.squelch_percent = 3;
    segment.burst_event_percent = 20;
    segment.late_percent = 40;
    segment.snapshot_percent = 15;
    segment.window = 4;
    plan.push_back(segment);

    segment = make_segment("burst flags in mixed words", 2000, SOURCE_MIXED);
    segment.flag_percent = 8;
    segment.error_permille = 3;
    segment.squelch_percent = 8;
    segment.unused_percent = 5;
    segment.burst_event_percent = 50;
    segment.late_percent = 50;
    segment.snapshot_percent = 30;
    segment.check_words = 2;
    segment.err_max = 20;
    segment.min_ones = SYMBOLS / 2;
    segment.window = 1;
    plan.push_back(segment);

    // Bursts that end in their last word, some inside it: the last word
    // ends a lock or a check group without a loss and is never checked.
    segment = make_segment("burst ends", 3000, SOURCE_PRBS);
    segment.flag_percent = 4;
    segment.last_percent = 5;
    segment.error_permille = 2;
    segment.squelch_percent = 3;
    segment.burst_event_percent = 20;
    segment.snapshot_percent = 10;
    segment.window = 3;
    plan.push_back(segment);

    segment = make_segment("burst ends in mixed words", 2000, SOURCE_MIXED);
    segment.flag_percent = 10;
    segment.last_percent = 10;
    segment.error_permille = 3;
    segment.squelch_percent = 5;
    segment.unused_percent = 5;
    segment.check_words = 2;
    segment.err_max = 20;
    segment.min_ones = SYMBOLS / 2;
    segment.window = 1;
    plan.push_back(segment);

    segment = make_segment("reset in traffic", 1500, SOURCE_PRBS);
    segment.error_permille = 5;
    segment.squelch_percent = 2;
    segment.snapshot_percent = 10;
    segment.reset_inside = 1'b1;
    segment.flag_percent = 3;
    segment.burst_event_percent = 10;
    segment.late_percent = 50;
    plan.push_back(segment);

    // Saturation of every counter from a preset near its top. The lock is
    // taken first so that checked words follow the preset at once.
    lock_up = make_segment("lock before presets", 200, SOURCE_PRBS);
    lock_up.err_max = 255;
    plan.push_back(lock_up);

    segment = make_segment("saturation", 800, SOURCE_PRBS);
    segment.error_permille = 20;
    segment.err_max = 255;
    segment.squelch_percent = 4;
    segment.rail_percent = 50;
    segment.clip_percent = 70;
    segment.snapshot_percent = 1;
    segment.burst_event_percent = 30;
    segment.late_percent = 60;
    segment.preset_mask = 'b11111011;
    plan.push_back(segment);

    segment = make_segment("loss saturation", 1500, SOURCE_PRBS);
    segment.slip_percent = 30;
    segment.check_words = 1;
    segment.err_max = 10;
    segment.min_ones = 0;
    segment.snapshot_percent = 1;
    segment.preset_mask = 'b000100;
    plan.push_back(segment);

    for (int index = 0; index < 12; index++) plan.push_back(random_segment(index));

    segment = make_segment("reset at the end", 40, SOURCE_PRBS);
    segment.reset_cycles = 2;
    plan.push_back(segment);
    segment = make_segment("drain", 8, SOURCE_PRBS);
    segment.tap_percent = 0;
    segment.clip_percent = 0;
    segment.snapshot_percent = 100;
    plan.push_back(segment);

    // idle inputs and reset values of the configuration
    rst_n                 = 1'b0;
    cfg                   = '0;
    cfg.train_check_words = 8'(DEFAULT_CHECK_WORDS);
    cfg.train_err_max     = 8'(DEFAULT_ERR_MAX);
    cfg.train_min_ones    = 16'(DEFAULT_MIN_ONES);
    cfg.mon_window        = 16'(DEFAULT_WINDOW);
    snapshot              = 1'b0;
    tap                   = '0;
    clip_valid            = 1'b0;
    clip_count            = '0;
    burst_events          = '0;
    previous_bits         = '0;
    words_released        = 0;
    word_bank_at          = '{-1, -1, -1, -1};
    force_squelch         = 1'b0;
    for (int bank = 0; bank < 2; bank++) rewrite_bank(bank);
    line_reseed();
    model_reset();

    // One iteration per cycle. Outputs are checked and inputs driven at the
    // falling edge, and events are checked once the inputs have settled.
    cycle = 0;
    armed = 1'b0;
    was_reset = 1'b0;
    foreach (plan[index]) begin
      segment  = plan[index];
      reset_at = segment.reset_inside ? pick(20, segment.cycles - 20) : -1;
      for (int count = 0; count < segment.cycles; count++) begin
        @(negedge clk);
        if (armed) check_state();
        // segment settings take effect in its first cycle
        if (count == 0) begin
          cfg.train_check_words = 8'(segment.check_words);
          cfg.train_err_max = 8'(segment.err_max);
          cfg.train_min_ones = 16'(segment.min_ones);
          cfg.mon_window = 16'(segment.window);
          // a segment that must not lock starts from an unseeded checker
          if (segment.never_lock) force_squelch = 1'b1;
        end
        if (armed && segment.never_lock && count > APPLY_DELAY + 1) begin
          check(!locked, $sformatf("locked in segment '%s'", segment.name));
          quiet_checks++;
        end

        in_reset = count < segment.reset_cycles || (reset_at >= 0 && count - reset_at inside {0, 1});
        if (in_reset && armed && count == reset_at) resets++;
        if (!in_reset && count == 0) begin
          for (int counter = 0; counter < COUNTERS; counter++) begin
            if (segment.preset_mask[counter]) preset_counter(counter, preset_offset(counter));
          end
        end
        rst_n = !in_reset;
        drive_cycle(in_reset, count);
        if (!in_reset && was_reset && tap.valid) first_cycle_words++;

        if (in_reset) begin
          model_reset();
          armed = 1'b1;
        end else begin
          model_cycle(cycle);
        end
        #1;
        if (armed && !in_reset) check_events();
        was_reset = in_reset;
        cycle++;
      end
    end
    @(negedge clk);
    check_state();

    // coverage of the stated cases
    require(locks, "lock");
    require(losses, "lock loss");
    require(squelch_unlocks, "lock ended by a squelched word");
    require(flag_unlocks, "lock ended by a burst flag");
    require(flag_squelch_unlocks, "lock ended by a squelched flagged word");
    require(flag_group_restarts, "check group ended by a burst flag");
    require(flagged_seeds, "flagged seed word");
    require(flagged_zero_seeds, "flagged word skipped for zero seed bits");
    require(flags_ignored, "flag outside burst mode while seeded or locked");
    require(last_unlocks, "lock ended by a last word");
    require(last_group_restarts, "check group ended by a last word");
    require(last_unseeded, "last word meeting an unseeded checker");
    require(last_flagged, "flagged last word");
    require(last_squelched, "squelched last word");
    require(last_ignored_checked, "last mark outside burst mode, checked");
    require(failed_on_errors, "check group failed on errors");
    require(failed_on_ones, "check group failed on ones");
    require(zero_seeds_skipped, "seed word skipped for zero bits");
    require(windows_of_one, "window of one word");
    require(windows_longer, "window of several words");
    require(saturated_words, "saturated tap metric");
    require(unused_saturated, "saturated tap metric on an unused tap");
    require(unused_window_ends, "unused tap where a used one ends a window");
    require(long_group_losses, "lock loss in a check group over 128 words");
    for (int l = PAM4_L_MIN; l <= PAM4_L_MAX; l++) begin
      require(pam4_metrics[l], $sformatf("PAM4 tap metric at L_p = %0d", l));
    end
    require(back_to_back, "word back to back");
    require(after_gap, "word after a gap");
    require(resets, "reset in traffic");
    require(first_cycle_words, "word in the first cycle after a reset");
    require(cfg_changes, "rule change with words in flight");
    if (bank_changes < 10) $fatal(1, "too few bank rewrites");
    require(quiet_checks, "segment checked for the absence of a lock");
    for (int meet = 0; meet < MEETS; meet++) begin
      require(meets[meet], $sformatf("snapshot in the cycle of event kind %0d", meet));
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      require(saturation_reached[counter], $sformatf("saturation of counter %0d", counter));
      require(saturation_held[counter], $sformatf("event on counter %0d while saturated", counter));
      require(saturation_copied[counter], $sformatf("saturated copy of counter %0d", counter));
    end
    if (errors != 0) $fatal(1, "tb_mon: %0d errors", errors);

    $display(
        "PASS tb_mon seed=%0d cycles=%0d words=%0d applied=%0d locks=%0d losses=%0d squelch_unlocks=%0d failed_errors=%0d failed_ones=%0d zero_seeds=%0d saturated=%0d unused=%0d windows=%0d/%0d presets=%0d resets=%0d",
        seed, cycle, words_sent, words_applied, locks, losses, squelch_unlocks, failed_on_errors,
        failed_on_ones, zero_seeds_skipped, saturated_words, unused_words, windows_of_one,
        windows_longer, presets, resets, " pam4=%0d/%0d", pam4_metrics[PAM4_L_MIN],
        pam4_metrics[PAM4_L_MAX], " flag_unlocks=%0d flagged_seeds=%0d", flag_unlocks,
        flagged_seeds);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "tb_mon: watchdog expired after %0d cycles", CYCLE_LIMIT);
  end

endmodule
