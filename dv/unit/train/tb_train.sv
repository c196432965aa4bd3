// =============================================================================
// tb_train.sv : trainer against its reference model
// =============================================================================

module tb_train;
  import eru_pkg::*;
  import train_model_pkg::*;
  import train_stimulus_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLE_LIMIT = 1_200_000;
  localparam int FULL_COUNT = 262_144;
  localparam int SOAK_ROUNDS = 60;

  // Lock rule at this build's word size: 4 words of SYMBOLS bits, as the
  // register defaults are at the shipped size
  localparam int CHECK_DEFAULT = 4;
  localparam int ERR_DEFAULT = SYMBOLS;
  localparam int ONES_DEFAULT = SYMBOLS;
  localparam int ERRORS_LOW = SYMBOLS / 64;
  localparam int ERRORS_HIGH = SYMBOLS / 2;

  // A divide, the longest grant delay and an install
  localparam int LOAD_CYCLES = DIVIDE_CYCLES + INSTALL_CYCLES + 300;

  typedef enum int {
    AT_IDLE,
    AT_LOCK,
    AT_GROUP,
    AT_ACCUMULATE,
    AT_DIVIDE,
    AT_WAITING,
    AT_GRANT,
    AT_DRAIN,
    AT_DONE,
    AT_COUNT
  } moment_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  cfg_t          cfg;
  logic          retrain;
  mode_t         target_mode;
  logic          mode_restart;
  tap_t          tap;
  table_info_t   table_info;
  logic          load_request;
  logic          load_grant;
  logic          load_done;
  train_result_t result;
  train_status_t status;
  logic          track_hold;
  irq_t          events;

  eru_train u_train (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_retrain     (retrain),
      .i_target_mode (target_mode),
      .i_mode_restart(mode_restart),
      .i_tap         (tap),
      .i_table_info  (table_info),
      .o_load_request(load_request),
      .i_load_grant  (load_grant),
      .i_load_done   (load_done),
      .o_result      (result),
      .o_status      (status),
      .o_track_hold  (track_hold),
      .o_events      (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned  seed = 1;
  word_source   source;

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================

  settings_t    settings;
  stimulus_t    queued               [$];

  int           grant_low;
  int           grant_high;
  bit           grant_hold;
  bit           retrain_with_grant;
  int           retrain_after_grant;
  bit           retrain_at_done;
  bit           retrain_request;
  bit           mode_retrain_request;
  int           reset_left;

  // burst mode
  bit           burst_enable;
  bit           burst_words;
  bit           burst_level;
  bit           level_churn;
  profile_tag_t active_profile;

  function automatic void default_knobs();
    settings.count       = 300;
    settings.check_words = CHECK_DEFAULT;
    settings.err_max     = ERR_DEFAULT;
    settings.min_ones    = ONES_DEFAULT;
    settings.timeout     = 4096;
    source.defaults();
    grant_low           = 0;
    grant_high          = 20;
    grant_hold          = 1'b0;
    retrain_with_grant  = 1'b0;
    retrain_after_grant = -1;
    retrain_at_done     = 1'b0;
    level_churn         = 1'b0;
  endfunction

  // ===========================================================================
  // Line and words
  // ===========================================================================

  bit [SYMBOLS-1:0] last_bits;
  int               words_since_reset;

  function automatic pattern_t decided_pattern(bit [SYMBOLS-1:0] bits, int newest);
    pattern_t pattern = '0;
    for (int j = 0; j <= L_MAX; j++) begin
      int k = newest - j;
      pattern[L_MAX-j] = (k >= 0) ? bits[k] : last_bits[SYMBOLS+k];
    end
    return pattern;
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  table_t tables      [2];
  level_t levels      [2];
  bit     active_bank;
  mode_t  active_mode;
  l_t     active_l;

  // References of a bank, at the ends of their ranges now and then
  function automatic level_t random_level();
    level_t level;
    level.mean = rep_t'(source.next_random());
    level.dev  = dev_t'(source.next_random());
    if (source.chance(10)) level.mean = rep_t'(source.pick_end(-256, 255));
    if (source.chance(10)) level.dev = dev_t'(source.pick_end(0, 511));
    return level;
  endfunction

  // Fresh tables at another L of the active mode, as an L change leaves
  // them. The mode changes only through a mode change below.
  function automatic void new_tables(int l);
    tables[0]   = source.random_table();
    tables[1]   = source.random_table();
    levels[0]   = random_level();
    levels[1]   = random_level();
    active_bank = source.pick(0, 1) != 0;
    active_l    = l_t'(l);
  endfunction

  // The install as the sequencer makes it: counted patterns from the
  // buffer, the others from the active bank, with the buffer's references
  function automatic void install_result();
    for (int q = 0; q < PATTERNS; q++) begin
      tables[!active_bank][q] = result.counted[q] ? result.entries[q] : tables[active_bank][q];
    end
    levels[!active_bank] = result.level;
  endfunction

  // A profile tag other than the given one, held or not
  function automatic profile_tag_t other_profile(profile_tag_t profile);
    profile_tag_t other;
    do begin
      other.valid = source.chance(80);
      other.index = profile_t'(source.next_random());
    end while (other == profile);
    return other;
  endfunction

  function automatic profile_tag_t held_profile();
    profile_tag_t held;
    held.valid = 1'b1;
    held.index = profile_t'(source.next_random());
    return held;
  endfunction

  // The next L of the mode after l, wrapping round
  function automatic int other_l(mode_t mode, int l);
    if (mode == MODE_PAM4) return (l == PAM4_L_MAX) ? PAM4_L_MIN : l + 1;
    return (l == L_MAX) ? L_MIN : l + 1;
  endfunction

  // ===========================================================================
  // Mode change
  // ===========================================================================

  // The sequencer serves a requested mode change in cycle s once no load is
  // running, ahead of a waiting load. The target mode and the restart follow
  // in s + 1, the swap is in s + 64, the shadow stays locked to the unlock,
  // and the first words decoded in the new mode reach the trainer about a
  // pipeline latency after the swap.
  localparam int MODE_SWAP = 64;
  localparam int MODE_BUSY = 106;
  localparam int MODE_WORDS = MODE_SWAP + 2 + 37;

  bit         mode_request;
  bit         mode_with_retrain;
  mode_t      mode_new;
  int         mode_new_l;
  bit         mode_running;
  int         mode_serve;
  mode_t      line_mode;
  int         mode_changes;
  int         mode_retrains_in_serve;
  int         mode_retrains_during;
  int         shadow_bank_words;
  int         levels_changed;

  // ===========================================================================
  // Cycle
  // ===========================================================================

  train_model model;
  int         cycle;
  bit         checking;
  int         request_cycles;
  int         grant_delay;
  bit         load_running;
  int         load_start;
  word_t      presented;
  bit         present_now;

  // coverage
  int         retrains_at            [AT_COUNT];
  int         resets_in              [AT_COUNT];
  int         back_to_back;
  int         gaps;
  int         grants_at_once;
  int         full_runs;
  int         results_seen;
  int         tap_last_cycle = -10;
  int         requests_held;

  function automatic moment_t moment(bit grant);
    case (model.state)
      TRAIN_IDLE: return AT_IDLE;
      TRAIN_LOCK: return model.seeded ? AT_GROUP : AT_LOCK;
      TRAIN_ACCUMULATE: return AT_ACCUMULATE;
      default: begin
        if (!model.served) begin
          if (grant) return AT_GRANT;
          return model.complete(cycle) ? AT_WAITING : AT_DIVIDE;
        end
        if (load_done) return AT_DONE;
        return AT_DRAIN;
      end
    endcase
  endfunction

  function automatic void drive();
    stimulus_t word;
    bit        have = 1'b0;
    bit        serve_mode = 1'b0;

    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;

    cfg                   = '0;
    cfg.train_count       = 19'(settings.count);
    cfg.train_check_words = 8'(settings.check_words);
    cfg.train_err_max     = 8'(settings.err_max);
    cfg.train_min_ones    = 16'(settings.min_ones);
    cfg.train_timeout     = 16'(settings.timeout);
    cfg.next_l            = l_t'(source.pick(0, 7));
    cfg.track_shift       = 4'(source.next_random());
    cfg.burst_enable      = burst_enable;
    cfg.burst_level       = burst_level;

    // A bank's references change behind words already tagged with it.
    if (level_churn && source.chance(5)) begin
      levels[source.pick(0, 1)] = random_level();
      levels_changed++;
    end

    retrain         = retrain_request;
    retrain_request = 1'b0;

    // mode change in progress
    mode_restart    = 1'b0;
    if (rst_n && mode_running) begin
      if (cycle == mode_serve + 1) begin
        mode_restart = 1'b1;
        if (mode_retrain_request) retrain = 1'b1;
        mode_retrain_request = 1'b0;
      end
      if (cycle == mode_serve + MODE_SWAP + 1) begin
        tables[!active_bank] = source.random_table();
        levels[!active_bank] = random_level();
        active_bank          = !active_bank;
        active_mode          = mode_new;
        active_l             = l_t'(mode_new_l);
      end
      if (cycle == mode_serve + MODE_WORDS) line_mode = mode_new;
      if (cycle == mode_serve + MODE_BUSY) mode_running = 1'b0;
    end
    target_mode = mode_running ? mode_new : active_mode;

    // word
    tap         = '0;
    present_now = 1'b0;
    if (source.chance(source.word_rate)) begin
      if (queued.size() > 0) begin
        word = queued.pop_front();
        have = 1'b1;
      end else if (source.stream) begin
        word = source.stream_word();
        have = 1'b1;
      end
    end
    // A PAM4 tap is symbol n mod 64, whose newest bit is 2T + 1.
    if (have) begin
      mode_t mode = word.other_mode ? mode_t'(!line_mode) : line_mode;
      int    symbol = words_since_reset % ((mode == MODE_PAM4) ? SYMBOLS / 2 : SYMBOLS);
      int    newest = (mode == MODE_PAM4) ? 2 * symbol + 1 : symbol;
      bit    burst = burst_words && !word.continuous;
      tap.valid               = 1'b1;
      tap.tag.valid           = 1'b1;
      tap.tag.bank            = word.shadow_bank ? !active_bank : active_bank;
      tap.tag.epoch           = epoch_t'(source.next_random());
      tap.tag.mode            = mode;
      tap.tag.l               = (mode == line_mode) ? active_l : l_t'(source.pick_l(mode));
      tap.tag.squelch         = word.squelch;
      tap.tag.squelch.holdoff = source.chance(20);
      tap.tag.squelch.acquire = source.chance(20);
      tap.tag.burst_mode      = burst;
      tap.tag.flagged         = burst && source.chance(5);
      tap.tag.profile         = active_profile;
      tap.tag.fitted          = burst_level || source.chance(50);
      tap.tag.last            = !burst && source.chance(5);
      // Outside burst mode a guard word is an LOS word like any other, and
      // the last word and the fitted bit do not matter.
      case (word.pause)
        PAUSE_SQUELCHED:     tap.tag.squelch.profile = burst;
        PAUSE_OTHER_PROFILE: if (burst) tap.tag.profile = other_profile(active_profile);
        PAUSE_GUARD: begin
          tap.tag.squelch.los     = 1'b1;
          tap.tag.squelch.profile = burst && source.chance(20);
        end
        PAUSE_LAST: begin
          tap.tag.last    = 1'b1;
          tap.tag.flagged = burst && source.chance(30);
        end
        PAUSE_UNFITTED:      tap.tag.fitted = 1'b0;
        default:             ;
      endcase
      if (word.shadow_bank) shadow_bank_words++;
      tap.tag.tap_pos = SYMBOL_W'(newest);
      tap.tag.seq     = seq_t'(words_since_reset);
      tap.decisions   = word.bits;
      tap.previous    = last_bits[SYMBOLS-1-:L_MAX];
      tap.pattern     = decided_pattern(word.bits, newest);
      for (int phase = 0; phase < PHASES; phase++) begin
        tap.tag.tap_samples[phase] = sample_t'(word.samples[phase]);
      end
      presented.cycle = cycle;
      presented.squelch = tap.tag.squelch;
      presented.clean = !(tap.tag.squelch.absent || tap.tag.squelch.los || tap.tag.squelch.stuck);
      presented.burst_mode = tap.tag.burst_mode;
      presented.last = tap.tag.last;
      presented.fitted = tap.tag.fitted;
      presented.level_set = burst_level;
      presented.mean = int'(levels[tap.tag.bank].mean);
      presented.dev = int'(levels[tap.tag.bank].dev);
      presented.profile = tap.tag.profile;
      presented.mode = mode;
      presented.l = int'(tap.tag.l);
      presented.bits = word.bits;
      presented.tap = symbol;
      presented.samples = word.samples;
      present_now = 1'b1;
      last_bits = word.bits;
      words_since_reset++;
    end

    // sequencer, which serves a mode change ahead of a waiting install
    load_grant = 1'b0;
    load_done  = 1'b0;
    if (rst_n) begin
      serve_mode = mode_request && !load_running && !mode_running;
      if (model.request(cycle, burst_enable, active_profile, active_mode, int'(active_l))) begin
        if (request_cycles == 0) grant_delay = source.pick(grant_low, grant_high);
        if (!grant_hold && !serve_mode && !mode_running && request_cycles >= grant_delay) begin
          load_grant = 1'b1;
        end
        request_cycles++;
      end else begin
        request_cycles = 0;
      end
      if (load_running && cycle == load_start + INSTALL_CYCLES - 1) load_done = 1'b1;
    end
    if (load_grant) begin
      if (request_cycles == 1) grants_at_once++;
      load_running = 1'b1;
      load_start   = cycle;
      if (retrain_with_grant) begin
        retrain            = 1'b1;
        retrain_with_grant = 1'b0;
      end
    end
    if (load_running && retrain_after_grant >= 0 && cycle == load_start + retrain_after_grant) begin
      retrain             = 1'b1;
      retrain_after_grant = -1;
    end
    if (load_done && retrain_at_done) begin
      retrain         = 1'b1;
      retrain_at_done = 1'b0;
    end
    if (serve_mode) begin
      mode_request = 1'b0;
      mode_running = 1'b1;
      mode_serve   = cycle;
      mode_changes++;
      if (mode_with_retrain) begin
        retrain = 1'b1;
        mode_retrains_in_serve++;
      end
      mode_with_retrain = 1'b0;
    end
    if (mode_running && cycle > mode_serve + 1 && cycle <= mode_serve + MODE_SWAP && retrain) begin
      mode_retrains_during++;
    end

    table_info                = '0;
    table_info.active_profile = active_profile;
    table_info.bank           = active_bank;
    table_info.active_mode    = active_mode;
    table_info.active_l       = active_l;
    table_info.active_epoch   = epoch_t'(cycle);
    table_info.active_level   = levels[active_bank];
    table_info.shadow_level   = levels[!active_bank];

    if (rst_n && retrain) retrains_at[moment(load_grant)]++;
    if (!rst_n) resets_in[moment(1'b0)]++;
  endfunction

  function automatic void fail(string message);
    $fatal(1, "tb_train: seed %0d, cycle %0d: %s", seed, cycle, message);
  endfunction

  // The buffer as the specification gives it: entries, counted bits, mode,
  // L and references from the cycle it is complete
  function automatic void check_result();
    bit expected = model.complete(cycle);
    if (result.valid !== expected) begin
      fail($sformatf("result valid %0d, expected %0d", result.valid, expected));
    end
    if (!expected) return;
    if (result.mode !== model.result.mode || result.l !== l_t'(model.result.l)) begin
      fail($sformatf(
           "result mode %0d L %0d, expected %0d %0d",
           result.mode,
           result.l,
           model.result.mode,
           model.result.l
           ));
    end
    if (result.level.mean !== rep_t'(model.result.mean)
        || result.level.dev !== dev_t'(model.result.dev)) begin
      fail($sformatf(
           "result references %0d %0d, expected %0d %0d",
           int'(result.level.mean),
           int'(result.level.dev),
           model.result.mean,
           model.result.dev
           ));
    end
    for (int q = 0; q < PATTERNS; q++) begin
      if (result.counted[q] !== model.result.counted[q]) begin
        fail($sformatf(
             "pattern %0d counted %0d, expected %0d", q, result.counted[q], model.result.counted[q]
             ));
      end
      for (int phase = 0; phase < PHASES; phase++) begin
        if (result.entries[q][phase] !== rep_t'(model.result.entries[q][phase])) begin
          fail($sformatf(
               "pattern %0d phase %0d entry %0d, expected %0d",
               q,
               phase,
               int'(result.entries[q][phase]),
               model.result.entries[q][phase]
               ));
        end
      end
    end
    results_seen++;
  endfunction

  function automatic void check_and_step();
    bit fail_event;
    bit expected_request;

    expected_request =
        model.request(cycle, burst_enable, active_profile, active_mode, int'(active_l));
    if (checking) begin
      if (status.state !== model.state || status.failed !== model.failed ||
          status.done !== model.done || status.count !== 19'(model.count) ||
          status.locked !== model.locked()) begin
        fail($sformatf(
             "status state %0d failed %0d done %0d count %0d locked %0d, expected %0d %0d %0d %0d %0d",
             status.state,
             status.failed,
             status.done,
             status.count,
             status.locked,
             model.state,
             model.failed,
             model.done,
             model.count,
             model.locked()
             ));
      end
      if (track_hold !== model.track_hold(burst_enable, active_profile)) fail("tracker hold");
      if (load_request !== expected_request) begin
        fail($sformatf("install request %0d, expected %0d", load_request, expected_request));
      end
      if (burst_enable && model.complete(
              cycle
          ) && !model.served && active_profile != model.run_profile) begin
        requests_held++;
      end
      check_result();
    end

    // The install writes the shadow and swaps in its serve cycle, and the
    // copy follows the drain.
    if (load_grant && rst_n) begin
      install_result();
      active_bank = !active_bank;
    end
    if (load_running && cycle == load_start + DRAIN_CYCLES + 1) begin
      tables[!active_bank] = tables[active_bank];
      levels[!active_bank] = levels[active_bank];
    end

    fail_event = model.step(
        cycle,
        settings,
        retrain,
        mode_restart,
        target_mode,
        load_grant,
        load_done,
        burst_enable,
        active_mode,
        int'(active_l),
        active_profile
    );
    if (checking) begin
      if (events[IRQ_TRAIN_FAIL] !== (fail_event && rst_n)) begin
        fail($sformatf("TRAIN_FAIL event %0d, expected %0d", events[IRQ_TRAIN_FAIL], fail_event));
      end
      if ((events & ~(irq_t'(1) << IRQ_TRAIN_FAIL)) !== '0) fail("event other than TRAIN_FAIL");
    end

    if (present_now) begin
      model.present(presented);
      if (model.state == TRAIN_ACCUMULATE) begin
        if (tap_last_cycle == cycle - 1) back_to_back++;
        else gaps++;
      end
      tap_last_cycle = cycle;
    end

    if (load_done) load_running = 1'b0;

    if (!rst_n) begin
      model.reset(cycle);
      active_profile       = '0;
      checking             = 1'b1;
      load_running         = 1'b0;
      request_cycles       = 0;
      words_since_reset    = 0;
      last_bits            = '0;
      mode_request         = 1'b0;
      mode_running         = 1'b0;
      mode_with_retrain    = 1'b0;
      mode_retrain_request = 1'b0;
      if (active_mode == MODE_PAM4) active_l = l_t'(L_MAX);
      active_mode = MODE_NRZ;
      line_mode   = MODE_NRZ;
    end
  endfunction

  // Inputs are driven at the falling edge and outputs are checked just
  // before the rising edge. Scenarios wake after the check and set the knobs
  // of the next cycle.
  event cycle_done;

  always @(negedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) fail("watchdog");
    drive();
    #3;
    check_and_step();
    ->cycle_done;
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_state(train_state_t state, int limit, string what);
    int waited = 0;
    while (model.state != state) begin
      tick();
      waited++;
      if (waited > limit) fail($sformatf("%s: state %0d not reached", what, state));
    end
  endtask

  // Runs until the install has finished and the trainer is idle
  task automatic finish_load(string what);
    wait_state(TRAIN_LOAD, 400_000, what);
    wait_state(TRAIN_IDLE, LOAD_CYCLES, what);
    if (!model.done) fail($sformatf("%s: DONE not set", what));
  endtask

  task automatic do_reset(int cycles);
    reset_left = cycles;
    run(cycles);
  endtask

  task automatic do_retrain();
    retrain_request = 1'b1;
    tick();
  endtask

  task automatic drain_queue();
    while (queued.size() > 0) tick();
    run(APPLY_DELAY + 1);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Lock, then a load at memory l with the words of the current knobs
  task automatic train_at(int l, string what);
    new_tables(l);
    do_retrain();
    finish_load(what);
  endtask

  task automatic cold_lock();
    default_knobs();
    settings.count = 300;
    grant_high     = 0;
    train_at(L_MAX, "cold lock");
    grant_high = 20;
    if (model.locks == 0) fail("cold lock: never locked");

    // errors below the limit on every word, with gaps
    source.word_rate   = 60;
    source.errors_high = ERRORS_LOW * 4;
    train_at(L_MAX, "cold lock with gaps");
  endtask

  task automatic loads_at_every_l();
    default_knobs();
    for (int l = L_MIN; l <= L_MAX; l++) begin
      settings.count   = source.pick(40, 400);
      source.word_rate = source.pick(50, 100);
      train_at(l, "load at every L");
    end
    // Few samples, so that many patterns keep the active entry
    settings.count = 20;
    train_at(L_MAX, "few samples");
    settings.count = 1;
    train_at(source.pick(L_MIN, L_MAX), "one sample");
  endtask

  task automatic errors_above_limit();
    default_knobs();
    source.errors_low  = ERRORS_HIGH / 2;
    source.errors_high = ERRORS_HIGH;
    settings.timeout   = 60;
    new_tables(L_MAX);
    do_retrain();
    wait_state(TRAIN_IDLE, 200, "errors above limit");
    if (!model.failed) fail("errors above limit: FAILED not set");
    if (model.refusals[REFUSE_ERRORS] == 0) fail("errors above limit: no refused group");
    run(20);

    // timeout of one word
    settings.timeout = 1;
    do_retrain();
    wait_state(TRAIN_IDLE, 20, "timeout of one word");

    // a later RETRAIN with a clean line locks and clears FAILED
    default_knobs();
    settings.count = 100;
    train_at(L_MAX, "lock after failure");
  endtask

  task automatic refused_seeds();
    default_knobs();
    source.stream = 1'b0;
    do_retrain();
    repeat (6) queued.push_back(source.constant_word(1'b0));
    // a word whose first 31 bits are 0 but whose others are not
    begin
      stimulus_t word = source.clean_word();
      word.bits[PRBS_W-1:0] = '0;
      queued.push_back(word);
    end
    drain_queue();
    if (model.seeded || model.refusals[REFUSE_ZERO_SEED] < 7) fail("zero seeds taken");

    // a seed whose only one among bits 0 to 30 is bit 30, then its group
    settings.err_max  = 0;
    settings.min_ones = 0;
    source.start_line(PRBS_W'(1) << (PRBS_W - 1));
    repeat (CHECK_DEFAULT + 1) queued.push_back(source.clean_word());
    expect_lock(1'b1, "seed with bit 30 alone");

    default_knobs();
    do_retrain();
    source.stream  = 1'b1;
    settings.count = 64;
    finish_load("lock after zero seeds");
  endtask

  // A check group of the line, with given errors per word
  task automatic queue_check(int errors[]);
    foreach (errors[i]) begin
      stimulus_t word = source.clean_word();
      word.bits = source.flip(word.bits, errors[i]);
      queued.push_back(word);
    end
  endtask

  // A seed and the check groups that lock on it: one, and a second in burst
  // mode
  task automatic queue_group(int errors[]);
    queued.push_back(source.clean_word());
    queue_check(errors);
    if (burst_words) queue_check(errors);
  endtask

  task automatic expect_lock(bit locked, string what);
    drain_queue();
    if ((model.state == TRAIN_ACCUMULATE) != locked) begin
      fail($sformatf("%s: lock %0d expected", what, locked));
    end
  endtask

  task automatic limits();
    int errors[] = new[CHECK_DEFAULT];
    int total;
    int ones;
    stimulus_t word;

    default_knobs();
    source.stream = 1'b0;

    // errors at ERR_MAX lock, one more refuses
    total = 0;
    foreach (errors[i]) begin
      errors[i] = source.pick(1, ERRORS_LOW * 2 + 1);
      total += errors[i];
    end
    settings.err_max  = total;
    settings.min_ones = 0;
    do_retrain();
    queue_group(errors);
    expect_lock(1'b1, "errors at ERR_MAX");
    settings.err_max = total - 1;
    do_retrain();
    queue_group(errors);
    expect_lock(1'b0, "errors above ERR_MAX");

    // ones at MIN_ONES lock, one fewer refuses. The line starts from a state
    // with a single one, so the ones are few and the errors none.
    settings.err_max = 0;
    for (int attempt = 0; attempt < 2; attempt++) begin
      source.sparse_line();
      do_retrain();
      queued.push_back(source.clean_word());
      ones = 0;
      repeat (CHECK_DEFAULT) begin
        word = source.clean_word();
        ones += $countones(word.bits);
        queued.push_back(word);
      end
      settings.min_ones = ones + attempt;
      expect_lock(attempt == 0, "ones at MIN_ONES");
    end

    // all-zero words after a good seed: errors pass, ones refuse
    settings.err_max     = 255;
    settings.min_ones    = ONES_DEFAULT;
    settings.check_words = 1;
    do_retrain();
    queued.push_back(source.clean_word());
    queued.push_back(source.constant_word(1'b0));
    expect_lock(1'b0, "all-zero check word");

    // all-one words as seed and check words
    do_retrain();
    repeat (3) queued.push_back(source.constant_word(1'b1));
    drain_queue();

    // CHECK_WORDS of 255
    default_knobs();
    settings.check_words = 255;
    settings.err_max     = 255;
    settings.min_ones    = 1;
    settings.count       = 600;
    source.errors_high   = 0;
    train_at(L_MAX, "groups of 255 words");
  endtask

  task automatic unusable_words();
    int errors[] = new[CHECK_DEFAULT];
    foreach (errors[i]) errors[i] = 0;
    default_knobs();

    // each cause inside a check group
    for (int cause = 0; cause < 3; cause++) begin
      stimulus_t word;
      source.stream = 1'b0;
      do_retrain();
      queued.push_back(source.clean_word());
      queued.push_back(source.clean_word());
      word = source.clean_word();
      word.squelch = '0;
      case (cause)
        0: word.squelch.absent = 1'b1;
        1: word.squelch.los = 1'b1;
        default: word.squelch.stuck = 1'b1;
      endcase
      queued.push_back(word);
      expect_lock(1'b0, "unusable word in a check group");

      // and after lock
      queue_group(errors);
      expect_lock(1'b1, "lock before an unusable word");
      repeat (source.pick(1, 5)) queued.push_back(source.clean_word());
      queued.push_back(word);
      drain_queue();
      if (model.state != TRAIN_LOCK || model.count != 0) fail("unusable word kept the sums");
    end

    // unusable words scattered through a training
    source.stream        = 1'b1;
    source.unusable_rate = 2;
    settings.count       = 30;
    train_at(L_MAX, "scattered unusable words");
  endtask

  task automatic failed_groups();
    int clean[] = new[CHECK_DEFAULT];
    int dirty[] = new[CHECK_DEFAULT];
    default_knobs();
    foreach (clean[i]) begin
      clean[i] = 0;
      dirty[i] = ERRORS_HIGH;
    end

    // a failed group in mid-accumulation
    source.stream = 1'b0;
    do_retrain();
    queue_group(clean);
    expect_lock(1'b1, "lock before a failed group");
    foreach (clean[i]) queued.push_back(source.clean_word());
    foreach (dirty[i]) queued.push_back(source.dirty_word(dirty[i]));
    drain_queue();
    if (model.state != TRAIN_LOCK) fail("failed group kept the lock");

    // the failed group completes on the word that reaches TRAIN_COUNT
    settings.count = 2 * CHECK_DEFAULT;
    do_retrain();
    queue_group(clean);
    expect_lock(1'b1, "lock before the counting group");
    foreach (clean[i]) queued.push_back(source.clean_word());
    foreach (dirty[i]) queued.push_back(source.dirty_word(dirty[i]));
    drain_queue();
    if (model.state != TRAIN_LOCK || model.drops[DROP_FAILED_AT_COUNT] == 0) begin
      fail("failed group at TRAIN_COUNT went to load");
    end

    // bursts of errors through a training
    source.stream      = 1'b1;
    settings.count     = 800;
    source.errors_high = ERRORS_HIGH / 8;
    train_at(source.pick(L_MIN, L_MAX), "bursty errors");
  endtask

  // Cycles of the divide, counted from its start d: 0 picks one at random
  localparam int DIVIDE_POINTS[3] = '{1, 0, DIVIDE_CYCLES};

  task automatic retrain_everywhere();
    default_knobs();
    settings.count = 200;

    // idle after reset, after DONE and after FAILED
    do_reset(3);
    run(5);
    do_retrain();
    run(3);

    // lock, unseeded and inside a group
    do_retrain();
    run(1);
    do_retrain();
    run(CHECK_DEFAULT / 2 + 1);
    do_retrain();
    wait_state(TRAIN_ACCUMULATE, 500, "retrain in lock");
    run(source.pick(3, 50));
    do_retrain();

    // in the divide's first cycle, inside it and in its last cycle: the
    // buffer is dropped
    grant_hold = 1'b1;
    foreach (DIVIDE_POINTS[point]) begin
      wait_state(TRAIN_LOAD, 5000, "retrain in the divide");
      run(DIVIDE_POINTS[point] == 0 ? source.pick(1, DIVIDE_CYCLES - 2) : DIVIDE_POINTS[point] - 1);
      do_retrain();
      if (model.state != TRAIN_LOCK || model.result.started) fail("retrain in the divide kept it");
    end

    // with the install request waiting: the request is withdrawn
    wait_state(TRAIN_LOAD, 5000, "install to withdraw");
    run(DIVIDE_CYCLES + source.pick(0, 30));
    if (!model.request(cycle + 1, burst_enable, active_profile, active_mode, int'(active_l))) begin
      fail("no install request after the divide");
    end
    do_retrain();
    if (model.state != TRAIN_LOCK) fail("retrain before grant did not restart");
    grant_hold = 1'b0;
    finish_load("install after withdrawal");

    // in the grant cycle, in the drain and at done
    retrain_with_grant = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "retrain at grant");
    wait_state(TRAIN_LOCK, LOAD_CYCLES, "retrain at grant");
    if (model.done) fail("retrain at grant left DONE");
    retrain_after_grant = source.pick(1, INSTALL_CYCLES - 2);
    wait_state(TRAIN_LOAD, 5000, "retrain in the install");
    wait_state(TRAIN_LOCK, LOAD_CYCLES, "retrain in the install");
    retrain_at_done = 1'b1;
    wait_state(TRAIN_LOAD, 5000, "retrain at done");
    wait_state(TRAIN_LOCK, LOAD_CYCLES, "retrain at done");
    finish_load("load after retrains");
    do_retrain();

    // back to back, twice in a row
    do_retrain();
    finish_load("load after two retrains");
  endtask

  task automatic wait_served(string what);
    wait_state(TRAIN_LOAD, 5000, what);
    while (!model.served) tick();
  endtask

  task automatic resets_in_training();
    default_knobs();
    settings.count = 400;

    // in lock
    do_retrain();
    run(source.pick(1, 3));
    do_reset(source.pick(1, 3));
    if (model.state != TRAIN_IDLE) fail("reset left the trainer busy");

    // in accumulation
    do_retrain();
    wait_state(TRAIN_ACCUMULATE, 500, "reset in accumulation");
    run(source.pick(10, 100));
    do_reset(1);

    // in the divide, and RETRAIN in the first cycle after it
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "reset in the divide");
    run(source.pick(1, DIVIDE_CYCLES));
    do_reset(2);
    do_retrain();
    finish_load("install after reset");

    // in the install
    do_retrain();
    wait_served("reset in the install");
    run(source.pick(0, INSTALL_CYCLES - 3));
    do_reset(1);
    run(10);
  endtask

  // ===========================================================================
  // PAM4 and mode change scenarios
  // ===========================================================================

  task automatic request_mode_change(mode_t mode, int l, bit with_retrain);
    if (mode_request || mode_running) fail("mode change requested while one runs");
    mode_request      = 1'b1;
    mode_new          = mode;
    mode_new_l        = l;
    mode_with_retrain = with_retrain;
  endtask

  // Returns at the end of cycle s + 1, when the restart has been applied
  task automatic wait_mode_restart(string what);
    int waited = 0;
    while (mode_request) begin
      tick();
      waited++;
      if (waited > LOAD_CYCLES) fail($sformatf("%s: mode change not served", what));
    end
    tick();
  endtask

  task automatic wait_mode_change(string what);
    int waited = 0;
    while (mode_request || mode_running) begin
      tick();
      waited++;
      if (waited > LOAD_CYCLES + MODE_BUSY) fail($sformatf("%s: mode change not done", what));
    end
  endtask

  task automatic expect_restart(mode_t mode, string what);
    if (model.state != TRAIN_LOCK || model.run_mode != mode || model.count != 0) begin
      fail($sformatf("%s: no restart in mode %0d", what, mode));
    end
    if (model.result.started || load_request) fail($sformatf("%s: divide or request kept", what));
  endtask

  task automatic pam4_loads();
    bit done_before;
    default_knobs();
    settings.count = 300;

    // into PAM4 with the trainer idle, which stays idle and keeps DONE
    done_before = model.done;
    request_mode_change(MODE_PAM4, PAM4_L_MAX, 1'b0);
    wait_mode_restart("mode change in idle");
    if (model.state != TRAIN_IDLE || model.done != done_before) fail("mode change in idle");
    wait_mode_change("mode change in idle");

    // a PAM4 run and its load at every L_p, so at P = 4 and 6
    for (int l = PAM4_L_MIN; l <= PAM4_L_MAX; l++) begin
      settings.count   = source.pick(100, 600);
      source.word_rate = source.pick(50, 100);
      train_at(l, "PAM4 load");
    end
    settings.count = 20;
    train_at(PAM4_L_MAX, "PAM4 load with few samples");
    source.sample_mode = SAMPLES_LEVEL;
    settings.count     = 400;
    train_at(PAM4_L_MIN, "PAM4 load at channel levels");
  endtask

  task automatic other_mode_words();
    int errors[] = new[CHECK_DEFAULT];
    int in_lock;
    stimulus_t word;
    foreach (errors[i]) errors[i] = 0;
    default_knobs();

    // inside a check group, and after lock
    source.stream = 1'b0;
    do_retrain();
    queued.push_back(source.clean_word());
    queued.push_back(source.clean_word());
    word = source.clean_word();
    word.other_mode = 1'b1;
    queued.push_back(word);
    expect_lock(1'b0, "word of the other mode in a check group");
    queue_group(errors);
    expect_lock(1'b1, "lock before a word of the other mode");
    repeat (source.pick(1, 5)) queued.push_back(source.clean_word());
    word = source.clean_word();
    word.other_mode = 1'b1;
    queued.push_back(word);
    drain_queue();
    if (model.state != TRAIN_LOCK || model.count != 0) fail("word of the other mode kept the sums");

    // only words of the other mode: they count towards the timeout
    source.stream          = 1'b1;
    source.other_mode_rate = 100;
    settings.timeout       = 40;
    do_retrain();
    in_lock = model.other_mode_in_lock;
    wait_state(TRAIN_IDLE, 200, "timeout on words of the other mode");
    if (!model.failed || model.other_mode_in_lock - in_lock != settings.timeout) begin
      fail("words of the other mode did not time out");
    end

    // scattered through a training
    default_knobs();
    source.other_mode_rate = 2;
    settings.count         = 60;
    train_at(int'(active_l), "scattered words of the other mode");
  endtask

  task automatic mode_restarts(mode_t other, int other_l);
    mode_t home = active_mode;
    int    home_l = int'(active_l);
    default_knobs();
    settings.count = 300;

    // in lock, then the run trains in the new mode
    do_retrain();
    run(source.pick(1, 6));
    request_mode_change(other, other_l, 1'b0);
    wait_mode_restart("mode restart in lock");
    expect_restart(other, "mode restart in lock");
    finish_load("load after a mode restart in lock");

    // in accumulation, with RETRAIN in the same cycle
    do_retrain();
    wait_state(TRAIN_ACCUMULATE, 2000, "mode restart in accumulation");
    run(source.pick(5, 100));
    request_mode_change(home, home_l, 1'b0);
    mode_retrain_request = 1'b1;
    wait_mode_restart("mode restart in accumulation");
    expect_restart(home, "mode restart in accumulation");
    finish_load("load after a mode restart in accumulation");

    // with the load request waiting: it is withdrawn
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "mode restart with the request waiting");
    run(source.pick(1, 30));
    request_mode_change(other, other_l, 1'b0);
    wait_mode_restart("mode restart with the request waiting");
    expect_restart(other, "mode restart with the request waiting");
    grant_hold = 1'b0;
    finish_load("load after a withdrawn request");

    // RETRAIN written with L_CHANGE starts in the old mode and restarts in
    // the new one a cycle later
    request_mode_change(home, home_l, 1'b1);
    wait_mode_restart("RETRAIN with L_CHANGE");
    expect_restart(home, "RETRAIN with L_CHANGE");
    finish_load("load after RETRAIN with L_CHANGE");

    // RETRAIN during a mode change trains in the new mode
    request_mode_change(other, other_l, 1'b0);
    wait_mode_restart("RETRAIN during a mode change");
    if (model.state != TRAIN_IDLE) fail("mode change woke an idle trainer");
    run(source.pick(1, MODE_SWAP - 4));
    do_retrain();
    if (model.run_mode != other) fail("RETRAIN during a mode change took the old mode");
    finish_load("load after RETRAIN during a mode change");

    // back to the first mode on the cycle in which the lock would time out:
    // the restart wins and raises no TRAIN_FAIL
    source.other_mode_rate = 100;
    settings.timeout       = 30;
    do_retrain();
    run(settings.timeout);
    if (model.state != TRAIN_LOCK || model.lock_words != settings.timeout - 2) begin
      fail("mode restart at a timeout: lock words not as planned");
    end
    request_mode_change(home, home_l, 1'b0);
    wait_mode_restart("mode restart at a timeout");
    expect_restart(home, "mode restart at a timeout");
    if (model.failed) fail("mode restart at a timeout: FAILED set");
    wait_state(TRAIN_IDLE, 200, "timeout after a mode restart");
    if (!model.failed) fail("timeout after a mode restart: FAILED not set");
    wait_mode_change("back to the first mode");
  endtask


  // ===========================================================================
  // Burst mode scenarios
  // ===========================================================================

  function automatic stimulus_t pause_word(pause_t kind);
    stimulus_t word = source.clean_word();
    word.pause = kind;
    return word;
  endfunction

  task automatic expect_paused(int count_before, string what);
    drain_queue();
    if (model.state != TRAIN_LOCK || model.seeded || model.count != count_before) begin
      fail($sformatf(
           "%s: state %0d seeded %0d count %0d, expected a paused run at %0d",
           what,
           model.state,
           model.seeded,
           model.count,
           count_before
           ));
    end
  endtask

  // Makes another profile active, as a switch does, outside any install
  task automatic switch_profile(profile_tag_t profile);
    while (load_running) tick();
    tables[!active_bank] = source.random_table();
    levels[!active_bank] = random_level();
    active_bank          = !active_bank;
    active_profile       = profile;
  endtask

  // Burst mode with LEVEL set, separate words and a held run profile
  task automatic fitted_burst_run();
    default_knobs();
    burst_enable   = 1'b1;
    burst_words    = 1'b1;
    burst_level    = 1'b1;
    source.stream  = 1'b0;
    settings.count = 4 * SYMBOLS;
    switch_profile(held_profile());
  endtask

  // Each kind of pausing word, in the lock state and in accumulation, and a
  // run of them that would reach TRAIN_TIMEOUT if they counted
  task automatic burst_pauses();
    int errors[] = new[CHECK_DEFAULT];
    int kept;
    foreach (errors[i]) errors[i] = 0;
    fitted_burst_run();

    for (int kind = PAUSE_SQUELCHED; kind <= PAUSE_UNFITTED; kind++) begin
      // inside a check group
      do_retrain();
      queued.push_back(source.clean_word());
      queued.push_back(source.clean_word());
      queued.push_back(pause_word(pause_t'(kind)));
      expect_paused(0, "pause in a check group");

      // after lock: the sums stay and a new lock resumes the run
      queue_group(errors);
      expect_lock(1'b1, "lock before a pause");
      repeat (source.pick(1, 5)) queued.push_back(source.clean_word());
      drain_queue();
      kept = model.count;
      queued.push_back(pause_word(pause_t'(kind)));
      expect_paused(kept, "pause in accumulation");
      repeat (source.pick(0, 3)) queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
      queue_group(errors);
      expect_lock(1'b1, "lock after a pause");
      queued.push_back(source.clean_word());
      drain_queue();
      if (model.count != kept + 1) fail("run did not resume its count after a pause");
    end

    // a pause wins over the other causes and over the other mode
    do_retrain();
    queue_group(errors);
    expect_lock(1'b1, "lock before a pause with other causes");
    queued.push_back(source.clean_word());
    drain_queue();
    kept = model.count;
    begin
      stimulus_t word = pause_word(pause_t'(source.pick(1, 5)));
      word.squelch.absent = source.chance(50);
      word.squelch.stuck  = !word.squelch.absent || source.chance(50);
      word.other_mode     = source.chance(50);
      queued.push_back(word);
    end
    expect_paused(kept, "pause with other causes");

    // pausing words do not count towards TRAIN_TIMEOUT
    settings.timeout = 8;
    do_retrain();
    repeat (settings.timeout - 1) queued.push_back(source.dirty_word(ERRORS_HIGH));
    repeat (3 * settings.timeout) queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
    drain_queue();
    if (model.state != TRAIN_LOCK || model.failed) fail("pausing words reached TRAIN_TIMEOUT");
    queued.push_back(source.dirty_word(ERRORS_HIGH));
    drain_queue();
    if (model.state != TRAIN_IDLE || !model.failed) fail("TRAIN_TIMEOUT not reached after pauses");

    // an unusable word of another kind and a failed group still clear
    settings.timeout = 4096;
    do_retrain();
    queue_group(errors);
    expect_lock(1'b1, "lock before an absent word");
    queued.push_back(source.clean_word());
    begin
      stimulus_t word = source.clean_word();
      word.squelch.absent = 1'b1;
      queued.push_back(word);
    end
    drain_queue();
    if (model.state != TRAIN_LOCK || model.count != 0) fail("absent word in burst mode kept sums");

    // with LEVEL clear an unfitted word is used
    burst_level = 1'b0;
    do_retrain();
    queue_group(errors);
    expect_lock(1'b1, "lock before unfitted words with LEVEL clear");
    repeat (3) queued.push_back(pause_word(PAUSE_UNFITTED));
    drain_queue();
    if (model.state != TRAIN_ACCUMULATE || model.count != 3)
      fail("LEVEL clear: unfitted word paused");

    // and so is a fitted word, on which a run may seed
    burst_level = 1'b1;
    do_retrain();
    queued.push_back(pause_word(PAUSE_UNFITTED));
    queue_group(errors);
    expect_lock(1'b1, "seed on the first fitted word");

    // outside burst mode a guard word clears, and a last word is used
    burst_words = 1'b0;
    do_retrain();
    queue_group(errors);
    expect_lock(1'b1, "lock before a last word outside burst mode");
    queued.push_back(source.clean_word());
    queued.push_back(pause_word(PAUSE_LAST));
    queued.push_back(pause_word(PAUSE_UNFITTED));
    drain_queue();
    if (model.state != TRAIN_ACCUMULATE || model.count != 3) begin
      fail("last or unfitted word outside burst mode not used");
    end
    queued.push_back(pause_word(PAUSE_GUARD));
    drain_queue();
    if (model.state != TRAIN_LOCK || model.count != 0)
      fail("LOS word outside burst mode kept sums");

    // a run over many bursts with pausing words scattered through it
    burst_words       = 1'b1;
    source.stream     = 1'b1;
    source.pause_rate = 3;
    settings.count    = 400;
    level_churn       = 1'b1;
    train_at(L_MAX, "training through pauses");
    burst_enable = 1'b0;
    burst_words  = 1'b0;
    burst_level  = 1'b0;
  endtask

  task automatic expect_second_group(string what);
    drain_queue();
    if (model.state != TRAIN_LOCK || !model.seeded || !model.second_group || model.group_words != 0
        || status.state !== TRAIN_LOCK) begin
      fail($sformatf(
           "%s: state %0d seeded %0d second group %0d, expected a second group",
           what,
           model.state,
           model.seeded,
           model.second_group
           ));
    end
  endtask

  // Errors of the two check groups that follow a seed word, as the model
  // predicts them
  function automatic void seed_errors(stimulus_t seed_word, stimulus_t words[$], output int first,
                                      output int second);
    train_model probe = new();
    word_t      word;
    int         errors;
    int         ones;
    int         pattern;
    first = 0;
    second = 0;
    word.mode = MODE_NRZ;
    word.tap = 0;
    probe.take_seed(seed_word.bits);
    foreach (words[i]) begin
      word.bits = words[i].bits;
      probe.check_word(word, errors, ones, pattern);
      if (i < CHECK_DEFAULT) first += errors;
      else second += errors;
    end
  endfunction

  // Lock-word limits at the first group's last word, inside the second group
  // and at its last word
  localparam int TIMEOUT_POINTS[3] = '{CHECK_DEFAULT + 1, 2 * CHECK_DEFAULT, 2 * CHECK_DEFAULT + 1};

  // A burst-mode lock takes a second passing group after the first, and
  // anything that unseeds the checker forgets the first group's pass
  task automatic burst_second_group();
    int        clean     [] = new[CHECK_DEFAULT];
    int        dirty     [] = new[CHECK_DEFAULT];
    int        kept;
    int        refused;
    int        first;
    int        second;
    stimulus_t seed_word;
    stimulus_t words     [$                      ];
    foreach (clean[i]) begin
      clean[i] = 0;
      dirty[i] = ERRORS_HIGH;
    end
    fitted_burst_run();

    // first group, then the second that locks
    do_retrain();
    queued.push_back(source.clean_word());
    queue_check(clean);
    expect_second_group("first group in burst mode");
    queue_check(clean);
    expect_lock(1'b1, "second group in burst mode");

    // a failed second group keeps the paused run's sums and COUNT
    repeat (source.pick(2, 6)) queued.push_back(source.clean_word());
    drain_queue();
    kept = model.count;
    queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
    expect_paused(kept, "pause before a second group");
    refused = model.second_groups_refused;
    queued.push_back(source.clean_word());
    queue_check(clean);
    expect_second_group("first group after a pause");
    queue_check(dirty);
    expect_paused(kept, "failed second group");
    if (model.second_groups_refused != refused + 1) fail("second group not refused");

    // and the run resumes on a second group that passes
    queue_group(clean);
    expect_lock(1'b1, "lock after a failed second group");
    queued.push_back(source.clean_word());
    drain_queue();
    if (model.count != kept + 1) fail("run did not resume its count after a second group");

    // a pause between the groups and partway through the second: the next seed
    // starts again with a first group
    for (int partway = 0; partway < 2; partway++) begin
      queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
      drain_queue();
      kept = model.count;
      queued.push_back(source.clean_word());
      queue_check(clean);
      repeat (partway * source.pick(1, CHECK_DEFAULT - 1)) queued.push_back(source.clean_word());
      queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
      expect_paused(kept, "pause after a first group");
      queued.push_back(source.clean_word());
      queue_check(clean);
      expect_second_group("first group after a forgotten one");
      queue_check(clean);
      expect_lock(1'b1, "second group after a forgotten one");
    end

    // an unusable word between the groups
    queued.push_back(pause_word(pause_t'(source.pick(1, 5))));
    queued.push_back(source.clean_word());
    queue_check(clean);
    begin
      stimulus_t word = source.clean_word();
      word.squelch.stuck = 1'b1;
      queued.push_back(word);
    end
    drain_queue();
    if (model.state != TRAIN_LOCK || model.seeded) fail("unusable word kept the first group");
    queued.push_back(source.clean_word());
    queue_check(clean);
    expect_second_group("first group after an unusable word");
    queue_check(clean);
    expect_lock(1'b1, "second group after an unusable word");

    // the second group locks on words accepted with burst mode off
    do_retrain();
    queued.push_back(source.clean_word());
    queue_check(clean);
    expect_second_group("first group before continuous words");
    foreach (clean[i]) begin
      stimulus_t word = source.clean_word();
      word.continuous = 1'b1;
      queued.push_back(word);
    end
    expect_lock(1'b1, "second group of continuous words");

    // a first group whose last word was accepted with burst mode off locks
    do_retrain();
    queued.push_back(source.clean_word());
    foreach (clean[i]) begin
      stimulus_t word = source.clean_word();
      word.continuous = i == CHECK_DEFAULT - 1;
      queued.push_back(word);
    end
    expect_lock(1'b1, "first group ending on a continuous word");

    // the second group's words count towards TRAIN_TIMEOUT: a limit on the
    // first group's last word or one word short of the second group's end
    // times out, and the word that locks wins over the limit
    foreach (TIMEOUT_POINTS[point]) begin
      settings.timeout = TIMEOUT_POINTS[point];
      do_retrain();
      queue_group(clean);
      drain_queue();
      if (point < 2 && (model.state != TRAIN_IDLE || !model.failed)) begin
        fail($sformatf("TRAIN_TIMEOUT %0d not reached in a second group", settings.timeout));
      end
      if (point == 2 && model.state != TRAIN_ACCUMULATE) begin
        fail("lock on the last word before TRAIN_TIMEOUT lost");
      end
    end
    settings.timeout = 4096;

    // A seed word with one bit error: its first group passes and the errors
    // of its prediction grow past ERR_MAX in the next group. In burst mode
    // the second group refuses it with the sums kept. In continuous mode it
    // locks, and its first locked group fails and clears the sums.
    for (int burst = 1; burst >= 0; burst--) begin
      int flipped = -1;
      int locks;
      int drops;
      burst_words = burst != 0;
      do_retrain();
      if (burst != 0) begin
        queue_group(clean);
        repeat (3) queued.push_back(source.clean_word());
        queued.push_back(pause_word(PAUSE_LAST));
        drain_queue();
      end
      kept = model.count;
      locks = model.locks;
      drops = model.drops[DROP_FAILED_GROUP];
      seed_word = source.clean_word();
      words.delete();
      repeat (2 * CHECK_DEFAULT) words.push_back(source.clean_word());
      for (int k = PRBS_W - 1; k >= 0 && flipped < 0; k--) begin
        stimulus_t trial = seed_word;
        trial.bits[k] = !trial.bits[k];
        seed_errors(trial, words, first, second);
        if (first < second && first <= 255 && trial.bits[PRBS_W-1:0] != '0) flipped = k;
      end
      if (flipped < 0) fail("no seed bit error that grows");
      seed_word.bits[flipped] = !seed_word.bits[flipped];
      seed_errors(seed_word, words, first, second);
      settings.err_max = first;
      refused = model.second_groups_refused;
      queued.push_back(seed_word);
      foreach (words[i]) queued.push_back(words[i]);
      drain_queue();
      if (burst != 0 && (model.state != TRAIN_LOCK || model.seeded || model.count != kept
          || kept == 0 || model.locks != locks || model.second_groups_refused != refused + 1)) begin
        fail($sformatf(
             "seed with a bit error in burst mode: state %0d count %0d, expected %0d",
             model.state,
             model.count,
             kept
             ));
      end
      if (burst == 0 && (model.state != TRAIN_LOCK || model.count != 0 || model.locks != locks + 1
          || model.drops[DROP_FAILED_GROUP] != drops + 1)) begin
        fail("seed with a bit error outside burst mode: no lock and failed group");
      end
      settings.err_max = ERR_DEFAULT;
    end
    burst_enable = 1'b0;
    burst_words  = 1'b0;
    burst_level  = 1'b0;
  endtask

  // The load request waits while another profile is active. The run
  // profile is the active one at the restart.
  task automatic burst_requests();
    profile_tag_t home;
    profile_tag_t away;
    default_knobs();
    burst_enable   = 1'b1;
    burst_words    = 1'b1;
    settings.count = 200;
    home           = held_profile();
    away           = other_profile(home);
    switch_profile(home);
    new_tables(L_MAX);
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_ACCUMULATE, 5000, "run before a switch");
    run(source.pick(5, 50));

    // another burst: every word pauses, the run keeps its sums
    switch_profile(away);
    run(source.pick(20, 60));
    if (model.state != TRAIN_LOCK || model.count == 0) fail("run did not pause in another burst");
    switch_profile(home);
    wait_state(TRAIN_LOAD, 5000, "run after a switch back");

    // the request waits while the run profile is away, in and out of burst
    // mode
    run(source.pick(2, 10));
    switch_profile(away);
    run(source.pick(5, 20));
    burst_enable = 1'b0;
    run(source.pick(2, 10));
    burst_enable = 1'b1;
    run(source.pick(2, 10));
    switch_profile(home);
    run(source.pick(2, 10));
    grant_hold = 1'b0;
    finish_load("load in the run profile");

    // a run started with no profile active trains the unheld tag
    switch_profile('0);
    do_retrain();
    if (model.run_profile != '0) fail("run profile not taken at the restart");
    finish_load("load without a profile");
    burst_enable = 1'b0;
    burst_words  = 1'b0;
  endtask

  // A divide runs across switches. The buffer waits while another profile
  // is active, and is divided again when its profile comes back at another
  // L. While its profile is active in another mode it waits.
  task automatic burst_installs();
    profile_tag_t home;
    profile_tag_t away;
    int           home_l;
    int           kept;
    default_knobs();
    burst_enable   = 1'b1;
    burst_words    = 1'b1;
    settings.count = 300;
    home           = held_profile();
    away           = other_profile(home);
    home_l         = int'(active_l);
    switch_profile(home);

    // away for the whole divide, back after it
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "divide away");
    run(source.pick(1, 10));
    switch_profile(away);
    active_l = l_t'(source.pick_l(active_mode));
    run(DIVIDE_CYCLES + source.pick(1, 40));
    if (load_request || !model.complete(cycle)) fail("buffer not held away from its profile");
    run(source.pick(1, 20));
    switch_profile(home);
    active_l   = l_t'(home_l);
    grant_hold = 1'b0;
    finish_load("install after the divide away");
    if (!model.waited_away && model.installs_after_wait == 0) fail("install did not wait");

    // the active bank already another profile's at another L when the
    // divide starts: the divide takes the counted word's L, and the buffer
    // is installed on the return without a new divide
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "divide after the switch");
    switch_profile(away);
    active_l = l_t'(other_l(active_mode, home_l));
    run(DIVIDE_CYCLES + source.pick(1, 40));
    if (model.result.l != home_l) fail("divide took the active L instead of the word's");
    kept = model.redivides;
    switch_profile(home);
    active_l   = l_t'(home_l);
    grant_hold = 1'b0;
    finish_load("install of a divide started after a switch");
    if (model.redivides != kept) fail("divide repeated at the word's own L");

    // back at another L: divided again there, then installed
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "divide before an L change");
    switch_profile(away);
    run(DIVIDE_CYCLES + source.pick(1, 40));
    kept = model.redivides;
    switch_profile(home);
    active_l = l_t'(other_l(active_mode, home_l));
    tick();
    if (model.redivides != kept + 1) fail("no divide at the new L");
    run(source.pick(1, DIVIDE_CYCLES - 2));
    grant_hold = 1'b0;
    finish_load("install at the new L");
    home_l = int'(active_l);

    // its profile active in another mode: no request and no new divide
    grant_hold = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "divide before a mode away");
    run(DIVIDE_CYCLES + 1);
    kept        = model.redivides;
    active_mode = mode_t'(!active_mode);
    active_l    = l_t'(source.pick_l(active_mode));
    run(source.pick(5, 30));
    if (load_request || model.redivides != kept) fail("buffer used in another mode");
    active_mode = mode_t'(!active_mode);
    active_l    = l_t'(home_l);
    grant_hold  = 1'b0;
    finish_load("install back in the run's mode");

    // a kept RETRAIN takes effect at the end of the install
    do_retrain();
    retrain_after_grant = source.pick(0, INSTALL_CYCLES - 2);
    wait_served("install with a kept RETRAIN");
    wait_state(TRAIN_LOCK, LOAD_CYCLES, "install with a kept RETRAIN");
    if (model.count != 0 || model.done) fail("kept RETRAIN at an install's end kept the sums");
    finish_load("install after a kept RETRAIN");
    burst_enable = 1'b0;
    burst_words  = 1'b0;
  endtask

  // An L change in continuous mode while the request waits: the buffer is
  // divided again at the new L
  task automatic continuous_redivide();
    int kept;
    default_knobs();
    settings.count = 300;
    grant_hold     = 1'b1;
    do_retrain();
    wait_state(TRAIN_LOAD, 5000, "divide before an L change");
    run(source.pick(1, DIVIDE_CYCLES + 50));
    kept     = model.redivides;
    active_l = l_t'(other_l(active_mode, int'(active_l)));
    while (model.result.started && model.result.l != int'(active_l) && model.state == TRAIN_LOAD) begin
      tick();
    end
    if (model.redivides != kept + 1) fail("no divide after an L change");
    run(source.pick(1, 40));
    grant_hold = 1'b0;
    finish_load("install after an L change");
  endtask

  // Level references, rounded to nearest with halves up: two accumulated
  // words of the active and the shadow bank, and words at the range ends
  task automatic level_rounding();
    int        errors  [] = new[CHECK_DEFAULT];
    level_t    pairs   [4                      ] [2];
    int        expected[4                      ] [2];
    int        words   [4                      ];
    stimulus_t word;
    foreach (errors[i]) errors[i] = 0;
    pairs[0] = '{'{mean: rep_t'(1), dev: dev_t'(3)}, '{mean: rep_t'(2), dev: dev_t'(4)}};
    pairs[1] = '{'{mean: rep_t'(-1), dev: dev_t'(0)}, '{mean: rep_t'(-2), dev: dev_t'(511)}};
    pairs[2] = '{'{mean: rep_t'(-256), dev: dev_t'(511)}, '{mean: rep_t'(-256), dev: dev_t'(511)}};
    pairs[3] = '{'{mean: rep_t'(255), dev: dev_t'(0)}, '{mean: rep_t'(100), dev: dev_t'(1)}};
    expected = '{'{2, 4}, '{-1, 256}, '{-256, 511}, '{178, 1}};
    words    = '{2, 2, 3, 2};
    default_knobs();
    source.stream = 1'b0;
    for (int test = 0; test < 4; test++) begin
      settings.count       = words[test];
      grant_hold           = 1'b1;
      levels[active_bank]  = pairs[test][0];
      levels[!active_bank] = pairs[test][1];
      do_retrain();
      queue_group(errors);
      for (int w = 0; w < words[test]; w++) begin
        word = source.clean_word();
        word.shadow_bank = w % 2 != 0;
        queued.push_back(word);
      end
      drain_queue();
      wait_state(TRAIN_LOAD, 100, "level rounding");
      run(DIVIDE_CYCLES + 1);
      if (!result.valid || int'(result.level.mean) != expected[test][0]
          || int'(result.level.dev) != expected[test][1]) begin
        fail($sformatf(
             "level rounding %0d: references %0d %0d, expected %0d %0d",
             test,
             int'(result.level.mean),
             int'(result.level.dev),
             expected[test][0],
             expected[test][1]
             ));
      end
      grant_hold = 1'b0;
      finish_load("level rounding");
    end
  endtask

  task automatic saturation();
    default_knobs();
    settings.count = 150;
    source.sample_mode    = SAMPLES_LOW;
    train_at(source.pick(L_MIN, L_MAX), "lowest samples");
    source.sample_mode = SAMPLES_HIGH;
    train_at(source.pick(L_MIN, L_MAX), "highest samples");
    source.sample_mode = SAMPLES_LEVEL;
    train_at(L_MAX, "channel levels");
  endtask

  task automatic full_count();
    default_knobs();
    settings.count = FULL_COUNT;
    source.errors_high    = ERRORS_LOW;
    source.sample_mode    = SAMPLES_LEVEL;
    train_at(L_MAX, "full count");
    if (model.largest_count != FULL_COUNT) fail("full count not reached");
    full_runs++;
  endtask

  task automatic soak();
    for (int round = 0; round < SOAK_ROUNDS; round++) begin
      default_knobs();
      settings.count         = source.pick(1, 2000);
      settings.check_words   = source.pick(1, 8);
      settings.err_max       = source.pick(ERRORS_LOW * 8, 255);
      settings.min_ones      = source.pick(0, settings.check_words * SYMBOLS / 2);
      settings.timeout       = source.pick(20, 3000);
      source.word_rate       = source.pick(30, 100);
      source.errors_high     = source.pick(0, ERRORS_HIGH / 4);
      source.unusable_rate   = source.chance(30) ? 1 : 0;
      source.zero_rate       = source.pick(0, 1);
      source.ones_rate       = source.pick(0, 1);
      source.garbage_rate    = source.pick(0, 1);
      source.jump_rate       = source.pick(0, 1);
      source.sample_mode     = sample_mode_t'(source.pick(0, 3));
      grant_low              = source.pick(0, 5);
      grant_high             = grant_low + source.pick(0, 100);
      source.other_mode_rate = source.chance(20) ? 1 : 0;
      burst_enable           = source.chance(40);
      burst_words            = burst_enable && source.chance(80);
      source.pause_rate      = burst_words ? source.pick(0, 2) : 0;
      if (!load_running && !mode_request && !mode_running) begin
        if (source.chance(30)) begin
          mode_t mode = mode_t'(!active_mode);
          request_mode_change(mode, source.pick_l(mode), source.chance(30));
        end else begin
          new_tables(source.pick_l(active_mode));
        end
      end
      if (source.chance(30)) retrain_with_grant = 1'b1;
      else if (source.chance(30)) retrain_after_grant = source.pick(1, INSTALL_CYCLES - 2);
      else if (source.chance(30)) retrain_at_done = 1'b1;
      burst_level = burst_enable && source.chance(50);
      level_churn = source.chance(50);
      do_retrain();
      for (int step = source.pick(200, 3000); step > 0; step--) begin
        tick();
        if (source.chance(1) && source.chance(10)) retrain_request = 1'b1;
        if (source.chance(1) && source.chance(3)) reset_left = source.pick(1, 3);
        if (source.chance(1) && source.chance(5)) settings.err_max = source.pick(0, 255);
        if (source.chance(1) && source.chance(5)) settings.min_ones = source.pick(0, SYMBOLS * 4);
        if (!load_running && !mode_request && !mode_running && source.chance(1)) begin
          if (source.chance(3)) begin
            mode_t mode = mode_t'(!active_mode);
            request_mode_change(mode, source.pick_l(mode), source.chance(30));
            mode_retrain_request = source.chance(20);
          end else if (source.chance(5)) begin
            new_tables(source.pick_l(active_mode));
          end else if (burst_enable && source.chance(20)) begin
            switch_profile(source.chance(50) ? held_profile() : model.run_profile);
            if (source.chance(30)) active_l = l_t'(source.pick_l(active_mode));
          end else if (source.chance(3)) begin
            active_l = l_t'(source.pick_l(active_mode));
          end
        end
      end
      // the run profile comes back, so that a waiting load is served
      if (!load_running && !mode_request && !mode_running) switch_profile(model.run_profile);
      run(LOAD_CYCLES);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("not covered: %s", what));
  endfunction

  initial begin
    seed   = tb_util_pkg::plusarg_seed();
    source = new(seed);
    model  = new();
    default_knobs();
    active_mode = MODE_NRZ;
    line_mode   = MODE_NRZ;
    new_tables(L_MAX);
    rst_n                = 1'b0;
    retrain_request      = 1'b0;
    mode_retrain_request = 1'b0;
    mode_request         = 1'b0;
    mode_running         = 1'b0;
    reset_left           = 0;
    burst_enable         = 1'b0;
    burst_words          = 1'b0;
    active_profile       = '0;

    do_reset(4);
    run(50);
    cold_lock();
    loads_at_every_l();
    errors_above_limit();
    refused_seeds();
    limits();
    unusable_words();
    failed_groups();
    retrain_everywhere();
    resets_in_training();
    pam4_loads();
    other_mode_words();
    mode_restarts(MODE_NRZ, L_MIN);
    request_mode_change(MODE_NRZ, L_MAX, 1'b0);
    wait_mode_change("back to NRZ");
    other_mode_words();
    mode_restarts(MODE_PAM4, PAM4_L_MIN);
    burst_pauses();
    burst_second_group();
    burst_requests();
    burst_installs();
    continuous_redivide();
    level_rounding();
    saturation();
    full_count();
    soak();

    require(model.locks > 0, "lock");
    require(model.refusals[REFUSE_ERRORS] > 0, "group refused for errors");
    require(model.refusals[REFUSE_ONES] > 0, "group refused for ones");
    require(model.refusals[REFUSE_ZERO_SEED] > 0, "zero seed refused");
    require(model.errors_at_limit_pass > 0 && model.errors_at_limit_fail > 0, "errors at ERR_MAX");
    require(model.ones_at_limit_pass > 0 && model.ones_at_limit_fail > 0, "ones at MIN_ONES");
    require(model.timeouts > 1, "timeout");
    require(model.drops[DROP_UNUSABLE] > 0, "unusable word after lock");
    require(model.drops[DROP_FAILED_GROUP] > 0, "failed group");
    require(model.drops[DROP_FAILED_AT_COUNT] > 0, "failed group at TRAIN_COUNT");
    for (int cause = 0; cause < 3; cause++) begin
      require(model.unusable_in_lock[cause] > 0, "unusable cause in lock");
      require(model.unusable_in_accumulate[cause] > 0, "unusable cause in accumulation");
    end
    require(model.unusable_in_group > 0, "unusable word in a check group");
    for (int l = L_MIN; l <= L_MAX; l++) require(model.loads_at_l[l] > 0, "load at every L");
    require(model.empty_writes > 0, "pattern without samples");
    require(model.unused_writes > 0, "pattern above the load's L");
    require(model.low_entries > 0 && model.high_entries > 0, "entries at the range ends");
    for (int at = 0; at < AT_COUNT; at++) require(retrains_at[at] > 0, "retrain in every state");
    require(resets_in[AT_LOCK] + resets_in[AT_GROUP] > 0, "reset in lock");
    require(resets_in[AT_ACCUMULATE] > 0, "reset in accumulation");
    require(resets_in[AT_DIVIDE] > 0, "reset in a divide");
    require(resets_in[AT_DRAIN] > 0, "reset in an install");
    require(back_to_back > 0 && gaps > 0, "words back to back and with gaps");
    require(grants_at_once > 0, "grant in the first request cycle");
    require(full_runs > 0, "full TRAIN_COUNT");
    for (int l = PAM4_L_MIN; l <= PAM4_L_MAX; l++) begin
      require(model.pam4_loads_at_width[width_of(MODE_PAM4, l)] > 0, "PAM4 load at every L_p");
    end
    require(model.pam4_samples > 0, "PAM4 words accumulated");
    require(model.other_mode_in_lock > 0, "word of the other mode in lock");
    require(model.other_mode_in_group > 0, "word of the other mode in a check group");
    require(model.other_mode_in_accumulate > 0, "word of the other mode in accumulation");
    require(model.mode_restarts_at[TRAIN_IDLE] > 0, "mode change with the trainer idle");
    require(model.mode_restarts_at[TRAIN_LOCK] > 0, "mode restart in lock");
    require(model.mode_restarts_at[TRAIN_ACCUMULATE] > 0, "mode restart in accumulation");
    require(model.mode_restarts_waiting > 0, "mode restart with the load request waiting");
    require(model.mode_restarts_with_retrain > 0, "RETRAIN and mode restart in one cycle");
    require(mode_retrains_in_serve > 0, "RETRAIN with L_CHANGE");
    require(mode_retrains_during > 0, "RETRAIN during a mode change");
    for (int cause = 0; cause < PAUSE_CAUSES; cause++) begin
      require(model.pauses_in_lock[cause] > 0, "pause of every kind in lock");
      require(model.pauses_in_accumulate[cause] > 0, "pause of every kind in accumulation");
    end
    require(model.pauses_in_group > 0, "pause in a check group");
    require(model.pauses_at_timeout > 0, "pause at the lock-word limit");
    require(model.pauses_over_other_causes > 0, "pause of a word with other causes");
    require(model.resumed_runs > 0, "run resumed after a pause");
    require(model.second_group_locks > 0, "lock on a second group");
    require(model.second_group_locks_continuous > 0, "second group of continuous words");
    require(model.first_group_locks_continuous > 0, "first group ending on a continuous word");
    require(model.second_groups_refused_kept > 0, "failed second group with the sums kept");
    require(model.pauses_in_second_group > 0, "pause in a second group");
    require(model.unusable_in_second_group > 0, "unusable word in a second group");
    require(model.timeouts_in_second_group > 0, "TRAIN_TIMEOUT in a second group");
    require(model.clears_in_burst_mode > 0, "unusable word clears in burst mode");
    require(requests_held > 0, "load request held while another profile is active");
    require(model.installs_after_wait > 0, "install after its profile came back");
    require(model.redivides > 0, "divide again at another L");
    require(model.buffers_dropped > 0, "buffer dropped");
    require(model.unfitted_without_level > 0, "unfitted word used with LEVEL clear");
    require(model.last_in_continuous > 0, "last word outside burst mode");
    require(model.mean_rounded_up > 0 && model.mean_rounded_down > 0, "mean rounded both ways");
    require(model.negative_means > 0, "negative mean");
    require(shadow_bank_words > 0 && levels_changed > 0, "references of either bank, changed");
    require(results_seen > 0, "result buffer compared");

    $display("PASS tb_train seed=%0d cycles=%0d divides=%0d results=%0d locks=%0d", seed, cycle,
             model.divides, results_seen, model.locks,
             " refused=%0d/%0d/%0d drops=%0d/%0d/%0d timeouts=%0d", model.refusals[REFUSE_ERRORS],
             model.refusals[REFUSE_ONES], model.refusals[REFUSE_ZERO_SEED],
             model.drops[DROP_UNUSABLE], model.drops[DROP_FAILED_GROUP],
             model.drops[DROP_FAILED_AT_COUNT], model.timeouts, " largest_count=%0d empty=%0d",
             model.largest_count, model.empty_writes, " mode_changes=%0d pam4_loads=%0d/%0d",
             mode_changes, model.pam4_loads_at_width[width_of(MODE_PAM4, PAM4_L_MIN)],
             model.pam4_loads_at_width[width_of(MODE_PAM4, PAM4_L_MAX)], " other_mode=%0d/%0d/%0d",
             model.other_mode_in_lock, model.other_mode_in_group, model.drops[DROP_OTHER_MODE]);
    $finish;
  end

endmodule
