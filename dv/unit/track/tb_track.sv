// =============================================================================
// tb_track.sv : tracker against a cycle model of the specification
// =============================================================================

module tb_track;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLE_LIMIT = 300_000;
  localparam int FRACTION_SCALE = 256;
  localparam int BURST_FRACTION = FRACTION_SCALE / 2;
  localparam int SAMPLE_SCALE = 1024;
  localparam int SAMPLE_MIN = -64;
  localparam int SAMPLE_MAX = 63;
  localparam int ENTRY_MIN = -256;
  localparam int ENTRY_MAX = 255;
  localparam int SHIFT_MIN = 1;
  localparam int SHIFT_MAX = 12;
  localparam int LONG_INTERVAL = 100;
  localparam int BUSY_MAX = 40;
  localparam int POOL_MAX = 8;

  // Rates are per 1,000 cycles.
  typedef struct {
    int cycles;
    int word_rate;
    int pool;               // distinct tracked patterns, 0 for all
    bit random_l;
    int shift;
    int squelch_rate;
    int unused_rate;
    int stale_rate;
    int extreme_rate;
    int near_rate;
    int host_rate;
    int operation_rate;
    int lock_min;
    int lock_max;
    int locked_write_rate;
    int busy_rate;
    int toggle_rate;
    int shift_rate;
    int interval_min;
    int interval_max;
    int interval_rate;
    int reset_rate;
    int pam4_rate;
    int switch_rate;
  } phase_t;

  typedef enum int {
    COV_SAME_PATTERN,
    COV_SUB_LSB,
    COV_CARRY,
    COV_SHIFT_1,
    COV_SHIFT_12,
    COV_SAMPLE_MIN,
    COV_SAMPLE_MAX,
    COV_ENTRY_MIN,
    COV_ENTRY_MAX,
    COV_SHORT_L,
    COV_PAM4_SHORT,
    COV_PAM4_LONG,
    COV_PAM4_AFTER_NRZ,
    COV_WRITE_BEFORE,
    COV_WRITE_TWO_BEFORE,
    COV_WRITE_SAME,
    COV_WRITE_AFTER,
    COV_UPDATE_BEFORE,
    COV_UPDATE_TWO_BEFORE,
    COV_STALE,
    COV_SQUELCHED,
    COV_UNUSED,
    COV_UNUSED_AFTER_UPDATE,
    COV_UNUSED_INTERVAL_END,
    COV_TRAINER_BUSY,
    COV_STAGING,
    COV_SERVE,
    COV_HOST,
    COV_LOCKED,
    COV_REQUEST,
    COV_REQUEST_STAGING,
    COV_REQUEST_TRAINER,
    COV_REQUEST_CLEAN,
    COV_INTERVAL_1,
    COV_INTERVAL_LONG,
    COV_INTERVAL_LOWERED,
    COV_ENABLE_OFF,
    COV_RESET_MID,
    COV_FIRST_AFTER_RESET,
    COV_RELOAD,
    COV_RELOAD_DISCARDS,
    COV_READ_IN_RELOAD,
    COV_RELOAD_THEN_UPDATE,
    COV_RELOAD_REQUEST_PENDING,
    COV_RELOAD_BURST,
    COV_RELOAD_CONTINUOUS,
    COV_WRITE_BURST,
    COV_UPDATE_AFTER_BURST_WRITE,
    COV_COUNT
  } cover_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int          errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_track: watchdog expired at cycle %0d", cycle);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  cfg_t               cfg;
  tap_t               tap;
  table_info_t        table_info;
  logic               trainer_idle;
  logic               reload;
  table_t       [1:0] banks;
  logic               staging;
  logic               serve;
  table_write_t       table_write;
  table_write_t       track_write;
  logic               applied;
  logic               commit_request;

  eru_track u_track (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_tap           (tap),
      .i_table_info    (table_info),
      .i_train_hold    (!trainer_idle),
      .i_reload        (reload),
      .i_banks         (banks),
      .i_staging       (staging),
      .i_serve         (serve),
      .i_table_write   (table_write),
      .o_write         (track_write),
      .i_applied       (applied),
      .o_commit_request(commit_request)
  );

  // ===========================================================================
  // Sequencer and host
  // ===========================================================================

  // Driven at the falling edge for the cycle that follows
  logic         locked;
  logic         operation_due;
  logic         pend_track;
  table_write_t host_write;
  table_write_t locked_write;

  logic         host_done;
  logic         serve_track;

  assign host_done = host_write.valid && !locked;
  assign serve = !locked && !host_write.valid
      && (operation_due || pend_track || (commit_request && !staging));
  assign serve_track = serve && !operation_due;
  assign applied = track_write.valid && !locked && !host_done && !staging && !serve;

  always_comb begin
    table_write = '0;
    if (locked_write.valid) table_write = locked_write;
    else if (host_done) table_write = host_write;
    else if (applied) table_write = track_write;
  end

  // Sequencer state, updated at the rising edge
  int     lock_left;
  int     lock_next;
  bit     env_staging;
  bit     env_pend_track;
  bit     env_operation;
  bit     env_switch;
  epoch_t env_epoch;

  task automatic environment_reset();
    lock_left      = 0;
    env_staging    = 1'b0;
    env_pend_track = 1'b0;
    env_operation  = 1'b0;
    env_switch     = 1'b0;
    env_epoch      = '0;
  endtask

  task automatic environment_step();
    bit staging_next;
    bit want_track;
    staging_next = env_staging || host_done;
    if (serve && !serve_track) staging_next = 1'b0;
    want_track = pend_track || (commit_request && !staging);
    env_pend_track = serve_track ? pend_track && commit_request : want_track;
    if (staging_next) env_pend_track = 1'b0;
    env_staging   = staging_next;
    env_operation = operation_due && !(serve && !serve_track);
    // A burst switch writes the prefetched table into the shadow and swaps
    // it in, and the tracker reloads in the copy cycle.
    if (serve) begin
      env_epoch  = env_epoch + 1'b1;
      lock_left  = lock_next;
      env_switch = urandom_chance(phase_now.switch_rate);
      if (env_switch) begin
        for (int p = 0; p < PATTERNS; p++) banks[env_epoch[0]][p] = {pick_entry(), pick_entry()};
      end
    end else if (lock_left > 0) begin
      lock_left--;
    end
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================

  int     estimate       [PATTERNS] [PHASES];
  bit     word_valid;
  bit     word_enable;
  bit     word_squelched;
  bit     word_unused;
  epoch_t word_epoch;
  mode_t  word_mode;
  int     word_l;
  int     word_pattern;
  int     word_samples   [  PHASES];
  int     count;
  bit     end_1;
  bit     end_2;
  longint last_apply;
  longint last_serve;
  int     reset_age;
  int     reload_age;
  int     fraction;
  bit     burst_written  [PATTERNS];
  longint now;
  bit     reset_seen;

  // Pattern width of a word, in bits
  function automatic int width_of(mode_t mode, int l);
    return (mode == MODE_PAM4) ? 2 * l + 2 : l + 1;
  endfunction

  // Writes of the last two cycles, for cover points
  bit write_seen   [        2];
  int write_pattern[        2];
  bit write_track  [        2];
  bit write_pam4   [        2];

  int covered      [COV_COUNT];
  int updates;
  int requests;

  function automatic int reset_entry(int pattern);
    int ones;
    ones = 0;
    for (int i = 1; i <= 3; i++) ones += (pattern >> (L_MAX - i)) & 1;
    return -192 + 128 * ones;
  endfunction

  task automatic model_reset();
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        estimate[pattern][phase] = reset_entry(pattern) * FRACTION_SCALE;
      end
    end
    word_valid = 1'b0;
    count      = 0;
    end_1      = 1'b0;
    end_2      = 1'b0;
    last_apply = -1;
    last_serve = -1;
    reset_age  = 0;
    reload_age = 2;
    write_seen = '{default: 1'b0};
    foreach (burst_written[p]) burst_written[p] = 1'b0;
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", now, message);
    end
  endtask

  task automatic hit(input cover_t point, input bit condition);
    if (condition) covered[point]++;
  endtask

  task automatic model_cycle();
    bit     tracking_word;
    bit     expect_valid;
    bit     expect_request;
    bit     dirty;
    bit     apply;
    bit     other_write;
    bit     ended;
    bit     sub_lsb;
    bit     carry;
    bit     sample_min;
    bit     sample_max;
    bit     entry_min;
    bit     entry_max;
    int     pattern;
    int     shift;
    int     interval;
    int     current        [PHASES];
    int     step           [PHASES];
    int     updated        [PHASES];
    entry_t expect_entry;

    // Candidate update of the word output one cycle ago, offered in a reload
    // cycle too, where the lock discards it
    tracking_word = word_valid && word_enable && !word_squelched && !word_unused;
    expect_valid = tracking_word && word_epoch == table_info.active_epoch && trainer_idle;
    pattern = word_pattern >> (L_MAX + 1 - width_of(word_mode, word_l));
    shift = int'(cfg.track_shift);
    for (int phase = 0; phase < PHASES; phase++) begin
      current[phase] = estimate[pattern][phase];
      step[phase] = (SAMPLE_SCALE * word_samples[phase] - current[phase]) >>> shift;
      updated[phase] = current[phase] + step[phase];
      expect_entry[phase] = rep_t'(updated[phase] >>> 8);
    end

    check(track_write.valid === expect_valid, $sformatf(
          "candidate valid %b, expected %b", track_write.valid, expect_valid));
    if (expect_valid && track_write.valid) begin
      check(track_write.src == SRC_TRACK, "candidate source is not the tracker");
      check(track_write.pattern == pattern_t'(pattern), $sformatf(
            "candidate pattern %0d, expected %0d", track_write.pattern, pattern));
      check(track_write.entry === expect_entry, $sformatf(
            "pattern %0d entries %0d %0d, expected %0d %0d (shift %0d)",
            pattern,
            track_write.entry[0],
            track_write.entry[1],
            expect_entry[0],
            expect_entry[1],
            shift
            ));
    end

    apply = expect_valid && !locked && !host_done && !staging && !serve;
    other_write = table_write.valid && table_write.src != SRC_TRACK;
    check(applied === apply, "applied differs from the model");

    // Commit request of the word output two cycles ago
    dirty = last_apply > last_serve;
    expect_request = end_2 && dirty && !staging && trainer_idle;
    check(commit_request === expect_request, $sformatf(
          "commit request %b, expected %b", commit_request, expect_request));

    // Cover points
    sub_lsb = 1'b0;
    carry = 1'b0;
    sample_min = 1'b0;
    sample_max = 1'b0;
    entry_min = 1'b0;
    entry_max = 1'b0;
    for (int phase = 0; phase < PHASES; phase++) begin
      if (updated[phase] != current[phase] && (updated[phase] >>> 8) == (current[phase] >>> 8)) begin
        sub_lsb = 1'b1;
      end
      if (step[phase] > -FRACTION_SCALE && step[phase] < FRACTION_SCALE
          && (updated[phase] >>> 8) != (current[phase] >>> 8)) begin
        carry = 1'b1;
      end
      sample_min |= word_samples[phase] == SAMPLE_MIN;
      sample_max |= word_samples[phase] == SAMPLE_MAX;
      entry_min |= (current[phase] >>> 8) == ENTRY_MIN || (updated[phase] >>> 8) == ENTRY_MIN;
      entry_max |= (current[phase] >>> 8) == ENTRY_MAX || (updated[phase] >>> 8) == ENTRY_MAX;
    end

    hit(COV_SAME_PATTERN, apply && write_seen[0] && write_track[0] && write_pattern[0] == pattern);
    hit(COV_SUB_LSB, apply && sub_lsb);
    hit(COV_CARRY, apply && carry);
    hit(COV_SHIFT_1, apply && shift == 1);
    hit(COV_SHIFT_12, apply && shift == 12);
    hit(COV_SAMPLE_MIN, apply && sample_min);
    hit(COV_SAMPLE_MAX, apply && sample_max);
    hit(COV_ENTRY_MIN, apply && entry_min);
    hit(COV_ENTRY_MAX, apply && entry_max);
    hit(COV_SHORT_L, apply && word_mode == MODE_NRZ && word_l < L_MAX);
    hit(COV_PAM4_SHORT, apply && word_mode == MODE_PAM4 && word_l == PAM4_L_MIN);
    hit(COV_PAM4_LONG, apply && word_mode == MODE_PAM4 && word_l == PAM4_L_MAX);
    hit(COV_PAM4_AFTER_NRZ,
        apply && word_mode == MODE_PAM4 && write_seen[0] && write_track[0] && !write_pam4[0]
        && write_pattern[0] == pattern);
    hit(COV_WRITE_BEFORE,
        expect_valid && write_seen[0] && !write_track[0] && write_pattern[0] == pattern);
    hit(COV_WRITE_TWO_BEFORE,
        expect_valid && write_seen[1] && !write_track[1] && write_pattern[1] == pattern);
    hit(COV_WRITE_SAME, expect_valid && other_write && int'(table_write.pattern) == pattern);
    hit(COV_WRITE_AFTER,
        other_write && write_seen[0] && write_track[0]
        && int'(table_write.pattern) == write_pattern[0]);
    hit(COV_UPDATE_BEFORE,
        expect_valid && write_seen[0] && write_track[0] && write_pattern[0] == pattern);
    hit(COV_UPDATE_TWO_BEFORE,
        expect_valid && write_seen[1] && write_track[1] && write_pattern[1] == pattern);
    hit(COV_STALE, tracking_word && trainer_idle && word_epoch != table_info.active_epoch);
    hit(COV_SQUELCHED, word_valid && word_enable && word_squelched);
    hit(COV_UNUSED,
        word_valid && word_enable && !word_squelched && word_unused
        && word_epoch == table_info.active_epoch && trainer_idle);
    hit(COV_UNUSED_AFTER_UPDATE,
        word_valid && word_enable && !word_squelched && word_unused
        && write_seen[0] && write_track[0] && write_pattern[0] == pattern);
    hit(COV_TRAINER_BUSY, tracking_word && word_epoch == table_info.active_epoch && !trainer_idle);
    hit(COV_STAGING, expect_valid && staging);
    hit(COV_SERVE, expect_valid && serve);
    hit(COV_HOST, expect_valid && host_done);
    hit(COV_LOCKED, expect_valid && locked);
    hit(COV_REQUEST, expect_request);
    hit(COV_REQUEST_STAGING, end_2 && dirty && staging);
    hit(COV_REQUEST_TRAINER, end_2 && dirty && !staging && !trainer_idle);
    hit(COV_REQUEST_CLEAN, end_2 && !dirty);
    hit(COV_RESET_MID, !rst_n && (word_valid || count > 0 || end_1 || dirty));
    hit(COV_FIRST_AFTER_RESET, expect_valid && reset_age == 1);
    hit(COV_RELOAD, reload);
    hit(COV_RELOAD_DISCARDS,
        reload && tracking_word && word_epoch == table_info.active_epoch && trainer_idle);
    hit(COV_READ_IN_RELOAD, reload && tap.valid && cfg.track_enable && tap.tag.squelch == '0);
    hit(COV_RELOAD_THEN_UPDATE, apply && reload_age == 1);
    hit(COV_RELOAD_REQUEST_PENDING, reload && (pend_track || last_apply > last_serve));
    hit(COV_RELOAD_BURST, reload && cfg.burst_enable);
    hit(COV_RELOAD_CONTINUOUS, reload && !cfg.burst_enable);
    hit(COV_WRITE_BURST, other_write && !reload && cfg.burst_enable);
    hit(COV_UPDATE_AFTER_BURST_WRITE, apply && burst_written[pattern]);
    if (apply) updates++;
    if (expect_request) requests++;

    // State at the end of the cycle
    if (!rst_n) begin
      model_reset();
      environment_reset();
    end else begin
      write_seen[1]    = write_seen[0];
      write_pattern[1] = write_pattern[0];
      write_track[1]   = write_track[0];
      write_pam4[1]    = write_pam4[0];
      write_seen[0]    = apply || other_write;
      write_pattern[0] = apply ? pattern : int'(table_write.pattern);
      write_track[0]   = apply;
      write_pam4[0]    = apply && word_mode == MODE_PAM4;

      // In burst mode an estimate set from an entry takes half a step.
      fraction = cfg.burst_enable ? BURST_FRACTION : 0;
      if (reload) begin
        for (int p = 0; p < PATTERNS; p++) begin
          for (int phase = 0; phase < PHASES; phase++) begin
            estimate[p][phase] = int'(banks[table_info.bank][p][phase]) * FRACTION_SCALE + fraction;
          end
          burst_written[p] = cfg.burst_enable;
        end
        reload_age = 0;
      end else if (apply) begin
        for (int phase = 0; phase < PHASES; phase++) estimate[pattern][phase] = updated[phase];
        burst_written[pattern] = 1'b0;
        last_apply = now;
      end else if (other_write) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          estimate[table_write.pattern][phase] =
              int'(table_write.entry[phase]) * FRACTION_SCALE + fraction;
        end
        burst_written[table_write.pattern] = cfg.burst_enable;
      end
      reload_age++;
      if (serve) last_serve = now;

      // An INTERVAL written below the running count ends the interval on
      // the next word.
      ended = 1'b0;
      interval = int'(cfg.track_interval);
      hit(COV_ENABLE_OFF, !cfg.track_enable && count > 0);
      if (!cfg.track_enable) begin
        count = 0;
      end else if (tap.valid) begin
        hit(COV_INTERVAL_LOWERED, count + 1 > interval);
        count++;
        if (count >= interval) begin
          ended = 1'b1;
          count = 0;
          hit(COV_UNUSED_INTERVAL_END, tap.tag.squelch == '0 && tap.tag.tap_unused);
          hit(COV_INTERVAL_1, interval == 1);
          hit(COV_INTERVAL_LONG, interval >= LONG_INTERVAL);
        end
      end
      end_2 = end_1;
      end_1 = ended;

      word_valid = tap.valid;
      word_enable = cfg.track_enable;
      word_squelched = tap.tag.squelch != '0;
      word_unused = tap.tag.tap_unused;
      word_epoch = tap.tag.epoch;
      word_mode = tap.tag.mode;
      word_l = int'(tap.tag.l);
      word_pattern = int'(tap.pattern);
      for (int phase = 0; phase < PHASES; phase++) begin
        word_samples[phase] = int'(tap.tag.tap_samples[phase]);
      end

      reset_age++;
      environment_step();
    end
  endtask

  // Nothing is known before the first reset edge.
  always @(posedge clk) begin
    now = longint'(cycle);
    if (reset_seen) begin
      model_cycle();
    end else if (!rst_n) begin
      reset_seen = 1'b1;
      model_reset();
      environment_reset();
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  phase_t phase_now;
  int     reset_left;
  int     busy_left;
  int     pool_values[POOL_MAX];

  // A pool value wider than the pattern keeps its low bits.
  function automatic int pick_pattern(int width);
    if (phase_now.pool == 0) return $urandom_range((2 ** width) - 1);
    return pool_values[$urandom_range(phase_now.pool-1)] % (2 ** width);
  endfunction

  function automatic rep_t pick_entry();
    if (urandom_chance(phase_now.extreme_rate))
      return $urandom_range(1) != 0 ? rep_t'(ENTRY_MAX) : rep_t'(ENTRY_MIN);
    return rep_t'($urandom_range((2 ** REP_W) - 1));
  endfunction

  function automatic sample_t pick_sample(int pattern, int phase);
    int value;
    if (urandom_chance(phase_now.extreme_rate)) begin
      value = $urandom_range(1) != 0 ? SAMPLE_MAX : SAMPLE_MIN;
    end else if (urandom_chance(phase_now.near_rate)) begin
      value = (estimate[pattern][phase] >>> 10) + $urandom_range(2) - 1;
      if (value < SAMPLE_MIN) value = SAMPLE_MIN;
      if (value > SAMPLE_MAX) value = SAMPLE_MAX;
    end else begin
      value = $urandom_range(SAMPLE_MAX - SAMPLE_MIN) + SAMPLE_MIN;
    end
    return sample_t'(value);
  endfunction

  function automatic int pick_shift();
    case ($urandom_range(
        2
    ))
      0: return SHIFT_MIN;
      1: return SHIFT_MAX;
      default: return $urandom_range(SHIFT_MAX - SHIFT_MIN) + SHIFT_MIN;
    endcase
  endfunction

  function automatic int pick_interval();
    return $urandom_range(phase_now.interval_max - phase_now.interval_min) + phase_now.interval_min;
  endfunction

  task automatic start_phase(input phase_t phase, input int seed);
    int l_pool;
    phase_now = phase;
    seed_urandom(seed);
    l_pool = phase.random_l ? L_MIN : L_MAX;
    for (int i = 0; i < POOL_MAX; i++) pool_values[i] = $urandom_range((2 ** (l_pool + 1)) - 1);
    cfg.track_enable   = 1'b1;
    cfg.track_shift    = 4'(phase.shift);
    cfg.track_interval = 16'(pick_interval());
    cfg.burst_enable   = phase.switch_rate > 0;
  endtask

  task automatic drive_word();
    mode_t mode;
    int l;
    int width;
    int pattern;
    epoch_t epoch;
    tap = '0;
    if (!urandom_chance(phase_now.word_rate)) return;
    mode = urandom_chance(phase_now.pam4_rate) ? MODE_PAM4 : MODE_NRZ;
    if (mode == MODE_NRZ && !phase_now.random_l) l = L_MAX;
    else l = urandom_l(mode);
    width   = width_of(mode, l);
    pattern = pick_pattern(phase_now.random_l ? L_MIN + 1 : width);
    epoch   = env_epoch;
    if (urandom_chance(phase_now.stale_rate)) epoch = env_epoch - epoch_t'($urandom_range(1, 3));
    tap.valid = 1'b1;
    tap.tag.valid = 1'b1;
    tap.tag.bank = epoch[0];
    tap.tag.epoch = epoch;
    tap.tag.mode = mode;
    tap.tag.l = l_t'(l);
    if (urandom_chance(phase_now.squelch_rate)) tap.tag.squelch = squelch_t'($urandom_range(1, 31));
    tap.tag.tap_pos = SYMBOL_W'($urandom);
    tap.tag.tap_unused = urandom_chance(phase_now.unused_rate);
    for (int phase = 0; phase < PHASES; phase++) begin
      tap.tag.tap_samples[phase] = pick_sample(pattern, phase);
    end
    tap.tag.seq = seq_t'($urandom);
    tap.decisions = {(SYMBOLS / 32) {$urandom}};
    tap.previous = L_MAX'($urandom);
    tap.pattern = pattern_t
        '((pattern << (PATTERN_W - width)) | ($urandom_range((2 ** (PATTERN_W - width)) - 1)));
  endtask

  task automatic drive_cycle();
    if (reset_left == 0 && urandom_chance(phase_now.reset_rate)) reset_left = $urandom_range(1, 3);
    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;

    host_write    = '0;
    locked_write  = '0;
    operation_due = 1'b0;
    lock_next     = $urandom_range(phase_now.lock_max - phase_now.lock_min) + phase_now.lock_min;

    if (!rst_n) begin
      tap          = '0;
      reload       = 1'b0;
      locked       = 1'b0;
      staging      = 1'b0;
      pend_track   = 1'b0;
      trainer_idle = 1'b1;
      busy_left    = 0;
      return;
    end

    // Configuration
    if (urandom_chance(phase_now.toggle_rate)) cfg.track_enable = !cfg.track_enable;
    if (urandom_chance(phase_now.shift_rate)) cfg.track_shift = 4'(pick_shift());
    if (urandom_chance(phase_now.interval_rate)) cfg.track_interval = 16'(pick_interval());
    if (phase_now.switch_rate > 0 && urandom_chance(phase_now.toggle_rate))
      cfg.burst_enable = !cfg.burst_enable;

    // Trainer
    if (busy_left == 0 && urandom_chance(phase_now.busy_rate))
      busy_left = $urandom_range(1, BUSY_MAX);
    trainer_idle = busy_left == 0;
    if (busy_left > 0) busy_left--;

    // Sequencer and host
    locked = lock_left > 0;
    reload = lock_left == 1 && env_switch;
    staging = env_staging;
    pend_track = env_pend_track;
    table_info.active_epoch = env_epoch;
    table_info.bank = env_epoch[0];
    table_info.shadow_epoch = env_epoch;
    operation_due = env_operation || urandom_chance(phase_now.operation_rate);
    if (!locked && urandom_chance(phase_now.host_rate)) begin
      host_write.valid   = 1'b1;
      host_write.src     = SRC_HOST;
      host_write.pattern = pattern_t'(pick_pattern(PATTERN_W));
      host_write.entry   = {pick_entry(), pick_entry()};
    end
    if (locked && !reload && urandom_chance(phase_now.locked_write_rate)) begin
      locked_write.valid   = 1'b1;
      locked_write.src     = $urandom_range(1) != 0 ? SRC_SEQUENCER : SRC_TRAIN;
      locked_write.pattern = pattern_t'($urandom_range(PATTERNS - 1));
      locked_write.entry   = {pick_entry(), pick_entry()};
    end

    drive_word();
  endtask

  task automatic run_phase(input phase_t phase, input string name, input int seed);
    $display("tb_track: %s", name);
    @(negedge clk);
    start_phase(phase, seed);
    for (int i = 0; i < phase.cycles; i++) begin
      drive_cycle();
      @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int PHASE_COUNT = 10;
  localparam int KNOB_COUNT = 24;
  localparam string PHASE_NAMES[PHASE_COUNT] = '{
      "reset table",
      "fractions",
      "extremes",
      "races",
      "long intervals",
      "random L",
      "resets",
      "unused taps",
      "PAM4 words",
      "burst switches"
  };

  // verilog_format: off
  localparam int PLAN[PHASE_COUNT][KNOB_COUNT] = '{
  //   cycles  word pool  L shift squelch unused stale extreme near host  op lock  lock locked busy toggle shift interval interval interval reset  PAM4 switch
  //                                                                         min   max  write               change   min      max   change
    '{   3000,  500,   0, 0,  12,     0,     0,    0,      0,   0,   0,   0,   1,    1,     0,   0,     0,     0,   256,     256,       0,    0,    0,     0},
    '{   6000,  900,   2, 0,  12,     0,     0,    0,      0, 800,   5,   2,   2,    8,     0,   0,     0,     5,     8,      64,       2,    0,    0,     0},
    '{   6000,  900,   3, 0,   1,     0,     0,    0,    400,   0,  40,   5,   1,    6,   300,   0,     0,    30,     4,      32,       5,    0,    0,     0},
    '{  30000,  900,   2, 0,   6,    80,    20,   60,     50, 300,  80,  20,   1,    8,   400,  10,     5,    20,     1,       8,      20,    0,    0,     0},
    '{  30000,  950,   8, 0,   4,    20,     5,   10,     20, 200,   3,   3,  40,   42,   200,   2,     1,     5,   100,     400,       2,    0,    0,     0},
    '{  20000,  800,   3, 1,   5,    50,    20,   50,     50, 300,  40,  10,   1,   10,   300,  10,     5,    20,     1,      40,      10,    0,    0,     0},
    '{  30000,  850,   2, 0,   3,    50,    20,   50,     50, 300,  50,  10,   1,   10,   300,  10,     5,    20,     1,      20,      10,    4,    0,     0},
    '{  10000,  900,   2, 0,   2,    20,   500,   10,      0, 300,  10,   5,   1,    8,   100,   5,     0,    10,     1,       4,      20,    0,    0,     0},
    '{  20000,  850,   3, 1,   4,    30,    20,   30,     30, 300,  40,  10,   1,   10,   300,  10,     5,    20,     1,      40,      10,    2,  500,     0},
    '{  30000,  900,   3, 1,   4,    30,    20,   30,     30, 300,  20,  20,   2,   12,   300,  10,     5,    20,     1,      20,      10,    2,  200,   600}
  };
  // verilog_format: on

  function automatic phase_t plan_row(int row);
    phase_t phase;
    phase.cycles            = PLAN[row][0];
    phase.word_rate         = PLAN[row][1];
    phase.pool              = PLAN[row][2];
    phase.random_l          = PLAN[row][3] != 0;
    phase.shift             = PLAN[row][4];
    phase.squelch_rate      = PLAN[row][5];
    phase.unused_rate       = PLAN[row][6];
    phase.stale_rate        = PLAN[row][7];
    phase.extreme_rate      = PLAN[row][8];
    phase.near_rate         = PLAN[row][9];
    phase.host_rate         = PLAN[row][10];
    phase.operation_rate    = PLAN[row][11];
    phase.lock_min          = PLAN[row][12];
    phase.lock_max          = PLAN[row][13];
    phase.locked_write_rate = PLAN[row][14];
    phase.busy_rate         = PLAN[row][15];
    phase.toggle_rate       = PLAN[row][16];
    phase.shift_rate        = PLAN[row][17];
    phase.interval_min      = PLAN[row][18];
    phase.interval_max      = PLAN[row][19];
    phase.interval_rate     = PLAN[row][20];
    phase.reset_rate        = PLAN[row][21];
    phase.pam4_rate         = PLAN[row][22];
    phase.switch_rate       = PLAN[row][23];
    return phase;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    int missed;
    seed = plusarg_seed();
    errors = 0;
    cycle = 0;
    updates = 0;
    requests = 0;
    covered = '{default: 0};
    reset_left = 0;
    reset_seen = 1'b0;
    busy_left = 0;
    lock_next = 1;
    cfg = '0;
    tap = '0;
    table_info = '0;
    trainer_idle = 1'b1;
    reload = 1'b0;
    banks = '0;
    staging = 1'b0;
    locked = 1'b0;
    pend_track = 1'b0;
    operation_due = 1'b0;
    host_write = '0;
    locked_write = '0;
    environment_reset();
    model_reset();

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int row = 0; row < PHASE_COUNT; row++)
    run_phase(plan_row(row), PHASE_NAMES[row], seed * 100 + row);

    missed = 0;
    for (cover_t point = cover_t'(0); point < COV_COUNT; point = cover_t'(point + 1)) begin
      $display("tb_track: cover %-22s %0d", point.name(), covered[point]);
      if (covered[point] == 0) begin
        missed++;
        $display("ERROR cover point %s not reached", point.name());
      end
    end
    if (errors != 0 || missed != 0) begin
      $fatal(1, "tb_track: %0d errors, %0d cover points missed", errors, missed);
    end
    $display("PASS tb_track (%0d cycles, seed %0d, %0d updates, %0d requests)", cycle, seed,
             updates, requests);
    $finish;
  end

endmodule
