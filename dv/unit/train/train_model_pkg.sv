// =============================================================================
// train_model_pkg.sv : trainer reference model
// =============================================================================

package train_model_pkg;
  import eru_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Word timing, divide length and install as the interface specification
  // gives them
  localparam int APPLY_DELAY = 2;
  localparam int DIVIDE_START = 1;
  localparam int DIVIDE_CYCLES = (SYMBOLS == 128) ? 781 : 205;
  localparam int DRAIN_CYCLES = (SYMBOLS == 128) ? 40 : 36;
  localparam int INSTALL_CYCLES = DRAIN_CYCLES + 2;
  localparam int SEQUENCE_TAP = 3;
  localparam int ENTRY_MIN = -256;
  localparam int ENTRY_MAX = 255;

  // ===========================================================================
  // Records
  // ===========================================================================

  // The tap is symbol `tap` of the word's own mode: an NRZ symbol, or a PAM4
  // symbol of bit positions 2 tap and 2 tap + 1.
  typedef struct {
    int               cycle;
    bit               clean;
    squelch_t         squelch;
    bit               burst_mode;
    bit               last;
    bit               fitted;
    bit               level_set;        // BURST_CTRL.LEVEL in cycle o(N)
    profile_tag_t     profile;
    mode_t            mode;
    int               l;
    bit [SYMBOLS-1:0] bits;
    int               tap;
    int               samples[PHASES];
    int               mean;             // references of the word's bank in o(N)
    int               dev;
  } word_t;

  // Result buffer of a divide
  typedef struct {
    bit    started;
    int    complete_from;
    mode_t mode;
    int    l;
    bit    counted[PATTERNS];
    int    entries[PATTERNS][PHASES];
    int    mean;
    int    dev;
  } result_t;

  localparam int PAUSE_CAUSES = 5;

  typedef struct {
    int count;
    int check_words;
    int err_max;
    int min_ones;
    int timeout;
  } settings_t;

  // Causes of a refused check group, and what ended an accumulation
  typedef enum int {
    REFUSE_ERRORS,
    REFUSE_ONES,
    REFUSE_ZERO_SEED,
    REFUSE_COUNT
  } refuse_t;

  typedef enum int {
    DROP_UNUSABLE,
    DROP_OTHER_MODE,
    DROP_FAILED_GROUP,
    DROP_FAILED_AT_COUNT,
    DROP_COUNT
  } drop_t;

  // Pattern width at memory l, with l in the mode's own symbols
  function automatic int width_of(mode_t mode, int l);
    return (mode == MODE_PAM4) ? 2 * l + 2 : l + 1;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  class train_model;

    // trainer
    train_state_t state;
    bit failed;
    bit done;
    int count;
    int lock_words;
    bit served;
    bit retrain_pending;
    mode_t run_mode;
    profile_tag_t run_profile;
    int dropped_through;

    // checker
    bit seeded;
    bit second_group;  // the first group passed on a burst-mode word
    int group_words;
    int group_errors;
    int group_ones;
    int group_burst_words;
    bit [PRBS_W-1:0] history;

    // per-pattern sums at L_MAX and level sums
    longint sums[PATTERNS][PHASES];
    int counts[PATTERNS];
    longint mean_sum;
    longint dev_sum;

    // divide
    int divide_at;
    int divide_l;
    result_t result;

    word_t words[$];

    // coverage
    int locks;
    int refusals[REFUSE_COUNT];
    int drops[DROP_COUNT];
    int errors_at_limit_pass;
    int errors_at_limit_fail;
    int ones_at_limit_pass;
    int ones_at_limit_fail;
    int timeouts;
    int loads;
    int loads_at_l[L_MAX+1];
    int pam4_loads_at_width[PATTERN_W+1];
    int pam4_samples;
    int empty_writes;
    int unused_writes;
    int low_entries;
    int high_entries;
    int largest_count;
    int unusable_in_lock[3];
    int unusable_in_group;
    int unusable_in_accumulate[3];
    int other_mode_in_lock;
    int other_mode_in_group;
    int other_mode_in_accumulate;
    int mode_restarts_at[TRAIN_LOAD+1];
    int mode_restarts_waiting;
    int mode_restarts_with_retrain;
    int pauses_in_lock[PAUSE_CAUSES];
    int pauses_in_group;
    int pauses_in_accumulate[PAUSE_CAUSES];
    int pauses_at_timeout;
    int pauses_over_other_causes;
    int resumed_runs;
    int second_groups;
    int second_group_locks;
    int second_group_locks_continuous;
    int second_groups_refused;
    int second_groups_refused_kept;
    int pauses_in_second_group;
    int unusable_in_second_group;
    int timeouts_in_second_group;
    int first_group_locks_continuous;
    int clears_in_burst_mode;
    int unfitted_without_level;
    int last_in_continuous;
    int divides;
    int redivides;
    int redivides_for_mode;
    int buffers_dropped;
    int installs;
    int installs_after_wait;
    int mean_rounded_up;
    int mean_rounded_down;
    int negative_means;
    bit waited_away;

    function new();
      reset(0);
    endfunction

    // Synchronous reset at the end of cycle c
    function void reset(int c);
      state           = TRAIN_IDLE;
      failed          = 1'b0;
      done            = 1'b0;
      served          = 1'b0;
      retrain_pending = 1'b0;
      run_mode        = MODE_NRZ;
      run_profile     = '0;
      clear_training();
      drop_result();
      dropped_through = c;
      words.delete();
    endfunction

    function void drop_result();
      if (result.started) buffers_dropped++;
      result.started = 1'b0;
      divide_at      = -1;
      waited_away    = 1'b0;
    endfunction

    function void clear_training();
      count      = 0;
      lock_words = 0;
      unseed();
      foreach (sums[p, phase]) sums[p][phase] = 0;
      foreach (counts[p]) counts[p] = 0;
      mean_sum = 0;
      dev_sum  = 0;
    endfunction

    function void unseed();
      seeded       = 1'b0;
      second_group = 1'b0;
      clear_group();
    endfunction

    function void clear_group();
      group_words       = 0;
      group_errors      = 0;
      group_ones        = 0;
      group_burst_words = 0;
    endfunction

    function void restart(int c, mode_t target_mode, profile_tag_t active_profile);
      state           = TRAIN_LOCK;
      failed          = 1'b0;
      done            = 1'b0;
      served          = 1'b0;
      retrain_pending = 1'b0;
      run_mode        = target_mode;
      run_profile     = active_profile;
      clear_training();
      drop_result();
      dropped_through = c;
    endfunction

    // =========================================================================
    // PRBS31
    // =========================================================================

    // history[i] is t(n - 31 + i), so bit 0 is the oldest
    function bit next_bit();
      bit t = history[0] ^ history[SEQUENCE_TAP];
      history = {t, history[PRBS_W-1:1]};
      return t;
    endfunction

    function void take_seed(bit [SYMBOLS-1:0] bits);
      history = bits[PRBS_W-1:0];
      for (int k = PRBS_W; k < SYMBOLS; k++) void'(next_bit());
    endfunction

    // Errors and ones of a word, and its tap pattern built from the
    // predicted sequence
    function void check_word(word_t w, output int errors, output int ones, output int pattern);
      bit [ PRBS_W-1:0] earlier = history;
      bit [SYMBOLS-1:0] predicted;
      errors = 0;
      ones   = 0;
      for (int k = 0; k < SYMBOLS; k++) begin
        predicted[k] = next_bit();
        if (predicted[k] != w.bits[k]) errors++;
        if (w.bits[k]) ones++;
      end
      pattern = 0;
      for (int j = 0; j <= L_MAX; j++) begin
        int newest = (w.mode == MODE_PAM4) ? 2 * w.tap + 1 : w.tap;
        int position = newest - j;
        bit b = (position >= 0) ? predicted[position] : earlier[PRBS_W+position];
        pattern = pattern | (int'(b) << (L_MAX - j));
      end
    endfunction

    // =========================================================================
    // Words
    // =========================================================================

    function void present(word_t w);
      words.push_back(w);
    endfunction

    static function void count_causes(squelch_t squelch, ref int counters[3]);
      if (squelch.absent) counters[0]++;
      if (squelch.los) counters[1]++;
      if (squelch.stuck) counters[2]++;
    endfunction

    // A burst-mode word squelched for the profile cause, tagged with another
    // profile than the run's, LOS-flagged itself, last in its burst or, with
    // LEVEL set, decoded with an unfitted bank pauses the run. In burst mode
    // the los cause is the word's own flag.
    static function int pause_cause(word_t w, profile_tag_t profile);
      if (!w.burst_mode) return -1;
      if (w.squelch.profile) return 0;
      if (w.profile != profile) return 1;
      if (w.squelch.los) return 2;
      if (w.last) return 3;
      if (w.level_set && !w.fitted) return 4;
      return -1;
    endfunction

    // Returns 1 when the word raises TRAIN_FAIL
    function bit apply(word_t w, settings_t settings);
      int errors;
      int ones;
      int pattern;
      int pause = pause_cause(w, run_profile);
      bit other_mode = w.mode != run_mode;
      bit usable = w.clean && !other_mode;

      if (pause < 0 && w.burst_mode && !w.level_set && !w.fitted) unfitted_without_level++;
      if (!w.burst_mode && w.last) last_in_continuous++;

      // A pause unseeds, keeps the sums and counts no lock word.
      if (pause >= 0) begin
        if (w.squelch.absent || w.squelch.stuck || other_mode) pauses_over_other_causes++;
        if (state == TRAIN_LOCK) begin
          pauses_in_lock[pause]++;
          if (seeded) pauses_in_group++;
          if (second_group) pauses_in_second_group++;
          if (lock_words == settings.timeout - 1) pauses_at_timeout++;
        end else begin
          pauses_in_accumulate[pause]++;
        end
        state = TRAIN_LOCK;
        unseed();
        return 1'b0;
      end
      if (w.burst_mode && !usable && state == TRAIN_ACCUMULATE) clears_in_burst_mode++;

      if (state == TRAIN_LOCK) begin
        bit locked_now = 1'b0;
        lock_words++;
        if (!usable) begin
          count_causes(w.squelch, unusable_in_lock);
          if (seeded) unusable_in_group++;
          if (second_group) unusable_in_second_group++;
          if (other_mode) other_mode_in_lock++;
          if (other_mode && seeded) other_mode_in_group++;
          unseed();
        end else if (!seeded) begin
          if (w.bits[PRBS_W-1:0] != '0) begin
            take_seed(w.bits);
            seeded = 1'b1;
            clear_group();
          end else begin
            refusals[REFUSE_ZERO_SEED]++;
          end
        end else begin
          check_word(w, errors, ones, pattern);
          group_words++;
          group_errors += errors;
          group_ones += ones;
          if (w.burst_mode) group_burst_words++;
          if (group_words >= settings.check_words) begin
            bit errors_ok = group_errors <= settings.err_max;
            bit ones_ok = group_ones >= settings.min_ones;
            if (group_errors == settings.err_max && ones_ok) errors_at_limit_pass++;
            if (group_errors == settings.err_max + 1 && ones_ok) errors_at_limit_fail++;
            if (group_ones == settings.min_ones && errors_ok) ones_at_limit_pass++;
            if (group_ones == settings.min_ones - 1 && errors_ok) ones_at_limit_fail++;
            // A burst-mode lock waits for a second passing group, whatever
            // the mode of that group's words.
            if (errors_ok && ones_ok && w.burst_mode && !second_group) begin
              second_groups++;
              second_group = 1'b1;
              clear_group();
            end else if (errors_ok && ones_ok) begin
              if (second_group) second_group_locks++;
              if (second_group && !w.burst_mode) second_group_locks_continuous++;
              if (!second_group && group_burst_words > 0) first_group_locks_continuous++;
              locked_now   = 1'b1;
              second_group = 1'b0;
              clear_group();
            end else begin
              if (!errors_ok) refusals[REFUSE_ERRORS]++;
              else refusals[REFUSE_ONES]++;
              if (second_group) second_groups_refused++;
              if (second_group && count > 0) second_groups_refused_kept++;
              unseed();
            end
          end
        end

        if (locked_now) begin
          locks++;
          if (count > 0) resumed_runs++;
          state      = TRAIN_ACCUMULATE;
          lock_words = 0;
        end else if (lock_words >= settings.timeout) begin
          timeouts++;
          if (second_group) timeouts_in_second_group++;
          state = TRAIN_IDLE;
          failed = 1'b1;
          lock_words = 0;
          unseed();
          return 1'b1;
        end
        return 1'b0;
      end

      // accumulate
      if (!usable) begin
        count_causes(w.squelch, unusable_in_accumulate);
        if (other_mode) other_mode_in_accumulate++;
        drops[other_mode?DROP_OTHER_MODE : DROP_UNUSABLE]++;
        state = TRAIN_LOCK;
        clear_training();
        return 1'b0;
      end

      check_word(w, errors, ones, pattern);
      for (int phase = 0; phase < PHASES; phase++) sums[pattern][phase] += w.samples[phase];
      counts[pattern]++;
      count++;
      mean_sum += w.mean;
      dev_sum += w.dev;
      if (w.mode == MODE_PAM4) pam4_samples++;
      group_words++;
      group_errors += errors;
      if (group_words >= settings.check_words) begin
        bit group_failed = group_errors > settings.err_max;
        group_words  = 0;
        group_errors = 0;
        if (group_failed) begin
          drops[count>=settings.count?DROP_FAILED_AT_COUNT : DROP_FAILED_GROUP]++;
          state = TRAIN_LOCK;
          clear_training();
          return 1'b0;
        end
      end
      if (count >= settings.count) begin
        if (count > largest_count) largest_count = count;
        state     = TRAIN_LOAD;
        served    = 1'b0;
        divide_at = w.cycle + APPLY_DELAY + DIVIDE_START;
        divide_l  = w.l;
      end
      return 1'b0;
    endfunction

    // =========================================================================
    // Divide
    // =========================================================================

    static function longint floor_divide(longint numerator, longint denominator);
      longint quotient = numerator / denominator;
      if (numerator % denominator != 0 && numerator < 0) quotient--;
      return quotient;
    endfunction

    static function int saturate(longint value);
      if (value < ENTRY_MIN) return ENTRY_MIN;
      if (value > ENTRY_MAX) return ENTRY_MAX;
      return int'(value);
    endfunction

    // The merge of 2^(6-P) bins an entry at the pattern width P of the
    // divide's mode and memory: the run's mode and the L of the word that
    // reached TRAIN_COUNT at the first divide, the active ones at a new one.
    function void divide(int d, mode_t mode, int l);
      int width = width_of(mode, l);
      int fan = 1 << (L_MAX + 1 - width);
      divides++;
      if (mode == MODE_PAM4) pam4_loads_at_width[width]++;
      else loads_at_l[l]++;
      result.started       = 1'b1;
      result.complete_from = d + DIVIDE_CYCLES;
      result.mode          = mode;
      result.l             = l;
      for (int q = 0; q < PATTERNS; q++) begin
        longint total[PHASES];
        longint samples = 0;
        result.counted[q] = 1'b0;
        for (int phase = 0; phase < PHASES; phase++) begin
          result.entries[q][phase] = 0;
          total[phase] = 0;
        end
        if (q < (1 << width)) begin
          for (int j = 0; j < fan; j++) begin
            samples += counts[q*fan+j];
            for (int phase = 0; phase < PHASES; phase++) total[phase] += sums[q*fan+j][phase];
          end
          if (samples > 0) begin
            result.counted[q] = 1'b1;
            for (int phase = 0; phase < PHASES; phase++) begin
              result.entries[q][phase] =
                  saturate(floor_divide(8 * total[phase] + samples, 2 * samples));
              if (result.entries[q][phase] == ENTRY_MIN) low_entries++;
              if (result.entries[q][phase] >= ENTRY_MAX - 4) high_entries++;
            end
          end else begin
            empty_writes++;
          end
        end else begin
          unused_writes++;
        end
      end
      result.mean = int'(floor_divide(2 * mean_sum + count, 2 * longint'(count)));
      result.dev  = int'(floor_divide(2 * dev_sum + count, 2 * longint'(count)));
      if (2 * mean_sum > 2 * longint'(result.mean) * count) mean_rounded_down++;
      if (2 * mean_sum < 2 * longint'(result.mean) * count) mean_rounded_up++;
      if (result.mean < 0) negative_means++;
    endfunction

    function bit complete(int c);
      return state == TRAIN_LOAD && result.started && c >= result.complete_from;
    endfunction

    // A complete buffer waits for the run's profile and mode, and is
    // divided again there when the active mode or L is not its own.
    function bit ready(int c, bit burst_enable, profile_tag_t active_profile, mode_t mode);
      return complete(c) && !served && (!burst_enable || active_profile == run_profile) &&
          mode == run_mode;
    endfunction

    // =========================================================================
    // One cycle
    // =========================================================================

    // Everything applied at the end of cycle c. Returns the TRAIN_FAIL event
    // of the cycle. A mode restart acts as a RETRAIN of the same cycle unless
    // the trainer is idle.
    function bit step(int c, settings_t settings, bit host_retrain, bit mode_restart,
                      mode_t target_mode, bit grant, bit install_done, bit burst_enable,
                      mode_t mode, int l, profile_tag_t active_profile);
      bit kept = 1'b0;
      bit now = 1'b0;
      bit have = 1'b0;
      bit retrain = host_retrain;
      word_t w;

      while (words.size() > 0 && words[0].cycle + APPLY_DELAY <= c) begin
        w = words.pop_front();
        have = w.cycle + APPLY_DELAY == c && w.cycle > dropped_through;
      end

      if (mode_restart) begin
        mode_restarts_at[state]++;
        if (state == TRAIN_LOAD && !served) mode_restarts_waiting++;
        if (state != TRAIN_IDLE) begin
          if (host_retrain) mode_restarts_with_retrain++;
          retrain = 1'b1;
        end
      end

      if (retrain) begin
        if (state == TRAIN_LOAD && (served || grant)) kept = 1'b1;
        else now = 1'b1;
      end
      if (install_done && served && (retrain_pending || retrain)) now = 1'b1;
      if (now) begin
        restart(c, target_mode, active_profile);
        return 1'b0;
      end
      if (kept) retrain_pending = 1'b1;

      if (state == TRAIN_LOAD) begin
        if (c == divide_at) begin
          divide(c, run_mode, divide_l);
          divide_at = -1;
        end else if (grant && !served) begin
          served = 1'b1;
          installs++;
          if (waited_away) installs_after_wait++;
        end else if (install_done && served) begin
          state           = TRAIN_IDLE;
          done            = 1'b1;
          served          = 1'b0;
          retrain_pending = 1'b0;
          drop_result();
        end else if (ready(
                c, burst_enable, active_profile, mode
            ) && (mode != result.mode || l != result.l)) begin
          redivides++;
          if (mode != result.mode) redivides_for_mode++;
          divide(c, mode, l);
        end else if (complete(c) && !served && !ready(c, burst_enable, active_profile, mode)) begin
          waited_away = 1'b1;
        end
        return 1'b0;
      end

      if (have && (state == TRAIN_LOCK || state == TRAIN_ACCUMULATE)) return apply(w, settings);
      return 1'b0;
    endfunction

    // =========================================================================
    // Expected outputs of the current cycle
    // =========================================================================

    function bit request(int c, bit burst_enable, profile_tag_t active_profile, mode_t mode, int l);
      return ready(c, burst_enable, active_profile, mode) && mode == result.mode && l == result.l;
    endfunction

    function bit track_hold(bit burst_enable, profile_tag_t active_profile);
      return state != TRAIN_IDLE && (!burst_enable || active_profile == run_profile);
    endfunction

    function bit locked();
      return state == TRAIN_ACCUMULATE || state == TRAIN_LOAD;
    endfunction

  endclass

endpackage
