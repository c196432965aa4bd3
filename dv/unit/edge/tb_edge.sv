// =============================================================================
// tb_edge.sv : ingress, window and egress testbench
// =============================================================================

module tb_edge;
  import eru_pkg::*;
  import tb_util_pkg::*;

  localparam int WATCHDOG = 60000;
  localparam int MAX_WORDS = 40000;
  localparam int CODE_MAX = 2 ** SAMPLE_W - 1;
  localparam int CODE_MID = 2 ** (SAMPLE_W - 1);
  localparam int RAMP_WORDS = (CODE_MAX + SAMPLES) / SAMPLES;
  localparam int RUN_MAX = 255;
  localparam int SINCE_MAX = 127;
  localparam int HOLDOFF_WORDS = 3;

  // Preamble of eight symbols, two samples each, in codes about the burst's
  // level. Its period divides the samples of a word in both builds.
  localparam int PREAMBLE_SAMPLES = 16;

  function automatic int preamble_code(int index);
    int symbols[PREAMBLE_SAMPLES/2] = '{-27, -9, 27, 9, -26, 26, -10, 8};
    return symbols[(index%PREAMBLE_SAMPLES)/2] + index % 2;
  endfunction

  typedef enum int {
    DATA_RANDOM,
    DATA_LOW,
    DATA_HIGH,
    DATA_RAMP,
    DATA_LEVEL,
    DATA_SPIKE,
    DATA_PREAMBLE
  } data_kind_t;

  // Active mode of the table, held or switched every few cycles
  typedef enum int {
    MODES_NRZ,
    MODES_PAM4,
    MODES_MIXED
  } mode_policy_t;

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  logic clk;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_edge: watchdog expired at cycle %0d", cycle);
  end

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                                                      rst_n;
  logic                                                      adc_valid;
  logic                                                      adc_los;
  logic                                                      adc_burst;
  logic            [SAMPLES*SAMPLE_W-1:0]                    adc_data;
  cfg_t                                                      cfg;
  table_info_t                                               table_info;
  logic                                                      acquired;

  logic                                                      word_valid;
  sample_t         [         SAMPLES-1:0]                    word_samples;
  word_flags_t                                               word_flags;
  logic                                                      word_flag;
  logic            [    CLIP_COUNT_W-1:0]                    word_clip_count;
  logic                                                      word_flush;
  logic                                                      ingress_los;
  logic                                                      ingress_stuck;
  irq_t                                                      ingress_events;
  level_result_t                                             level;
  logic                                                      level_fail;
  profile_tag_t                                              burst_profile;

  symbol_samples_t [          BLOCKS-1:0][   BLOCK_SPAN-1:0] blocks;
  word_tag_t                                                 tag;

  logic            [          BLOCKS-1:0][BLOCK_SYMBOLS-1:0] egress_bits;
  word_tag_t                                                 egress_tag;
  logic                                                      dec_valid;
  logic                                                      dec_squelch;
  logic                                                      dec_burst;
  epoch_t                                                    dec_epoch;
  logic            [         SYMBOLS-1:0]                    dec_data;
  tap_t                                                      tap;

  eru_ingress u_ingress (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_valid (adc_valid),
      .i_adc_los   (adc_los),
      .i_adc_burst (adc_burst),
      .i_adc_data  (adc_data),
      .i_cfg       (cfg),
      .o_valid     (word_valid),
      .o_samples   (word_samples),
      .o_flags     (word_flags),
      .o_flag      (word_flag),
      .o_clip_count(word_clip_count),
      .o_flush     (word_flush),
      .o_los       (ingress_los),
      .o_stuck     (ingress_stuck),
      .o_level     (level),
      .o_level_fail(level_fail),
      .o_events    (ingress_events)
  );

  eru_window u_window (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (word_valid),
      .i_samples      (word_samples),
      .i_flags        (word_flags),
      .i_flush        (word_flush),
      .i_table_info   (table_info),
      .i_acquired     (acquired),
      .i_burst_profile(burst_profile),
      .o_blocks       (blocks),
      .o_tag          (tag)
  );

  eru_egress u_egress (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bits       (egress_bits),
      .i_tag        (egress_tag),
      .o_dec_valid  (dec_valid),
      .o_dec_squelch(dec_squelch),
      .o_dec_burst  (dec_burst),
      .o_dec_epoch  (dec_epoch),
      .o_dec_data   (dec_data),
      .o_tap        (tap)
  );

  // ===========================================================================
  // Checking
  // ===========================================================================

  int errors = 0;
  int checks = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= 20) $fatal(1, "tb_edge: too many errors");
    end
  endtask

  // ===========================================================================
  // Reference model of the ingress
  // ===========================================================================

  int     word_cycle            [MAX_WORDS];
  bit     word_start            [MAX_WORDS];
  bit     word_los              [MAX_WORDS];
  bit     word_stuck            [MAX_WORDS];
  bit     word_holdoff          [MAX_WORDS];
  bit     word_event_los        [MAX_WORDS];
  bit     word_event_stuck      [MAX_WORDS];
  int     word_clips            [MAX_WORDS];
  byte    word_mapped           [MAX_WORDS] [SAMPLES];
  bit     word_flagged          [MAX_WORDS];
  bit     word_acting           [MAX_WORDS];
  bit     word_burst_mode       [MAX_WORDS];
  int     word_profile_cycle    [MAX_WORDS];
  int     word_count = 0;

  int     reset_log             [        $];
  int     disable_log           [        $];

  bit     model_enable;
  bit     model_started;
  int     model_run;
  int     model_since;
  int     model_last;
  bit     model_los;
  bit     model_stuck;
  int     model_profile_cycle;

  // Level measurement of the burst, and the results still to come
  bit     level_open;
  int     level_count;
  int     level_words;
  int     level_first_mean;
  longint level_sum;
  longint level_deviation;
  int     level_due             [        $];
  int     level_mean            [        $];
  int     level_dev             [        $];
  int     level_checked = 0;
  int     level_dropped = 0;
  int     level_sizes = 0;
  int     level_ended = 0;
  int     level_last_mean;
  int     level_last_dev;

  // LEVEL_FAIL as it reads from each logged cycle on
  int     fail_cycle            [        $];
  bit     fail_value            [        $];
  bit     fail_reset            [        $];
  bit     fail_expected = 1'b0;
  int     fail_rises = 0;
  int     fail_flag_clears = 0;
  int     fail_reset_clears = 0;
  int     holdoff_ended = 0;
  int     run_restarted = 0;

  function automatic bit reset_in(int first, int last);
    foreach (reset_log[i]) begin
      if (reset_log[i] >= first && reset_log[i] <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient = value / divisor;
    if (value % divisor != 0 && (value < 0) != (divisor < 0)) quotient--;
    return quotient;
  endfunction

  function automatic int correct_sample(int code, bit polarity, int offset, int level,
                                        output bit clipped);
    int value;
    value = code - CODE_MID;
    if (polarity) value = (value == -64) ? 63 : -value;
    value = value + offset;
    if (value > 63) value = 63;
    if (value < -64) value = -64;
    clipped = 1'b0;
    if (value > level) begin
      value   = level;
      clipped = 1'b1;
    end else if (value < -level) begin
      value   = -level;
      clipped = 1'b1;
    end
    return value;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The model reads only the ingress fields of the configuration.
  function automatic void model_accept(int t, bit los, bit burst, logic [SAMPLES*SAMPLE_W-1:0] data,
                                       cfg_t settings);
    // verilator lint_on UNUSEDSIGNAL
    int n;
    int zeroed[SAMPLES];
    int corrected[SAMPLES];
    bit acting;
    bit all_low;
    bit all_high;
    bit clipped;
    n = word_count++;
    if (n >= MAX_WORDS) $fatal(1, "tb_edge: word record full");
    word_cycle[n] = t;
    word_start[n] = !model_started;
    word_los[n] = los;
    model_started = 1'b1;
    acting = burst && settings.burst_enable;
    word_flagged[n] = burst;
    word_acting[n] = acting;
    word_burst_mode[n] = settings.burst_enable;

    // Burst profile, by the arrival cycle of the flag, and none outside burst
    // mode until the next flag
    if (!settings.burst_enable) model_profile_cycle = -1;
    else if (acting) model_profile_cycle = t + INGRESS_LAT;
    word_profile_cycle[n] = model_profile_cycle;

    // railed run and stuck flag
    all_low = 1'b1;
    all_high = 1'b1;
    for (int i = 0; i < SAMPLES; i++) begin
      if (int'(data[i*SAMPLE_W+:SAMPLE_W]) != 0) all_low = 1'b0;
      if (int'(data[i*SAMPLE_W+:SAMPLE_W]) != CODE_MAX) all_high = 1'b0;
    end
    if ((all_low || all_high) && acting) begin
      if (model_run > 0) run_restarted++;
      model_run = 1;
    end else if (all_low || all_high) begin
      model_run = (model_run < RUN_MAX) ? model_run + 1 : RUN_MAX;
    end else begin
      model_run = 0;
    end
    word_stuck[n] = (settings.stuck_words != 0) && (model_run >= int'(settings.stuck_words));

    // holdoff
    if (los) begin
      word_holdoff[n] = 1'b0;
      model_since     = 0;
    end else if (acting) begin
      if (model_since < int'(settings.los_holdoff)) holdoff_ended++;
      word_holdoff[n] = 1'b0;
      model_since     = SINCE_MAX;
    end else begin
      word_holdoff[n] = model_since < int'(settings.los_holdoff);
      model_since     = (model_since < SINCE_MAX) ? model_since + 1 : SINCE_MAX;
    end

    // events
    word_event_los[n]   = los && !model_los;
    word_event_stuck[n] = word_stuck[n] && !model_stuck;
    model_los           = los;
    model_stuck         = word_stuck[n];

    // correction, zeroing and phase mapping
    word_clips[n]       = 0;
    for (int i = 0; i < SAMPLES; i++) begin
      zeroed[i] = correct_sample(
          int'(data[i*SAMPLE_W+:SAMPLE_W]),
          settings.polarity,
          int'(settings.offset),
          int'(settings.clip),
          clipped
      );
      if (clipped) word_clips[n]++;
      corrected[i] = zeroed[i];
      if (los || word_stuck[n]) zeroed[i] = 0;
    end

    // A flag that arrives no later than a result drops it, and opens the next
    // measurement on the words accepted after it. A LOS, stuck or
    // burst-mode-off word among those ends it, and LEVEL_FAIL follows the
    // flag or the ending word from its arrival cycle.
    if (acting) begin
      while (level_due.size() > 0 && level_due[level_due.size()-1] >= t + INGRESS_LAT) begin
        void'(level_due.pop_back());
        void'(level_mean.pop_back());
        void'(level_dev.pop_back());
        level_dropped++;
      end
      level_open      = 1'b1;
      level_count     = 0;
      level_words     = int'(settings.level_words);
      level_sum       = 0;
      level_deviation = 0;
      fail_cycle.push_back(t + INGRESS_LAT);
      fail_value.push_back(1'b0);
      fail_reset.push_back(1'b0);
    end else if (level_open && (!settings.burst_enable || los || word_stuck[n])) begin
      level_open = 1'b0;
      level_ended++;
      fail_cycle.push_back(t + INGRESS_LAT);
      fail_value.push_back(1'b1);
      fail_reset.push_back(1'b0);
    end else if (level_open) begin
      longint word_sum = 0;
      foreach (corrected[i]) word_sum += longint'(corrected[i]);
      if (level_count == 0) level_first_mean = int'(floor_div(4 * word_sum, longint'(SAMPLES)));
      level_sum += word_sum;
      foreach (corrected[i]) begin
        int spread = 4 * corrected[i] - level_first_mean;
        level_deviation += longint'((spread < 0) ? -spread : spread);
      end
      level_count++;
      if (level_count == level_words) begin
        level_last_mean = int'(floor_div(4 * level_sum, longint'(SAMPLES * level_words)));
        level_last_dev  = int'(floor_div(level_deviation, longint'(SAMPLES * level_words)));
        level_due.push_back(t + LEVEL_LAT);
        level_mean.push_back(level_last_mean);
        level_dev.push_back(level_last_dev);
        level_open = 1'b0;
      end
    end
    for (int i = 0; i < SAMPLES; i++) begin
      if (!settings.phase) word_mapped[n][i] = byte'(zeroed[i]);
      else if (i > 0) word_mapped[n][i] = byte'(zeroed[i-1]);
      else word_mapped[n][i] = byte'(word_start[n] ? 0 : model_last);
    end
    model_last = zeroed[SAMPLES-1];
  endfunction

  // ===========================================================================
  // Table info and acquisition, a known function of the cycle
  // ===========================================================================

  function automatic logic bank_at(int t);
    return (t / 2) % 2 == 1;
  endfunction

  function automatic epoch_t epoch_at(int t);
    return epoch_t'(5 * t);
  endfunction

  function automatic l_t l_at(int t, mode_t mode);
    if (mode == MODE_PAM4) return l_t'(PAM4_L_MIN + t % PAM4_L_MAX);
    return l_t'(L_MIN + t % (L_MAX - L_MIN + 1));
  endfunction

  mode_policy_t mode_policy = MODES_MIXED;
  mode_t        mode_log                  [WATCHDOG+2];

  function automatic mode_t mode_at(int t);
    case (mode_policy)
      MODES_NRZ:  return MODE_NRZ;
      MODES_PAM4: return MODE_PAM4;
      default:    return ((t / 3) % 2 == 1) ? MODE_PAM4 : MODE_NRZ;
    endcase
  endfunction

  // Profiles of the active bank and of the flag arriving in a cycle, logged
  // as driven
  bit           profiles_match = 1'b0;
  profile_tag_t active_profile_log    [WATCHDOG+2];
  profile_tag_t burst_profile_log     [WATCHDOG+2];

  function automatic profile_tag_t word_profile(int n);
    return (word_profile_cycle[n] < 0) ? '0 : burst_profile_log[word_profile_cycle[n]];
  endfunction

  function automatic profile_tag_t active_profile_at(int t);
    profile_tag_t tag;
    tag.valid = profiles_match || (t % 41) >= 4;
    tag.index = profiles_match ? profile_t'(1) : profile_t'((t / 29) % 3);
    return tag;
  endfunction

  function automatic profile_tag_t burst_profile_at(int t);
    profile_tag_t tag;
    tag.valid = profiles_match || (t % 37) >= 5;
    tag.index = profiles_match ? profile_t'(1) : profile_t'((t / 11) % 3);
    return tag;
  endfunction

  function automatic table_info_t info_at(int t);
    table_info_t info;
    info                  = '0;
    mode_log[t]           = mode_at(t);
    info.bank             = bank_at(t);
    info.active_epoch     = epoch_at(t);
    info.active_mode      = mode_log[t];
    info.active_l         = l_at(t, mode_log[t]);
    active_profile_log[t] = active_profile_at(t);
    info.active_profile   = active_profile_log[t];
    info.shadow_profile   = burst_profile_at(t + 1);
    info.shadow_epoch     = epoch_t'(3 * t);
    info.shadow_mode      = mode_t'(t % 2);
    info.shadow_l         = l_t'(L_MAX - t % 4);
    info.active_fitted    = fitted_at(t);
    info.shadow_fitted    = !fitted_at(t);
    return info;
  endfunction

  function automatic logic fitted_at(int t);
    return (t % 7) >= 3;
  endfunction

  function automatic bit acquired_at(int t);
    return (t % 23) >= 4;
  endfunction

  // ===========================================================================
  // Ingress output check
  // ===========================================================================

  int ingress_next = 0;

  function automatic bit flush_expected(int t);
    foreach (disable_log[i]) begin
      if (disable_log[i] + 3 == t && !reset_in(disable_log[i] + 1, disable_log[i] + 2)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_ingress();
    bit matched = 1'b0;
    while (ingress_next < word_count && word_cycle[ingress_next] + INGRESS_LAT <= cycle) begin
      int n = ingress_next;
      ingress_next++;
      if (reset_in(word_cycle[n], word_cycle[n] + INGRESS_LAT - 1)) continue;
      if (word_cycle[n] + INGRESS_LAT < cycle) begin
        check(1'b0, $sformatf("word %0d missing at the ingress output", n));
        continue;
      end
      matched = 1'b1;
      check(word_valid, $sformatf("word %0d not valid at the ingress output", n));
      check(word_flags.start == word_start[n], $sformatf("word %0d start flag", n));
      check(word_flags.los == word_los[n], $sformatf("word %0d LOS flag", n));
      check(word_flags.stuck == word_stuck[n], $sformatf("word %0d stuck flag", n));
      check(word_flags.holdoff == word_holdoff[n], $sformatf("word %0d holdoff flag", n));
      check(word_flags.flagged == word_flagged[n] && word_flags.burst_mode == word_burst_mode[n],
            $sformatf("word %0d burst flag and mode", n));
      check(word_flag == word_acting[n], $sformatf(
            "word %0d acting flag %b, expected %b", n, word_flag, word_acting[n]));
      check(int'(word_clip_count) == word_clips[n], $sformatf(
            "word %0d clip count %0d, expected %0d", n, word_clip_count, word_clips[n]));
      check(ingress_los == word_los[n] && ingress_stuck == word_stuck[n], $sformatf(
            "word %0d LOS and stuck status", n));
      check(
          ingress_events[IRQ_LOS] == word_event_los[n] &&
            ingress_events[IRQ_STUCK] == word_event_stuck[n] &&
            (ingress_events & ~(irq_t'(1) << IRQ_LOS | irq_t'(1) << IRQ_STUCK)) == '0,
          $sformatf("word %0d events %b", n, ingress_events));
      for (int i = 0; i < SAMPLES; i++) begin
        if (int'(word_samples[i]) != int'(word_mapped[n][i])) begin
          check(1'b0, $sformatf(
                "word %0d sample %0d is %0d, expected %0d",
                n,
                i,
                int'(word_samples[i]),
                word_mapped[n][i]
                ));
          break;
        end
      end
    end
    if (!matched) begin
      check(!word_valid, "ingress output valid without an accepted word");
      check(!word_flag, "acting flag without an accepted word");
      check(ingress_events == '0, "ingress event without a word");
    end
    check(word_flush == flush_expected(cycle), $sformatf("flush marker is %b", word_flush));
  endtask

  // Level results, due LEVEL_LAT cycles after the last word's acceptance
  task automatic check_level();
    bit matched = 1'b0;
    while (level_due.size() > 0 && level_due[0] <= cycle) begin
      int due = level_due.pop_front();
      int mean = level_mean.pop_front();
      int deviation = level_dev.pop_front();
      if (reset_in(due - LEVEL_LAT, due - 1)) continue;
      if (due < cycle) begin
        check(1'b0, $sformatf("level result due in cycle %0d missing", due));
        continue;
      end
      matched = 1'b1;
      level_checked++;
      check(level.valid, "level result not valid");
      check(int'(level.level.mean) == mean && int'(level.level.dev) == deviation, $sformatf(
            "level mean %0d deviation %0d (%b), expected %0d and %0d",
            level.level.mean,
            level.level.dev,
            level,
            mean,
            deviation
            ));
    end
    if (!matched) check(!level.valid, "level result without a measurement");
  endtask

  task automatic check_level_fail();
    bit value;
    bit by_reset;
    while (fail_cycle.size() > 0 && fail_cycle[0] <= cycle) begin
      void'(fail_cycle.pop_front());
      value    = fail_value.pop_front();
      by_reset = fail_reset.pop_front();
      if (fail_expected && !value && by_reset) fail_reset_clears++;
      if (fail_expected && !value && !by_reset) fail_flag_clears++;
      if (!fail_expected && value) fail_rises++;
      fail_expected = value;
    end
    check(level_fail == fail_expected, $sformatf(
          "LEVEL_FAIL %b, expected %b", level_fail, fail_expected));
  endtask

  // ===========================================================================
  // Window release record and check
  // ===========================================================================

  int                                           seen_cycle [$];
  word_tag_t                                    seen_tag   [$];
  symbol_samples_t [BLOCKS-1:0][BLOCK_SPAN-1:0] seen_blocks[$];

  task automatic collect_release();
    if (tag.valid) begin
      seen_cycle.push_back(cycle);
      seen_tag.push_back(tag);
      seen_blocks.push_back(blocks);
    end
  endtask

  // Release cycle by the three rules of the latency section, first rule first
  function automatic void expected_release(int n, output int release_cycle, output bit tail,
                                           output bit limit);
    int accept_cycle = word_cycle[n];
    bit next_known = n + 1 < word_count;
    tail  = 1'b0;
    limit = 1'b0;

    // flush by the first clearing write from the accept cycle on
    foreach (disable_log[i]) begin
      if (disable_log[i] >= accept_cycle) begin
        if (disable_log[i] < accept_cycle + HOLD_MAX
            && !(next_known && word_cycle[n+1] <= disable_log[i])) begin
          release_cycle = disable_log[i] + 4;
          return;
        end
        break;
      end
    end

    // normal release by a successor of the same stream
    if (next_known && !word_start[n+1] && word_cycle[n+1] <= accept_cycle + 1 + HOLD_MAX) begin
      release_cycle = word_cycle[n+1] + 3;
      tail          = 1'b1;
      return;
    end

    release_cycle = accept_cycle + 4 + HOLD_MAX;
    limit         = 1'b1;
  endfunction

  function automatic int span_sample(int n, bit tail, int symbol, int phase);
    if (symbol < 0) return word_start[n] ? 0 : int'(word_mapped[n-1][2*(SYMBOLS+symbol)+phase]);
    if (symbol < SYMBOLS) return int'(word_mapped[n][2*symbol+phase]);
    return tail ? int'(word_mapped[n+1][2*(symbol-SYMBOLS)+phase]) : 0;
  endfunction

  // A PAM4 symbol on bit positions 2m and 2m + 1 is read at position 2m, as
  // the phase-0 samples of both positions. Odd positions are not checked.
  function automatic bit placed_checked(mode_t mode, int symbol);
    return mode == MODE_NRZ || symbol % 2 == 0;
  endfunction

  function automatic int placed_sample(mode_t mode, int n, bit tail, int symbol, int phase);
    if (mode == MODE_PAM4) return span_sample(n, tail, symbol + phase, 0);
    return span_sample(n, tail, symbol, phase);
  endfunction

  int release_words = 0;
  int release_pam4 = 0;
  int pam4_unused_at[3] = '{0, 0, 0};
  int pam4_used_at_two = 0;
  int release_absent = 0;
  int release_los = 0;
  int release_stuck = 0;
  int release_holdoff = 0;
  int release_limit = 0;
  int release_tap_unused = 0;
  int release_profile = 0;
  int release_burst_clean = 0;
  int release_burst_edge = 0;
  int release_last_los = 0;
  int release_last_flag = 0;
  int release_last_flagged = 0;
  int release_flag_off = 0;
  int release_last_absent = 0;

  task automatic check_releases();
    int           k = 0;
    int           seq = -1;
    int           previous_release = 0;
    int           release_cycle;
    bit           tail;
    bit           limit;
    bit           previous_limit = 1'b0;
    bit           tap_unused;
    bit           head;
    mode_t        mode;
    int           tap_symbol;
    int           tap_position;
    squelch_t     squelch;
    bit           burst_word;
    bit           last;
    profile_tag_t active_profile;
    for (int n = 0; n < word_count; n++) begin
      expected_release(n, release_cycle, tail, limit);
      if (reset_in(word_cycle[n], release_cycle - 1)) continue;
      check(release_cycle < cycle, $sformatf("word %0d not yet released at the end", n));
      if (seq < 0 || reset_in(previous_release, release_cycle - 1)) begin
        seq            = 0;
        previous_limit = 1'b0;
      end else begin
        seq = seq + 1;
      end
      previous_release = release_cycle;
      mode = mode_log[release_cycle-1];

      // The tap pattern at L_MAX, b(T) down to b(T - 5) in NRZ and b(2T + 1)
      // down to b(2T - 4) in PAM4, is unused after a hold-limit release when
      // it reaches into the word before.
      if (mode == MODE_PAM4) begin
        tap_symbol   = seq % (SYMBOLS / 2);
        tap_position = 2 * tap_symbol + 1;
      end else begin
        tap_symbol   = seq % SYMBOLS;
        tap_position = tap_symbol;
      end
      tap_unused = previous_limit && tap_position - L_MAX < 0;
      if (mode == MODE_PAM4 && previous_limit) begin
        if (tap_symbol < 2) pam4_unused_at[tap_symbol]++;
        if (tap_symbol == 2 && !tap_unused) pam4_used_at_two++;
      end
      previous_limit = limit;
      head = !word_start[n];
      burst_word = word_burst_mode[n];
      active_profile = active_profile_log[release_cycle-1];
      squelch.absent = !head || !tail;
      squelch.los = word_los[n] ||
          (!burst_word && ((head && word_los[n-1]) || (tail && word_los[n+1])));
      squelch.stuck = word_stuck[n] ||
          (!burst_word && ((head && word_stuck[n-1]) || (tail && word_stuck[n+1])));
      squelch.holdoff = word_holdoff[n];
      squelch.acquire = !acquired_at(release_cycle - 1);
      squelch.profile = burst_word && !(word_profile(n).valid && word_profile(n) == active_profile);
      // last word of a burst: a present successor that is LOS-flagged or
      // carries a flag that acts
      last = tail && (word_los[n+1] || (word_flagged[n+1] && word_burst_mode[n+1]));
      if (k >= seen_cycle.size()) begin
        check(1'b0, $sformatf("word %0d never released", n));
        continue;
      end
      release_words++;
      if (mode == MODE_PAM4) release_pam4++;
      if (squelch.absent) release_absent++;
      if (squelch.los) release_los++;
      if (squelch.stuck) release_stuck++;
      if (squelch.holdoff) release_holdoff++;
      if (limit) release_limit++;
      if (squelch.profile) release_profile++;
      if (burst_word && squelch == '0) release_burst_clean++;
      if (burst_word && !squelch.los && ((head && word_los[n-1]) || (tail && word_los[n+1])))
        release_burst_edge++;
      if (tap_unused && mode == MODE_NRZ) release_tap_unused++;
      if (last && word_los[n+1]) release_last_los++;
      if (last && word_flagged[n+1] && word_burst_mode[n+1]) release_last_flag++;
      if (last && word_flagged[n] && word_burst_mode[n]) release_last_flagged++;
      if (tail && word_flagged[n+1] && !word_burst_mode[n+1] && !word_los[n+1]) release_flag_off++;
      if (!tail && n + 1 < word_count && (word_los[n+1] || word_flagged[n+1]))
        release_last_absent++;
      check(seen_tag[k].last == last, $sformatf(
            "word %0d last %b, expected %b", n, seen_tag[k].last, last));
      check(seen_cycle[k] == release_cycle, $sformatf(
            "word %0d released in cycle %0d, expected %0d", n, seen_cycle[k], release_cycle));
      check(seen_tag[k].squelch == squelch, $sformatf(
            "word %0d squelch %b, expected %b", n, seen_tag[k].squelch, squelch));
      check(seen_tag[k].bank == bank_at(release_cycle - 1) && seen_tag[k].epoch == epoch_at(
            release_cycle - 1) && seen_tag[k].mode == mode && seen_tag[k].l == l_at(
            release_cycle - 1, mode), $sformatf("word %0d table stamp", n));
      check(seen_tag[k].fitted == fitted_at(release_cycle - 1), $sformatf(
            "word %0d fitted %b, expected %b", n, seen_tag[k].fitted, fitted_at(release_cycle - 1)
            ));
      check(
          seen_tag[k].flagged == word_flagged[n] && seen_tag[k].burst_mode == burst_word &&
              seen_tag[k].profile == active_profile,
          $sformatf(
          "word %0d burst fields %b %b %b, expected %b %b %b",
          n,
          seen_tag[k].flagged,
          seen_tag[k].burst_mode,
          seen_tag[k].profile,
          word_flagged[n],
          burst_word,
          active_profile
          ));
      check(int'(seen_tag[k].seq) == seq % 256, $sformatf(
            "word %0d seq %0d, expected %0d", n, seen_tag[k].seq, seq % 256));
      check(int'(seen_tag[k].tap_pos) == tap_position, $sformatf(
            "word %0d %s tap position %0d, expected %0d",
            n,
            mode.name(),
            seen_tag[k].tap_pos,
            tap_position
            ));
      check(seen_tag[k].tap_unused == tap_unused, $sformatf(
            "word %0d tap unused %b, expected %b", n, seen_tag[k].tap_unused, tap_unused));
      for (int phase = 0; phase < PHASES; phase++) begin
        int expected;
        if (mode == MODE_PAM4) expected = int'(word_mapped[n][2*(2*tap_symbol+phase)]);
        else expected = int'(word_mapped[n][2*tap_symbol+phase]);
        check(int'(seen_tag[k].tap_samples[phase]) == expected, $sformatf(
              "word %0d %s tap sample %0d", n, mode.name(), phase));
      end
      for (int block = 0; block < BLOCKS; block++) begin
        for (int i = 0; i < BLOCK_SPAN; i++) begin
          int symbol = block * BLOCK_SYMBOLS - HEAD + i;
          if (!placed_checked(mode, symbol)) continue;
          for (int phase = 0; phase < PHASES; phase++) begin
            int expected = placed_sample(mode, n, tail, symbol, phase);
            if (int'(seen_blocks[k][block][i][phase]) != expected) begin
              check(1'b0, $sformatf(
                    "word %0d %s block %0d symbol %0d phase %0d is %0d, expected %0d",
                    n,
                    mode.name(),
                    block,
                    i,
                    phase,
                    int'(seen_blocks[k][block][i][phase]),
                    expected
                    ));
            end
          end
        end
      end
      k++;
    end
    check(k == seen_cycle.size(), $sformatf("%0d releases seen, %0d expected", seen_cycle.size(), k
          ));
  endtask

  // ===========================================================================
  // Egress model and check
  // ===========================================================================

  int                      egress_cycle          [$];
  logic      [SYMBOLS-1:0] egress_word           [$];
  word_tag_t               egress_words_tag      [$];
  logic      [  L_MAX-1:0] egress_previous;
  int                      egress_checked = 0;
  int                      egress_squelched = 0;
  int                      egress_pam4_early = 0;
  int                      egress_flagged = 0;

  task automatic check_idle_egress();
    check(
        !dec_valid && !dec_squelch && !dec_burst && dec_epoch == '0 && dec_data == '0 && !tap.valid,
        "decision port not idle");
  endtask

  task automatic check_egress();
    bit matched = 1'b0;
    while (egress_cycle.size() > 0 && egress_cycle[0] + EGRESS_LAT <= cycle) begin
      int                      u = egress_cycle.pop_front();
      logic      [SYMBOLS-1:0] bits = egress_word.pop_front();
      word_tag_t               word_tag = egress_words_tag.pop_front();
      bit                      squelched;
      pattern_t                pattern;
      int                      newest;
      if (reset_in(u, u + EGRESS_LAT - 1)) continue;
      if (u + EGRESS_LAT < cycle) begin
        check(1'b0, "egress word lost");
        continue;
      end
      matched   = 1'b1;
      squelched = word_tag.squelch != '0;

      // b(T) down to b(T - 5) in NRZ, b(2T + 1) down to b(2T - 4) for PAM4
      // symbol T, negative positions from the word before
      newest    = int'(word_tag.tap_pos);
      if (word_tag.mode == MODE_PAM4 && newest < L_MAX) egress_pam4_early++;
      for (int j = 0; j <= L_MAX; j++) begin
        int position = newest - j;
        pattern[L_MAX-j] = (position >= 0) ? bits[position] : egress_previous[L_MAX+position];
      end
      check(dec_valid, "decision word missing");
      check(dec_squelch == squelched, "decision squelch");
      check(dec_burst == word_tag.flagged, "decision burst flag");
      if (dec_burst) egress_flagged++;
      check(dec_epoch == word_tag.epoch, "decision epoch");
      check(dec_data == (squelched ? '0 : bits), "decision data");
      check(tap.valid && tap.tag == word_tag, "tap tag");
      check(tap.decisions == bits, "tap decisions");
      check(tap.previous == egress_previous, "tap previous bits");
      check(tap.pattern == pattern, $sformatf(
            "tap pattern %b, expected %b at %0d", tap.pattern, pattern, word_tag.tap_pos));
      egress_previous = bits[SYMBOLS-1-:L_MAX];
      egress_checked++;
      if (squelched) egress_squelched++;
    end
    if (!matched) check_idle_egress();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  bit         stim_reset;
  bit         stim_valid;
  bit         stim_los;
  bit         stim_burst;
  data_kind_t stim_kind;
  cfg_t       stim_cfg;
  bit         stim_egress_valid;
  int         egress_seq;

  int         ramp_start;
  int         los_positions        [4] = '{1, 4, 8, 9};
  int         level_center;
  int         level_spread;
  int         spike_index;
  int         spike_delta;
  int         preamble_position;
  int         preamble_start;

  // Statistics of the preamble alone, from its pattern: every measured word
  // holds SAMPLES / PREAMBLE_SAMPLES whole periods, and so does the first.
  int         preamble_checked = 0;

  task automatic check_preamble_level(int start);
    int period_sum = 0;
    int period_deviation = 0;
    int mean;
    int deviation;
    for (int i = 0; i < PREAMBLE_SAMPLES; i++)
      period_sum += level_center + preamble_code(i) - CODE_MID;
    mean = int'(floor_div(longint'(4 * period_sum), longint'(PREAMBLE_SAMPLES)));
    for (int i = 0; i < PREAMBLE_SAMPLES; i++) begin
      int spread = 4 * (level_center + preamble_code(i) - CODE_MID) - mean;
      period_deviation += (spread < 0) ? -spread : spread;
    end
    deviation = int'(floor_div(longint'(period_deviation), longint'(PREAMBLE_SAMPLES)));
    check(level_last_mean == mean && level_last_dev == deviation, $sformatf(
          "preamble from sample %0d: level %0d %0d, expected %0d %0d",
          start,
          level_last_mean,
          level_last_dev,
          mean,
          deviation
          ));
    preamble_checked++;
  endtask

  function automatic logic [SAMPLES*SAMPLE_W-1:0] make_data(data_kind_t kind);
    logic [SAMPLES*SAMPLE_W-1:0] data;
    for (int i = 0; i < SAMPLES; i++) begin
      case (kind)
        DATA_LOW:  data[i*SAMPLE_W+:SAMPLE_W] = '0;
        DATA_HIGH: data[i*SAMPLE_W+:SAMPLE_W] = '1;
        DATA_RAMP: data[i*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(ramp_start + i);
        DATA_SPIKE: begin
          int code = level_center + ((i == spike_index) ? spike_delta : 0);
          data[i*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(code);
        end
        DATA_LEVEL: begin
          int code = level_center + $urandom_range(0, 2 * level_spread) - level_spread;
          data[i*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'((code < 0) ? 0 : (code > CODE_MAX) ? CODE_MAX : code);
        end
        // dark before the burst's first sample, then the preamble
        DATA_PREAMBLE: begin
          int code = CODE_MID + $urandom_range(0, 4) - 2;
          if (i >= preamble_start) begin
            code = level_center + preamble_code(preamble_position + i - preamble_start);
          end
          data[i*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(code);
        end
        default:   data[i*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'($urandom_range(0, CODE_MAX));
      endcase
    end
    return data;
  endfunction

  function automatic word_tag_t make_egress_tag();
    word_tag_t word_tag;
    int tap_symbol;
    word_tag                 = '0;
    word_tag.valid           = 1'b1;
    word_tag.bank            = 1'($urandom_range(0, 1));
    word_tag.epoch           = epoch_t'($urandom_range(0, 15));
    word_tag.mode            = mode_t'($urandom_range(0, 1));
    word_tag.l               = l_t'(urandom_l(MODE_NRZ));
    word_tag.squelch         = '0;
    word_tag.squelch.absent  = $urandom_range(0, 9) == 0;
    word_tag.squelch.los     = $urandom_range(0, 9) == 0;
    word_tag.squelch.stuck   = $urandom_range(0, 19) == 0;
    word_tag.squelch.holdoff = $urandom_range(0, 19) == 0;
    word_tag.squelch.acquire = $urandom_range(0, 9) == 0;
    word_tag.squelch.profile = $urandom_range(0, 9) == 0;
    word_tag.flagged         = $urandom_range(0, 3) == 0;
    word_tag.burst_mode      = $urandom_range(0, 1) == 0;
    word_tag.profile         = profile_tag_t'($urandom);
    word_tag.fitted          = $urandom_range(0, 1) == 0;
    word_tag.last            = $urandom_range(0, 7) == 0;
    word_tag.tap_pos         = SYMBOL_W'($urandom_range(0, SYMBOLS - 1));
    if (word_tag.mode == MODE_PAM4) begin
      word_tag.l = l_t'(urandom_l(MODE_PAM4));
      tap_symbol = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 2) :
          $urandom_range(0, SYMBOLS / 2 - 1);
      word_tag.tap_pos = SYMBOL_W'(2 * tap_symbol + 1);
    end
    word_tag.tap_unused  = $urandom_range(0, 3) == 0;
    word_tag.tap_samples = symbol_samples_t'($urandom);
    word_tag.seq         = seq_t'(egress_seq);
    egress_seq++;
    return word_tag;
  endfunction

  // Every falling edge checks the outputs of the cycle, then drives its inputs
  // from the stimulus the sequence has set.
  initial begin : drive
    logic [SAMPLES*SAMPLE_W-1:0] data;
    // reset is driven from time 0, so that the first edge already resets
    rst_n     = 1'b0;
    adc_valid = 1'b0;
    forever begin
      @(negedge clk);
      check_ingress();
      collect_release();
      check_egress();
      check_level();
      check_level_fail();

      data = make_data(stim_kind);
      if (stim_kind == DATA_RAMP) ramp_start = ramp_start + SAMPLES;
      if (stim_kind == DATA_PREAMBLE) begin
        preamble_position = preamble_position + SAMPLES - preamble_start;
        preamble_start    = 0;
      end
      rst_n                    = !stim_reset;
      adc_valid                = stim_valid;
      adc_los                  = stim_los;
      adc_burst                = stim_burst;
      burst_profile            = burst_profile_at(cycle);
      burst_profile_log[cycle] = burst_profile;
      adc_data                 = data;
      cfg                      = stim_cfg;
      table_info               = info_at(cycle);
      acquired                 = acquired_at(cycle);

      egress_tag               = '0;
      egress_bits              = '0;
      if (stim_egress_valid) begin
        egress_tag = make_egress_tag();
        for (int block = 0; block < BLOCKS; block++) egress_bits[block] = $urandom;
        if (!stim_reset) begin
          egress_cycle.push_back(cycle);
          egress_word.push_back(egress_bits);
          egress_words_tag.push_back(egress_tag);
        end
      end
      if (stim_reset) egress_seq = 0;

      if (stim_reset) begin
        reset_log.push_back(cycle);
        model_enable        = 1'b0;
        model_started       = 1'b0;
        model_run           = 0;
        model_since         = SINCE_MAX;
        model_los           = 1'b0;
        model_stuck         = 1'b0;
        model_profile_cycle = -1;
        level_open          = 1'b0;
        egress_previous     = '0;
        while (fail_cycle.size() > 0 && fail_cycle[fail_cycle.size()-1] > cycle) begin
          void'(fail_cycle.pop_back());
          void'(fail_value.pop_back());
          void'(fail_reset.pop_back());
        end
        fail_cycle.push_back(cycle + 1);
        fail_value.push_back(1'b0);
        fail_reset.push_back(1'b1);
      end else begin
        if (model_enable && !stim_cfg.enable) disable_log.push_back(cycle - 1);
        if (!stim_cfg.enable) model_started = 1'b0;
        if (stim_valid && stim_cfg.enable)
          model_accept(cycle, stim_los, stim_burst, data, stim_cfg);
        model_enable = stim_cfg.enable;
      end
    end
  end

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic send_word(bit los = 1'b0, data_kind_t kind = DATA_RANDOM, bit burst = 1'b0);
    stim_valid = 1'b1;
    stim_los   = los;
    stim_burst = burst;
    stim_kind  = kind;
    tick();
    stim_burst = 1'b0;
  endtask

  task automatic send_idle(int count);
    repeat (count) begin
      stim_valid = 1'b0;
      stim_los   = 1'($urandom_range(0, 1));
      stim_burst = 1'($urandom_range(0, 1));
      stim_kind  = DATA_RANDOM;
      tick();
    end
  endtask

  // Let the held words leave, reset for one cycle, then enable
  task automatic restart();
    send_idle(HOLD_MAX + 6);
    stim_reset = 1'b1;
    send_idle(1);
    stim_reset      = 1'b0;
    stim_cfg.enable = 1'b1;
  endtask

  // The clearing write ends in the last cycle sent, and ENABLE reads 0 for
  // the given number of cycles, at least 2, before the setting write ends.
  task automatic toggle_enable(int cleared);
    stim_cfg.enable = 1'b0;
    send_idle(cleared);
    stim_cfg.enable = 1'b1;
  endtask

  task automatic randomize_settings();
    stim_cfg.polarity = 1'($urandom_range(0, 1));
    stim_cfg.phase    = 1'($urandom_range(0, 1));
    case ($urandom_range(
        0, 3
    ))
      0:       stim_cfg.offset = '0;
      1:       stim_cfg.offset = sample_t'(63);
      2:       stim_cfg.offset = sample_t'(-64);
      default: stim_cfg.offset = sample_t'($urandom_range(0, CODE_MAX));
    endcase
    stim_cfg.clip = ($urandom_range(0, 2) == 0) ? 6'd63 : 6'($urandom_range(0, 63));
  endtask

  task automatic default_settings();
    stim_cfg.polarity    = 1'b0;
    stim_cfg.phase       = 1'b0;
    stim_cfg.offset      = '0;
    stim_cfg.clip        = 6'd63;
    stim_cfg.stuck_words = 8'd8;
    stim_cfg.los_holdoff = 7'(HOLDOFF_WORDS);
    stim_cfg.level_words = LEVEL_WORDS_W'(LEVEL_WORDS_RESET);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    model_enable        = 1'b0;
    model_started       = 1'b0;
    model_run           = 0;
    model_since         = SINCE_MAX;
    model_last          = 0;
    model_los           = 1'b0;
    model_stuck         = 1'b0;
    egress_previous     = '0;
    egress_seq          = 0;
    ramp_start          = 0;
    stim_valid          = 1'b0;
    stim_los            = 1'b0;
    stim_burst          = 1'b0;
    stim_kind           = DATA_RANDOM;
    model_profile_cycle = -1;
    level_open          = 1'b0;
    level_center        = CODE_MID;
    level_spread        = 20;
    preamble_position   = 0;
    preamble_start      = 0;
    stim_egress_valid   = 1'b0;
    stim_cfg            = '0;
    default_settings();

    // reset, with a word presented and enabled in its first cycle
    stim_cfg.enable = 1'b1;
    stim_reset      = 1'b1;
    send_word();
    stim_cfg.enable = 1'b0;
    repeat (3) send_word();
    stim_reset = 1'b0;

    // words presented while disabled are ignored
    repeat (2) send_word();
    stim_cfg.enable = 1'b1;

    // continuous input
    repeat (12) send_word();

    // gaps of 1, HOLD_MAX, HOLD_MAX + 1 and HOLD_MAX - 1 cycles
    send_idle(1);
    send_word();
    send_idle(HOLD_MAX);
    send_word();
    send_idle(HOLD_MAX + 1);
    send_word();
    send_idle(HOLD_MAX - 1);
    repeat (4) send_word();

    // settings changed in every cycle
    repeat (30) begin
      randomize_settings();
      send_word();
    end
    default_settings();

    // every code under every polarity, offset and clip level
    for (int polarity = 0; polarity < 2; polarity++) begin
      for (int offset = -64; offset < 64; offset++) begin
        for (int clip = 0; clip < 64; clip++) begin
          stim_cfg.polarity = 1'(polarity);
          stim_cfg.offset   = sample_t'(offset);
          stim_cfg.clip     = 6'(clip);
          repeat (RAMP_WORDS) send_word(1'b0, DATA_RAMP);
        end
      end
    end
    default_settings();

    // LOS span and holdoff
    repeat (3) send_word();
    send_word(1'b1);
    repeat (6) send_word();
    repeat (2) send_word(1'b1);
    repeat (2) send_word();
    send_word(1'b1);
    send_idle(HOLD_MAX + 1);
    repeat (5) send_word();

    // stuck ADC at each rail, then with detection off
    stim_cfg.stuck_words = 8'd3;
    repeat (5) send_word(1'b0, DATA_LOW);
    send_word();
    repeat (2) send_word(1'b0, DATA_HIGH);
    send_word();
    repeat (4) send_word(1'b0, DATA_HIGH);
    repeat (2) send_word();
    stim_cfg.stuck_words = 8'd0;
    repeat (4) send_word(1'b0, DATA_LOW);
    send_word();

    // railed run past the run counter's limit, at the largest STUCK_WORDS
    stim_cfg.stuck_words = 8'(RUN_MAX);
    repeat (RUN_MAX + 8) send_word(1'b0, DATA_HIGH);
    repeat (2) send_word();
    default_settings();

    // disable in the cycle a LOS word is presented
    repeat (2) send_word();
    send_word(1'b1);
    stim_cfg.enable = 1'b0;
    send_word();
    send_idle(8);

    // restart with PHASE = 1, flush after a gap
    stim_cfg.phase  = 1'b1;
    stim_cfg.enable = 1'b1;
    repeat (4) send_word();
    send_idle(10);
    stim_cfg.enable = 1'b0;
    send_idle(10);
    stim_cfg.phase  = 1'b0;

    // hold limit before disable
    stim_cfg.enable = 1'b1;
    send_word();
    send_idle(HOLD_MAX + 5);
    stim_cfg.enable = 1'b0;
    send_idle(6);

    // disable on the hold-limit cycle and one cycle before it
    stim_cfg.enable = 1'b1;
    send_word();
    send_idle(HOLD_MAX);
    stim_cfg.enable = 1'b0;
    send_idle(6);
    stim_cfg.enable = 1'b1;
    send_word();
    send_idle(HOLD_MAX - 1);
    stim_cfg.enable = 1'b0;
    send_idle(6);

    // disable and enable again as fast as APB allows
    stim_cfg.enable = 1'b1;
    repeat (5) send_word();
    stim_cfg.enable = 1'b0;
    repeat (2) send_word();
    stim_cfg.enable = 1'b1;
    repeat (5) send_word();

    // A hold-limit release ahead of tap positions 1 to L_MAX, then 0, each
    // followed by an unsquelched word
    mode_policy = MODES_NRZ;
    for (int position = 1; position <= L_MAX + 1; position++) begin
      restart();
      repeat ((position <= L_MAX) ? position : SYMBOLS) send_word();
      send_idle(HOLD_MAX + 1);
      repeat (3) send_word();
    end

    // The same ahead of PAM4 symbols 1, 2 and 3, then 0. The mode is stamped
    // at release, so the last words leave before it changes.
    send_idle(HOLD_MAX + 6);
    mode_policy = MODES_PAM4;
    for (int symbol = 1; symbol <= 4; symbol++) begin
      restart();
      repeat ((symbol < 4) ? symbol : SYMBOLS / 2) send_word();
      send_idle(HOLD_MAX + 1);
      repeat (3) send_word();
    end

    // PAM4 samples under both sample phases
    for (int phase = 0; phase < PHASES; phase++) begin
      stim_cfg.phase = 1'(phase);
      repeat (8) send_word();
    end
    stim_cfg.phase = 1'b0;
    send_idle(HOLD_MAX + 6);
    mode_policy = MODES_MIXED;

    // successor in the last cycle, so no hold limit and every tap used
    restart();
    send_word();
    repeat (3) begin
      send_idle(HOLD_MAX);
      send_word();
    end
    send_word();

    // Disable and enable again while a word is held, with the next word in
    // the first enabled cycle. The clearing write ends 3 cycles after the
    // accept, then one cycle before the hold limit, then in it.
    restart();
    repeat (2) send_word();
    send_idle(3);
    toggle_enable(2);
    repeat (3) send_word();
    send_idle(HOLD_MAX - 1);
    toggle_enable(2);
    repeat (3) send_word();
    restart();
    send_word();
    send_idle(HOLD_MAX);
    toggle_enable(2);
    repeat (3) send_word();

    // Enable written again in the cycle before the flush and in its cycle
    send_idle(2);
    toggle_enable(3);
    repeat (3) send_word();
    send_idle(2);
    toggle_enable(4);
    repeat (3) send_word();

    // a word accepted in the cycle of the clearing write releases the held
    // one normally and is flushed itself
    send_idle(6);
    send_word();
    toggle_enable(2);
    repeat (3) send_word();

    // Disable in the cycle the held word leaves at the hold limit, and in
    // the cycle before, so that both meet in the window
    restart();
    send_word();
    send_idle(HOLD_MAX + 4);
    toggle_enable(2);
    send_word();
    send_idle(HOLD_MAX + 3);
    toggle_enable(2);
    repeat (3) send_word();

    // reset in mid-traffic
    stim_reset = 1'b1;
    repeat (2) send_word();
    stim_reset      = 1'b0;
    stim_cfg.enable = 1'b0;
    send_word();
    stim_cfg.enable = 1'b1;
    repeat (6) send_word();

    // Burst mode at every LEVEL_WORDS. Guard words carry LOS, and the flagged
    // word ends the holdoff and starts a measurement.
    restart();
    profiles_match        = 1'b1;
    stim_cfg.burst_enable = 1'b1;
    for (int size = LEVEL_WORDS_MIN; size <= LEVEL_WORDS_MAX; size *= 2) begin
      stim_cfg.level_words = LEVEL_WORDS_W'(size);
      level_center         = $urandom_range(20, CODE_MAX - 20);
      level_spread         = $urandom_range(0, 40);
      randomize_settings();
      repeat (3) send_word(1'b1);
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (size + 2) send_word(1'b0, DATA_LEVEL);
      level_sizes++;
    end
    default_settings();

    // A LOS-flagged flagged word opens a measurement, and a stuck word among
    // the measured words ends it
    stim_cfg.level_words = LEVEL_WORDS_W'(8);
    stim_cfg.stuck_words = 8'd2;
    send_word(1'b1, DATA_LEVEL, 1'b1);
    repeat (3) send_word(1'b0, DATA_LEVEL);
    repeat (3) send_word(1'b0, DATA_HIGH);
    repeat (8) send_word(1'b0, DATA_LEVEL);

    // a flag starts a new railed run
    stim_cfg.stuck_words = 8'd3;
    repeat (2) send_word(1'b0, DATA_LOW);
    send_word(1'b0, DATA_LOW, 1'b1);
    repeat (2) send_word(1'b0, DATA_HIGH);
    send_word(1'b0, DATA_LEVEL);
    default_settings();

    // The next flag accepted 1 to 6 cycles after the last measured word, so
    // that it arrives before, with and after the result
    stim_cfg.level_words = LEVEL_WORDS_W'(4);
    for (int gap = 1; gap <= 6; gap++) begin
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (4) send_word(1'b0, DATA_LEVEL);
      send_idle(gap - 1);
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (5) send_word(1'b0, DATA_LEVEL);
      send_idle(8);
    end

    // Mapped to the next phase, sample 0 of a word is the last sample of the
    // word before, and the deviation must take the word's own. The flagged
    // word and the first measured word end on a raised sample and the
    // deviation is set just below a step of the result, so that a wrong
    // sample in the first or second measured word changes it.
    for (int phase = 0; phase < PHASES; phase++) begin
      stim_cfg.phase = 1'(phase);
      level_center   = 24;
      spike_index    = SAMPLES - 1;
      spike_delta    = 60;
      send_word(1'b0, DATA_SPIKE, 1'b1);
      send_word(1'b0, DATA_SPIKE);
      spike_index = SAMPLES / 2;
      spike_delta = 50;
      repeat (3) send_word(1'b0, DATA_SPIKE);
      send_idle(8);
    end
    stim_cfg.phase = 1'b0;

    // Gaps and a hold-limit release inside a measurement
    stim_cfg.level_words = LEVEL_WORDS_W'(8);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    send_idle(3);
    repeat (2) send_word(1'b0, DATA_LEVEL);
    send_idle(HOLD_MAX + 2);
    repeat (7) send_word(1'b0, DATA_LEVEL);

    // A word accepted with burst mode off, flagged or not, ends a
    // measurement. The words after burst mode returns have no profile.
    for (int flagged = 0; flagged < 2; flagged++) begin
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (2) send_word(1'b0, DATA_LEVEL);
      stim_cfg.burst_enable = 1'b0;
      send_word(1'b0, DATA_LEVEL, 1'(flagged));
      send_word(1'b0, DATA_LEVEL);
      stim_cfg.burst_enable = 1'b1;
      repeat (8) send_word(1'b0, DATA_LEVEL);
    end

    // A LOS word as the first, the fourth and the last measured word ends the
    // measurement. One right after the last measured word ends nothing.
    foreach (los_positions[i]) begin
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (los_positions[i] - 1) send_word(1'b0, DATA_LEVEL);
      send_word(1'b1, DATA_LEVEL);
      repeat (9) send_word(1'b0, DATA_LEVEL);
    end

    // A burst shorter than the window, ended by its guard, then one ended by
    // the next flag
    repeat (3) send_word(1'b1);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (5) send_word(1'b0, DATA_LEVEL);
    repeat (3) send_word(1'b1);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (5) send_word(1'b0, DATA_LEVEL);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (8) send_word(1'b0, DATA_LEVEL);

    // reset clears LEVEL_FAIL, and so does a flag in the first cycle after
    repeat (2) begin
      send_word(1'b0, DATA_LEVEL, 1'b1);
      send_word(1'b1, DATA_LEVEL);
      repeat (3) send_word(1'b0, DATA_LEVEL);
      stim_reset = 1'b1;
      send_word(1'b0, DATA_LEVEL);
      stim_reset = 1'b0;
    end
    send_word(1'b0, DATA_LEVEL, 1'b1);
    send_word(1'b1, DATA_LEVEL);
    repeat (3) send_word(1'b0, DATA_LEVEL);
    stim_reset = 1'b1;
    send_idle(1);
    stim_reset = 1'b0;
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (8) send_word(1'b0, DATA_LEVEL);

    // LEVEL_WORDS written during a measurement acts from the next flag, and
    // one written in the flagged word's accept cycle acts at that flag
    send_idle(4);
    stim_cfg.level_words = LEVEL_WORDS_W'(8);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (2) send_word(1'b0, DATA_LEVEL);
    stim_cfg.level_words = LEVEL_WORDS_W'(4);
    repeat (10) send_word(1'b0, DATA_LEVEL);
    stim_cfg.level_words = LEVEL_WORDS_W'(16);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    stim_cfg.level_words = LEVEL_WORDS_W'(4);
    repeat (17) send_word(1'b0, DATA_LEVEL);
    stim_cfg.level_words = LEVEL_WORDS_W'(32);
    send_word(1'b0, DATA_LEVEL);
    stim_cfg.level_words = LEVEL_WORDS_W'(4);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (5) send_word(1'b0, DATA_LEVEL);

    // BURST_CTRL.ENABLE cleared by a write in the flagged word's accept
    // cycle: the flag acts, and the next word, accepted with burst mode off,
    // ends its measurement. Then the same with ENABLE set in that cycle.
    send_idle(4);
    repeat (2) send_word(1'b1);
    send_word(1'b0, DATA_LEVEL, 1'b1);
    stim_cfg.burst_enable = 1'b0;
    repeat (3) send_word(1'b0, DATA_LEVEL);
    stim_cfg.burst_enable = 1'b1;
    send_word(1'b0, DATA_LEVEL, 1'b1);
    stim_cfg.burst_enable = 1'b0;
    repeat (3) send_word(1'b0, DATA_LEVEL);
    stim_cfg.burst_enable = 1'b1;
    repeat (2) send_word(1'b0, DATA_LEVEL);
    send_idle(8);

    // The preamble starting on the flagged word's first sample and later in
    // it, under both sample phases and at two levels. Every measured word
    // holds whole periods, so each burst gives the preamble's own statistics.
    stim_cfg.level_words = LEVEL_WORDS_W'(LEVEL_WORDS_RESET);
    for (int burst = 0; burst < 8; burst++) begin
      automatic int start = (burst % 4 < 2) ? 0 : SAMPLES / 2 + 6 + 2 * burst;
      stim_cfg.phase    = 1'(burst % 2);
      level_center      = (burst < 4) ? 60 : 90;
      preamble_position = 0;
      preamble_start    = start;
      level_last_mean   = 9999;
      level_last_dev    = -1;
      repeat (3) send_word(1'b1);
      send_word(1'b0, DATA_PREAMBLE, 1'b1);
      repeat (LEVEL_WORDS_RESET) send_word(1'b0, DATA_PREAMBLE);
      repeat (2) send_word();
      check_preamble_level(start);
    end
    default_settings();
    stim_cfg.level_words = LEVEL_WORDS_W'(8);

    // reset in mid-measurement, then a measurement from the first cycle after
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (2) send_word(1'b0, DATA_LEVEL);
    stim_reset = 1'b1;
    send_word(1'b0, DATA_LEVEL);
    stim_reset = 1'b0;
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (9) send_word(1'b0, DATA_LEVEL);

    // reset in the cycles before the result
    for (int lead = 1; lead <= LEVEL_LAT; lead++) begin
      send_word(1'b0, DATA_LEVEL, 1'b1);
      repeat (8) send_word(1'b0, DATA_LEVEL);
      send_idle(lead - 1);
      stim_reset = 1'b1;
      send_idle(1);
      stim_reset = 1'b0;
      send_idle(2);
    end

    // The longest measurement, with LOS words and profiles that differ
    profiles_match       = 1'b0;
    stim_cfg.level_words = LEVEL_WORDS_W'(LEVEL_WORDS_MAX);
    level_spread         = 63;
    send_word(1'b0, DATA_LEVEL, 1'b1);
    repeat (LEVEL_WORDS_MAX + 8) send_word($urandom_range(0, 9) == 0, DATA_LEVEL);
    level_spread = 20;
    send_idle(HOLD_MAX + 6);

    // random traffic
    for (int i = 0; i < 800; i++) begin
      bit         next_los;
      data_kind_t next_kind;
      bit         next_burst;
      if (i == 400) begin
        stim_reset = 1'b1;
        send_word();
        stim_reset = 1'b0;
      end
      if ($urandom_range(0, 149) == 0) begin
        stim_cfg.enable = 1'b0;
        repeat ($urandom_range(2, 6)) send_word();
        stim_cfg.enable = 1'b1;
      end
      if (urandom_percent(2)) send_idle($urandom_range(HOLD_MAX - 2, HOLD_MAX + 6));
      if (urandom_percent(15)) randomize_settings();
      if (urandom_percent(3)) stim_cfg.burst_enable = !stim_cfg.burst_enable;
      if (urandom_percent(5)) stim_cfg.level_words = LEVEL_WORDS_W'(4 << $urandom_range(0, 4));
      if (urandom_percent(70)) begin
        next_los   = urandom_percent(4);
        next_kind  = urandom_percent(3) ? DATA_LOW : DATA_RANDOM;
        next_burst = urandom_percent(5);
        send_word(next_los, next_kind, next_burst);
      end else begin
        send_idle(1);
      end
    end
    default_settings();
    stim_cfg.burst_enable = 1'b0;
    send_idle(HOLD_MAX + 8);
    check_releases();

    // egress, with a reset in mid-traffic
    stim_reset = 1'b1;
    send_idle(1);
    stim_reset = 1'b0;
    for (int i = 0; i < 400; i++) begin
      if (i == 200) begin
        stim_reset = 1'b1;
        send_idle(1);
        stim_reset = 1'b0;
      end
      stim_egress_valid = urandom_percent(70);
      send_idle(1);
    end
    stim_egress_valid = 1'b0;
    send_idle(4);

    $display(
        "tb_edge: %0d words accepted, %0d released (%0d absent, %0d los, %0d stuck, %0d holdoff)",
        word_count, release_words, release_absent, release_los, release_stuck, release_holdoff);
    $display("tb_edge: %0d released at the hold limit, %0d with the tap unused", release_limit,
             release_tap_unused);
    $display("tb_edge: %0d PAM4 words, after a hold limit %0d at T = 0, %0d at T = 1, %0d at T = 2",
             release_pam4, pam4_unused_at[0], pam4_unused_at[1], pam4_used_at_two);
    $display("tb_edge: %0d egress words (%0d squelched, %0d PAM4 taps reaching back), %0d checks",
             egress_checked, egress_squelched, egress_pam4_early, checks);
    $display(
        "tb_edge: %0d burst-mode words released clean, %0d of them beside LOS, %0d squelched by profile",
        release_burst_clean, release_burst_edge, release_profile);
    $display(
        "tb_edge: %0d level results checked, %0d dropped by a flag, %0d holdoffs ended, %0d runs restarted, %0d flagged egress words",
        level_checked, level_dropped, holdoff_ended, run_restarted, egress_flagged);
    $display(
        "tb_edge: %0d measurements ended early, LEVEL_FAIL set %0d times, cleared %0d times by a flag and %0d by reset, %0d preamble bursts",
        level_ended, fail_rises, fail_flag_clears, fail_reset_clears, preamble_checked);
    $display(
        "tb_edge: last words %0d before LOS, %0d before a flag, %0d flagged, %0d not last before a flag outside burst mode, %0d not last without a successor",
        release_last_los, release_last_flag, release_last_flagged, release_flag_off,
        release_last_absent);
    $display("tb_edge: %0d errors", errors);
    if (errors != 0 || release_words == 0 || egress_checked == 0 || release_tap_unused < L_MAX ||
        release_pam4 == 0 || pam4_unused_at[0] == 0 || pam4_unused_at[1] == 0 ||
        pam4_used_at_two == 0 || egress_pam4_early == 0 || level_checked < level_sizes ||
        level_dropped < 4 || release_profile == 0 || release_burst_clean == 0 ||
        release_burst_edge == 0 || holdoff_ended == 0 || run_restarted == 0 || egress_flagged == 0 ||
        level_ended < 8 || fail_rises < 8 || fail_flag_clears < 4 || fail_reset_clears < 2 ||
        preamble_checked != 8 || release_last_los == 0 || release_last_flag == 0 ||
        release_last_flagged == 0 || release_flag_off == 0 || release_last_absent == 0)
      $fatal(1, "tb_edge: FAIL");
    $display("PASS tb_edge");
    $finish;
  end

endmodule
