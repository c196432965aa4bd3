// =============================================================================
// tb_bmu.sv : unit testbench of the branch metric unit
// =============================================================================

module tb_bmu;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RING_W = 6;
  localparam int RING = 2 ** RING_W;
  localparam int LAST_LOAD = 2 * (STEPS - 1);  // release to the last bank read
  localparam int CYCLE_LIMIT = 200_000;
  localparam int METRIC_LIMIT = 1023;
  localparam int SAMPLE_MIN = -64;
  localparam int SAMPLE_MAX = 63;
  localparam int ENTRY_MIN = -256;
  localparam int ENTRY_MAX = 255;
  localparam int DEV_LIMIT = 511;
  localparam int EPOCHS = 16;
  localparam int RESET_BASE = -192;
  localparam int RESET_STEP = 128;
  localparam int NRZ_LENGTHS = L_MAX - L_MIN + 1;
  localparam int PAM4_LENGTHS = PAM4_L_MAX - PAM4_L_MIN + 1;
  localparam int SETTINGS = NRZ_LENGTHS + PAM4_LENGTHS;  // mode and L pairs

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                                 clk;
  logic                                                                 rst_n;
  logic                                                                 test_en;
  symbol_samples_t [BLOCKS-1:0][BLOCK_SPAN-1:0]                         blocks;
  word_tag_t                                                            tag;
  table_write_t                                                         table_write;
  table_ctrl_t                                                          table_ctrl;
  table_t                                                               prefetch;
  train_result_t                                                        result;
  table_t          [       1:0]                                         banks;
  table_info_t                                                          table_info;
  bm4_t            [BLOCKS-1:0][DIRECTIONS-1:0][STEPS-1:0][WINDOWS-1:0] bm;
  step_tag_t       [ STEPS-1:0]                                         step_tags;
  word_tag_t                                                            out_tag;

  eru_bmu u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (test_en),
      .i_blocks     (blocks),
      .i_tag        (tag),
      .i_table_write(table_write),
      .i_table_ctrl (table_ctrl),
      .i_prefetch   (prefetch),
      .i_result     (result),
      .o_banks      (banks),
      .o_table_info (table_info),
      .o_bm         (bm),
      .o_step_tags  (step_tags),
      .o_tag        (out_tag)
  );

  initial begin
    clk     = 1'b0;
    rst_n   = 1'b0;
    test_en = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Modes and memory lengths
  // ===========================================================================

  // Setting index 0 to NRZ_LENGTHS - 1 is NRZ at L = L_MIN and up, and the
  // rest is PAM4 at L_p = PAM4_L_MIN and up.
  function automatic mode_t setting_mode(int setting);
    return (setting < NRZ_LENGTHS) ? MODE_NRZ : MODE_PAM4;
  endfunction

  function automatic int setting_l(int setting);
    return (setting < NRZ_LENGTHS) ? L_MIN + setting : PAM4_L_MIN + setting - NRZ_LENGTHS;
  endfunction

  // Pattern width and trellis memory in bits, as the interface specification
  // gives them for each mode
  function automatic int pattern_bits(mode_t mode, int length);
    return (mode == MODE_PAM4) ? 2 * length + 2 : length + 1;
  endfunction

  function automatic int trellis_bits(mode_t mode, int length);
    return (mode == MODE_PAM4) ? 2 * length : length;
  endfunction

  // ===========================================================================
  // Reference table
  // ===========================================================================

  int model_entry[2][PATTERNS][PHASES];
  int model_epoch[2];
  mode_t model_mode[2];
  int model_l[2];
  profile_tag_t model_profile[2];
  int model_mean[2];
  int model_dev[2];
  bit model_fitted[2];
  int model_active;
  int last_load[2];  // last cycle in which a word in flight loads the bank

  function automatic void model_reset();
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        // -192 plus 128 for each one among b(k-1), b(k-2) and b(k-3)
        for (int bank = 0; bank < 2; bank++) begin
          model_entry[bank][pattern][phase] = RESET_BASE + RESET_STEP * (
              ((pattern >> (L_MAX - 1)) % 2) + ((pattern >> (L_MAX - 2)) % 2)
              + ((pattern >> (L_MAX - 3)) % 2));
        end
      end
    end
    model_epoch   = '{0, 0};
    model_mode    = '{MODE_NRZ, MODE_NRZ};
    model_l       = '{L_MAX, L_MAX};
    model_profile = '{'0, '0};
    model_fitted  = '{0, 0};
    model_active  = 0;
    reset_references();
    last_load = '{-1, -1};
  endfunction

  // Level references of the reset table: the mean of every entry, rounded
  // down, and the mean absolute deviation about it, rounded down
  function automatic void reset_references();
    int count;
    int sum;
    int mean;
    int deviation;
    count = PATTERNS * PHASES;
    sum   = 0;
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) sum += model_entry[0][pattern][phase];
    end
    mean = (sum >= 0) ? sum / count : -((count - 1 - sum) / count);
    deviation = 0;
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        deviation += (model_entry[0][pattern][phase] >= mean) ?
            model_entry[0][pattern][phase] - mean : mean - model_entry[0][pattern][phase];
      end
    end
    model_mean = '{mean, mean};
    model_dev  = '{deviation / count, deviation / count};
  endfunction

  // ===========================================================================
  // Reference metrics
  // ===========================================================================

  function automatic int reference_metric(int x0, int x1, int r0, int r1);
    int d0;
    int d1;
    int metric;
    d0     = 4 * x0 - r0;
    d1     = 4 * x1 - r1;
    metric = (d0 * d0) / 256 + (d1 * d1) / 256;
    return (metric > METRIC_LIMIT) ? METRIC_LIMIT : metric;
  endfunction

  // ===========================================================================
  // Words in flight
  // ===========================================================================

  word_tag_t history_tag   [  RING];
  int        history_epoch [  RING];
  int        history_metric[  RING] [    BLOCKS][BLOCK_SPAN] [PATTERNS];
  int        sample_value  [BLOCKS] [BLOCK_SPAN][    PHASES];

  function automatic void clear_history();
    for (int slot = 0; slot < RING; slot++) history_tag[slot] = '0;
  endfunction

  // ===========================================================================
  // Scenario
  // ===========================================================================

  typedef struct {
    int cycles;
    int valid_percent;
    int l_mode;  // 0 bank, 1 random, 2 rotating, 3 mode alternating per word
    int sample_mode;  // 0 uniform, 1 rails, 2 mixed
    int entry_mode;  // 0 uniform, 1 rails, 2 mixed
    int write_percent;
    int swap_percent;
    int copy_percent;
    int bad_epoch_percent;
    int prefetch_percent;  // of the swaps
    int meta_percent;  // shadow metadata without a swap
    int fitted_percent;  // fitted bit set in the control
    bit test_enable;
    bit reset_inside;
    int reset_cycles;  // reset at the start of the segment
  } segment_t;

  segment_t segment;
  int cycle;
  int rotate_setting;
  mode_t last_mode;  // mode of the word of the cycle before, if any
  bit last_valid;

  // ===========================================================================
  // Counters
  // ===========================================================================

  longint words;
  longint window_checks;
  longint step_checks;
  longint saturated_checks;
  longint pam4_after_nrz;
  longint nrz_after_pam4;
  longint pam4_windows;
  longint pam4_saturated;
  longint mode_swaps;
  longint swaps;
  longint swaps_in_flight;
  longint swap_writes;
  longint prefetches;
  longint prefetch_writes;
  longint prefetch_in_flight;
  longint installs;
  longint install_in_flight;
  longint install_kept;
  longint fitted_clears;
  longint fitted_copy_clears;
  longint fitted_meta_clears;
  longint profile_swaps;
  longint metas;
  longint copies;
  longint writes;
  longint bad_epochs;
  longint resets;
  longint other_bank_steps;
  longint last_load_writes;
  longint words_at[2][L_MAX+1];  // by mode and L

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_outputs();
    logic [RING_W-1:0] slot;
    int window_count;
    int pattern_count;
    int k_symbol;
    int expected;
    int older;
    int newer;
    int bank;
    int length;
    mode_t mode;
    int pattern;
    int phase;
    int step;
    int block;
    int direction;
    step_tag_t expected_step;

    // table banks and information
    for (int item = 0; item < 2 * PATTERNS * PHASES; item++) begin
      bank    = item / (PATTERNS * PHASES);
      pattern = (item / PHASES) % PATTERNS;
      phase   = item % PHASES;
      if (int'(banks[bank][pattern][phase]) != model_entry[bank][pattern][phase])
        $fatal(
            1,
            "cycle %0d bank %0d pattern %0d phase %0d: %0d, expected %0d",
            cycle,
            bank,
            pattern,
            phase,
            banks[bank][pattern][phase],
            model_entry[bank][pattern][phase]
        );
    end
    if (int'(table_info.bank) != model_active
        || int'(table_info.active_epoch) != model_epoch[model_active]
        || table_info.active_mode != model_mode[model_active]
        || int'(table_info.active_l) != model_l[model_active]
        || int'(table_info.shadow_epoch) != model_epoch[1-model_active]
        || table_info.shadow_mode != model_mode[1-model_active]
        || int'(table_info.shadow_l) != model_l[1-model_active]
        || table_info.active_profile != model_profile[model_active]
        || int'(table_info.active_level.mean) != model_mean[model_active]
        || int'(table_info.active_level.dev) != model_dev[model_active]
        || table_info.shadow_profile != model_profile[1-model_active]
        || int'(table_info.shadow_level.mean) != model_mean[1-model_active]
        || int'(table_info.shadow_level.dev) != model_dev[1-model_active]
        || table_info.active_fitted != model_fitted[model_active]
        || table_info.shadow_fitted != model_fitted[1-model_active])
      $fatal(
          1,
          "cycle %0d: table information %p, expected bank %0d epochs %p modes %p lengths %p profiles %p means %p deviations %p fitted %p",
          cycle,
          table_info,
          model_active,
          model_epoch,
          model_mode,
          model_l,
          model_profile,
          model_mean,
          model_dev,
          model_fitted
      );

    // word tag
    slot = RING_W'(cycle - BMU_LAT);
    if (history_tag[slot].valid) begin
      if (out_tag != history_tag[slot])
        $fatal(1, "cycle %0d: word tag %p, expected %p", cycle, out_tag, history_tag[slot]);
    end else if (out_tag.valid) begin
      $fatal(1, "cycle %0d: word tag valid without a word", cycle);
    end

    // step tags
    for (step = 0; step < STEPS; step++) begin
      slot = RING_W'(cycle - BMU_LAT - 2 * step);
      if (!history_tag[slot].valid) begin
        if (step_tags[step].valid)
          $fatal(1, "cycle %0d step %0d: tag valid without a word", cycle, step);
        continue;
      end
      expected_step.valid = 1'b1;
      expected_step.bank  = history_tag[slot].bank;
      expected_step.epoch = epoch_t'(history_epoch[slot]);
      expected_step.mode  = history_tag[slot].mode;
      expected_step.l     = history_tag[slot].l;
      if (step_tags[step] != expected_step)
        $fatal(
            1,
            "cycle %0d step %0d: step tag %p, expected %p",
            cycle,
            step,
            step_tags[step],
            expected_step
        );
      if (int'(history_tag[slot].bank) != model_active) other_bank_steps++;
      step_checks++;
    end

    // branch metrics of every step, block and direction
    for (int item = 0; item < STEPS * BLOCKS * DIRECTIONS; item++) begin
      step      = item / (BLOCKS * DIRECTIONS);
      block     = (item / DIRECTIONS) % BLOCKS;
      direction = item % DIRECTIONS;
      slot      = RING_W'(cycle - BMU_LAT - 2 * step);
      if (!history_tag[slot].valid) continue;
      mode          = history_tag[slot].mode;
      length        = int'(history_tag[slot].l);
      window_count  = 2 ** (trellis_bits(mode, length) + 2);
      pattern_count = 2 ** pattern_bits(mode, length);
      k_symbol      = (direction == 0) ? 2 * step : BLOCK_SPAN - 2 - 2 * step;
      for (int window = 0; window < window_count; window++) begin
        // A PAM4 window is the pattern of the one symbol on the even span
        // position, and there is no pair sum.
        if (mode == MODE_PAM4) begin
          newer = 0;
          pam4_windows++;
        end else begin
          newer = history_metric[slot][block][k_symbol+1][window/2];
        end
        older    = history_metric[slot][block][k_symbol][window%pattern_count];
        expected = newer + older;
        if (int'(bm[block][direction][step][window]) != expected)
          $fatal(
              1,
              "cycle %0d block %0d direction %0d step %0d window %0d mode %s L %0d: %0d, expected %0d",
              cycle,
              block,
              direction,
              step,
              window,
              mode.name(),
              length,
              bm[block][direction][step][window],
              expected
          );
        window_checks++;
        if (newer == METRIC_LIMIT || older == METRIC_LIMIT) saturated_checks++;
        if (mode == MODE_PAM4 && older == METRIC_LIMIT) pam4_saturated++;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int random_sample();
    case (segment.sample_mode)
      1: return pick_end(SAMPLE_MIN, SAMPLE_MAX);
      2: return chance(50) ? pick_end(SAMPLE_MIN, SAMPLE_MAX) : pick(SAMPLE_MIN, SAMPLE_MAX);
      default: return pick(SAMPLE_MIN, SAMPLE_MAX);
    endcase
  endfunction

  function automatic int random_entry();
    case (segment.entry_mode)
      1: return pick_end(ENTRY_MIN, ENTRY_MAX);
      2: return chance(50) ? pick_end(ENTRY_MIN, ENTRY_MAX) : pick(ENTRY_MIN, ENTRY_MAX);
      default: return pick(ENTRY_MIN, ENTRY_MAX);
    endcase
  endfunction

  // Drives the inputs of one cycle and advances the reference table to the
  // state that follows it. In a reset cycle every input is random and the
  // reference returns to its reset state.
  task automatic drive_cycle(input bit stamp_bank, input int stamp_epoch, input mode_t stamp_mode,
                             input int stamp_l, input bit in_reset);
    logic [RING_W-1:0] slot;
    mode_t mode;
    int length;
    int shadow;
    bit do_write;
    bit do_swap;
    bit do_prefetch;
    bit do_install;
    bit do_fitted;
    bit do_meta;
    bit do_copy;
    int prefetch_entry[PATTERNS][PHASES];
    int result_entry[PATTERNS][PHASES];
    int result_mean;
    int result_dev;
    int counted_limit;
    profile_tag_t swap_profile;
    int swap_mean;
    int swap_dev;
    pattern_t write_pattern;
    int write_entry[PHASES];
    int swap_epoch;
    mode_t swap_mode;
    int swap_l;
    int block;
    int symbol;
    int phase;

    slot = RING_W'(cycle);
    history_tag[slot] = '0;
    tag = '0;
    test_en = segment.test_enable;
    rst_n = !in_reset;

    if (in_reset) begin
      tag = word_tag_t'(next_random_wide());
      for (int item = 0; item < BLOCKS * BLOCK_SPAN; item++) begin
        blocks[item/BLOCK_SPAN][item%BLOCK_SPAN] = symbol_samples_t'(next_random());
      end
      table_write = table_write_t'(next_random_wide());
      table_ctrl  = table_ctrl_t'(next_random_wide());
      result      = train_result_t'(next_random_wide());
      for (int item = 0; item < PATTERNS * PHASES; item++) begin
        prefetch[item/PHASES][item%PHASES] = rep_t'(next_random());
      end
      model_reset();
      clear_history();
      last_valid = 1'b0;
      return;
    end

    // word
    if (chance(segment.valid_percent)) begin
      case (segment.l_mode)
        1: begin
          mode   = chance(50) ? MODE_PAM4 : MODE_NRZ;
          length = pick_l(mode);
        end
        2: begin
          mode           = setting_mode(rotate_setting);
          length         = setting_l(rotate_setting);
          rotate_setting = (rotate_setting + 1) % SETTINGS;
        end
        3: begin
          mode   = (last_valid && last_mode == MODE_NRZ) ? MODE_PAM4 : MODE_NRZ;
          length = pick_l(mode);
        end
        default: begin
          mode   = stamp_mode;
          length = stamp_l;
        end
      endcase
      tag.valid = 1'b1;
      tag.bank  = stamp_bank;
      tag.epoch = epoch_t'(stamp_epoch);
      if (chance(segment.bad_epoch_percent)) begin
        tag.epoch = epoch_t'(stamp_epoch + pick(1, EPOCHS - 1));
        bad_epochs++;
      end
      tag.mode = mode;
      tag.l = l_t'(length);
      tag.squelch = squelch_t'(next_random());
      tag.tap_pos = SYMBOL_W'(next_random());
      tag.tap_samples = symbol_samples_t'(next_random());
      tag.seq = seq_t'(next_random());
      for (int item = 0; item < BLOCKS * BLOCK_SPAN * PHASES; item++) begin
        block = item / (BLOCK_SPAN * PHASES);
        symbol = (item / PHASES) % BLOCK_SPAN;
        phase = item % PHASES;
        sample_value[block][symbol][phase] = random_sample();
        blocks[block][symbol][phase] = sample_t'(sample_value[block][symbol][phase]);
      end
      for (int item = 0; item < BLOCKS * BLOCK_SPAN; item++) begin
        block  = item / BLOCK_SPAN;
        symbol = item % BLOCK_SPAN;
        for (int pattern = 0; pattern < 2 ** pattern_bits(mode, length); pattern++) begin
          history_metric[slot][block][symbol][pattern] = reference_metric(
              sample_value[block][symbol][0],
              sample_value[block][symbol][1],
              model_entry[stamp_bank][pattern][0],
              model_entry[stamp_bank][pattern][1]
          );
        end
      end
      history_tag[slot] = tag;
      history_epoch[slot] = model_epoch[stamp_bank];
      last_load[stamp_bank] = cycle + LAST_LOAD;
      words++;
      words_at[mode][length]++;
      if (last_valid && last_mode != mode) begin
        if (mode == MODE_PAM4) pam4_after_nrz++;
        else nrz_after_pam4++;
      end
      last_valid = 1'b1;
      last_mode  = mode;
    end else begin
      for (int item = 0; item < BLOCKS * BLOCK_SPAN; item++) begin
        blocks[item/BLOCK_SPAN][item%BLOCK_SPAN] = symbol_samples_t'(next_random());
      end
      last_valid = 1'b0;
    end

    // table port, kept off a bank that words in flight still read
    shadow = 1 - model_active;
    do_write = chance(segment.write_percent) && cycle >= last_load[shadow];
    do_swap = chance(segment.swap_percent) && cycle >= last_load[shadow];
    do_copy = !do_write && !do_swap && chance(segment.copy_percent) && cycle >= last_load[shadow];
    do_prefetch = do_swap && chance(segment.prefetch_percent);
    do_install = do_swap && !do_prefetch && chance(segment.prefetch_percent);
    do_fitted = chance(segment.fitted_percent);
    do_meta = !do_swap && !do_copy && chance(segment.meta_percent) && cycle >= last_load[shadow];
    write_pattern = pattern_t'(pick(0, PATTERNS - 1));
    for (phase = 0; phase < PHASES; phase++) write_entry[phase] = random_entry();
    swap_epoch = chance(80) ? (model_epoch[model_active] + 1) % EPOCHS : pick(0, EPOCHS - 1);
    swap_mode = chance(50) ? MODE_PAM4 : MODE_NRZ;
    swap_l = pick_l(swap_mode);
    // an install keeps the active mode and L, and its result is of them
    if (do_install) begin
      swap_mode = model_mode[model_active];
      swap_l = model_l[model_active];
    end
    swap_profile = profile_tag_t'(next_random());
    swap_mean = pick(ENTRY_MIN, ENTRY_MAX);
    swap_dev = chance(10) ? DEV_LIMIT : pick(0, DEV_LIMIT);

    // prefetch bank, new in every cycle so that a swap without its load
    // would be seen
    for (int item = 0; item < PATTERNS * PHASES; item++) begin
      prefetch_entry[item/PHASES][item%PHASES] = random_entry();
      prefetch[item/PHASES][item%PHASES] = rep_t'(prefetch_entry[item/PHASES][item%PHASES]);
    end

    // training result, random but for the rules of an install
    result = train_result_t'(next_random_wide());
    counted_limit = 2 ** int'(pattern_width(swap_mode, l_t'(swap_l)));
    for (int item = 0; item < PATTERNS * PHASES; item++) begin
      result_entry[item/PHASES][item%PHASES]   = random_entry();
      result.entries[item/PHASES][item%PHASES] = rep_t'(result_entry[item/PHASES][item%PHASES]);
    end
    result_mean = pick(ENTRY_MIN, ENTRY_MAX);
    result_dev  = pick(0, DEV_LIMIT);
    if (do_install) begin
      result.valid = 1'b1;
      result.mode = swap_mode;
      result.l = l_t'(swap_l);
      for (int pattern = 0; pattern < PATTERNS; pattern++) begin
        result.counted[pattern] = pattern < counted_limit && chance(80);
      end
      result.level.mean = rep_t'(result_mean);
      result.level.dev  = dev_t'(result_dev);
    end

    table_write = table_write_t'(next_random());
    table_write.valid = do_write;
    table_write.src = write_src_t'(pick(0, 3));
    table_write.pattern = write_pattern;
    for (phase = 0; phase < PHASES; phase++) table_write.entry[phase] = rep_t'(write_entry[phase]);
    table_ctrl = table_ctrl_t'(next_random_wide());
    table_ctrl.swap = do_swap;
    table_ctrl.prefetch = do_prefetch;
    table_ctrl.install = do_install;
    table_ctrl.fitted = do_fitted;
    table_ctrl.shadow_meta = do_meta;
    table_ctrl.profile = swap_profile;
    table_ctrl.level.mean = rep_t'(swap_mean);
    table_ctrl.level.dev = dev_t'(swap_dev);
    table_ctrl.copy = do_copy;
    table_ctrl.epoch = epoch_t'(swap_epoch);
    table_ctrl.mode = swap_mode;
    table_ctrl.l = l_t'(swap_l);

    // reference table update at the end of the cycle
    if (do_write) begin
      // the last step of a word loads this bank in the same cycle
      if (cycle == last_load[shadow]) last_load_writes++;
      for (phase = 0; phase < PHASES; phase++) begin
        model_entry[shadow][write_pattern][phase] = write_entry[phase];
      end
      writes++;
    end
    if (do_prefetch) begin
      // the whole bank is loaded, over a write of the same cycle
      if (cycle < last_load[model_active]) prefetch_in_flight++;
      if (do_write) prefetch_writes++;
      for (int item = 0; item < PATTERNS * PHASES; item++) begin
        model_entry[shadow][item/PHASES][item%PHASES] = prefetch_entry[item/PHASES][item%PHASES];
      end
      prefetches++;
    end
    if (do_install) begin
      // counted patterns from the result, the others from the active bank
      if (cycle < last_load[model_active]) install_in_flight++;
      for (int pattern = 0; pattern < PATTERNS; pattern++) begin
        if (result.counted[pattern]) begin
          for (phase = 0; phase < PHASES; phase++) begin
            model_entry[shadow][pattern][phase] = result_entry[pattern][phase];
          end
        end else begin
          install_kept++;
          model_entry[shadow][pattern] = model_entry[model_active][pattern];
        end
      end
      swap_mean = result_mean;
      swap_dev  = result_dev;
      installs++;
    end
    if (do_swap) begin
      if (cycle < last_load[model_active]) swaps_in_flight++;
      if (do_write && !do_prefetch) swap_writes++;
      if (model_mode[model_active] != swap_mode) mode_swaps++;
      if (swap_profile != model_profile[model_active]) profile_swaps++;
      model_epoch[shadow] = swap_epoch;
      model_mode[shadow] = swap_mode;
      model_l[shadow] = swap_l;
      model_profile[shadow] = swap_profile;
      model_mean[shadow] = swap_mean;
      model_dev[shadow] = swap_dev;
      model_fitted[shadow] = do_fitted;
      model_active = shadow;
      swaps++;
    end
    if (do_copy) begin
      model_entry[shadow] = model_entry[model_active];
      model_epoch[shadow] = model_epoch[model_active];
      model_mode[shadow] = model_mode[model_active];
      model_l[shadow] = model_l[model_active];
      model_profile[shadow] = model_profile[model_active];
      model_mean[shadow] = model_mean[model_active];
      model_dev[shadow] = model_dev[model_active];
      model_fitted[shadow] = model_fitted[model_active];
      copies++;
    end
    if (do_meta) begin
      model_mode[shadow] = swap_mode;
      model_l[shadow] = swap_l;
      model_profile[shadow] = swap_profile;
      model_mean[shadow] = swap_mean;
      model_dev[shadow] = swap_dev;
      model_fitted[shadow] = 1'b0;
      metas++;
    end
    // Without a swap a clear fitted bit clears both banks, also over the
    // copy or the shadow metadata of the same cycle.
    if (!do_swap && !do_fitted) begin
      if (model_fitted[0] || model_fitted[1]) fitted_clears++;
      if (do_copy && model_fitted[model_active]) fitted_copy_clears++;
      if (do_meta && model_fitted[model_active]) fitted_meta_clears++;
      model_fitted = '{0, 0};
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  segment_t plan[$];

  function automatic segment_t make_segment(
      int cycles, int valid_percent, int l_mode, int sample_mode, int entry_mode, int write_percent,
      int swap_percent, int copy_percent, int bad_epoch_percent, int prefetch_percent,
      int meta_percent, bit test_enable, bit reset_inside);
    segment_t result;
    result.cycles            = cycles;
    result.valid_percent     = valid_percent;
    result.l_mode            = l_mode;
    result.sample_mode       = sample_mode;
    result.entry_mode        = entry_mode;
    result.write_percent     = write_percent;
    result.swap_percent      = swap_percent;
    result.copy_percent      = copy_percent;
    result.bad_epoch_percent = bad_epoch_percent;
    result.prefetch_percent  = prefetch_percent;
    result.meta_percent      = meta_percent;
    result.test_enable       = test_enable;
    result.reset_inside      = reset_inside;
    result.reset_cycles      = 0;
    result.fitted_percent    = 70;
    return result;
  endfunction

  initial begin
    int seed;
    bit stamp_bank;
    int stamp_epoch;
    mode_t stamp_mode;
    int stamp_l;
    int reset_at;
    bit armed;
    bit in_reset;
    bit next_bank;
    int next_epoch;
    mode_t next_mode;
    int next_l;

    seed = plusarg_seed();
    seed_xorshift(64'h9E37_79B9_7F4A_7C15, seed);

    // reset table with back-to-back words, then a mix of traffic and swaps
    plan.push_back(make_segment(120, 100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0));
    plan.push_back(make_segment(400, 100, 0, 0, 0, 60, 0, 0, 0, 0, 0, 0, 0));
    plan.push_back(make_segment(600, 100, 1, 0, 0, 50, 8, 2, 10, 30, 0, 0, 0));
    plan.push_back(make_segment(400, 100, 2, 0, 2, 50, 10, 0, 0, 0, 0, 0, 0));
    plan.push_back(make_segment(400, 40, 1, 2, 2, 70, 20, 5, 10, 50, 5, 0, 0));
    plan.push_back(make_segment(300, 100, 1, 1, 1, 80, 10, 0, 0, 0, 0, 0, 0));
    plan.push_back(make_segment(300, 15, 2, 0, 0, 30, 30, 10, 0, 50, 10, 0, 0));
    plan.push_back(make_segment(300, 100, 1, 2, 0, 50, 10, 5, 0, 0, 0, 1, 0));
    plan.push_back(make_segment(300, 70, 1, 0, 2, 50, 10, 5, 0, 0, 0, 0, 1));
    plan.push_back(make_segment(300, 100, 0, 2, 2, 90, 50, 0, 0, 30, 0, 0, 0));
    // NRZ and PAM4 words alternating, back to back and with gaps
    plan.push_back(make_segment(400, 100, 3, 0, 2, 50, 10, 0, 0, 0, 0, 0, 0));
    plan.push_back(make_segment(300, 50, 3, 2, 0, 40, 10, 5, 5, 40, 5, 0, 0));
    plan.push_back(make_segment(200, 100, 3, 1, 1, 30, 5, 0, 0, 0, 0, 1, 0));
    for (int index = 0; index < 8; index++) begin
      segment.cycles            = pick(100, 400);
      segment.valid_percent     = pick(10, 100);
      segment.l_mode            = pick(0, 3);
      segment.sample_mode       = pick(0, 2);
      segment.entry_mode        = pick(0, 2);
      segment.write_percent     = pick(0, 90);
      segment.swap_percent      = pick(0, 30);
      segment.copy_percent      = pick(0, 10);
      segment.bad_epoch_percent = pick(0, 20);
      segment.prefetch_percent  = pick(0, 60);
      segment.meta_percent      = pick(0, 10);
      segment.test_enable       = chance(20);
      segment.reset_inside      = chance(30);
      segment.reset_cycles      = 0;
      segment.fitted_percent    = 70;
      plan.push_back(segment);
    end
    // copies and shadow metadata beside a clear fitted bit, with the active
    // bank's bit often set
    plan.push_back(make_segment(600, 0, 0, 0, 0, 20, 25, 25, 0, 30, 25, 0, 0));
    plan[$].fitted_percent = 85;
    plan.push_back(make_segment(RING, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0));
    plan[0].reset_cycles = 4;

    // One iteration per cycle. Outputs are checked and inputs driven at the
    // falling edge.
    cycle = 0;
    armed = 1'b0;
    rotate_setting = 0;
    last_valid = 1'b0;
    last_mode = MODE_NRZ;
    stamp_bank = 1'b0;
    stamp_epoch = 0;
    stamp_mode = MODE_NRZ;
    stamp_l = L_MAX;
    foreach (plan[index]) begin
      segment  = plan[index];
      reset_at = segment.reset_inside ? pick(10, segment.cycles - 10) : -1;
      for (int count = 0; count < segment.cycles; count++) begin
        @(negedge clk);
        if (armed) check_outputs();
        in_reset = count < segment.reset_cycles || (reset_at >= 0 && count - reset_at inside {0, 1});
        if (in_reset && armed && count == reset_at) resets++;
        // the next word is stamped with the state of this cycle, before its update
        next_bank  = model_active[0];
        next_epoch = model_epoch[model_active];
        next_mode  = model_mode[model_active];
        next_l     = model_l[model_active];
        drive_cycle(stamp_bank, stamp_epoch, stamp_mode, stamp_l, in_reset);
        if (in_reset) begin
          armed      = 1'b1;
          next_bank  = model_active[0];
          next_epoch = model_epoch[model_active];
          next_mode  = model_mode[model_active];
          next_l     = model_l[model_active];
        end
        stamp_bank  = next_bank;
        stamp_epoch = next_epoch;
        stamp_mode  = next_mode;
        stamp_l     = next_l;
        cycle++;
      end
    end

    // coverage of the stated cases
    for (int length = L_MIN; length <= L_MAX; length++) begin
      if (words_at[MODE_NRZ][length] == 0) $fatal(1, "no word at L = %0d", length);
    end
    for (int length = PAM4_L_MIN; length <= PAM4_L_MAX; length++) begin
      if (words_at[MODE_PAM4][length] == 0) $fatal(1, "no PAM4 word at L_p = %0d", length);
    end
    if (pam4_after_nrz == 0) $fatal(1, "no PAM4 word right after an NRZ word");
    if (nrz_after_pam4 == 0) $fatal(1, "no NRZ word right after a PAM4 word");
    if (pam4_saturated == 0) $fatal(1, "no saturated PAM4 metric checked");
    if (mode_swaps == 0) $fatal(1, "no swap to a bank of the other mode");
    if (saturated_checks == 0) $fatal(1, "no saturated symbol metric checked");
    if (swaps_in_flight == 0) $fatal(1, "no swap with words in flight");
    if (prefetch_in_flight == 0) $fatal(1, "no prefetch load with words in flight");
    if (prefetch_writes == 0) $fatal(1, "no write in the cycle of a prefetch load");
    if (install_in_flight == 0) $fatal(1, "no install with words in flight");
    if (install_kept == 0) $fatal(1, "no uncounted pattern kept by an install");
    if (fitted_clears == 0) $fatal(1, "no fitted bit cleared without a swap");
    if (fitted_copy_clears == 0) $fatal(1, "no set fitted bit cleared in a copy cycle");
    if (fitted_meta_clears == 0) $fatal(1, "no set fitted bit cleared in a shadow metadata cycle");
    if (profile_swaps == 0) $fatal(1, "no swap to another profile tag");
    if (metas == 0) $fatal(1, "no shadow metadata update");
    if (swap_writes == 0) $fatal(1, "no write in a swap cycle");
    if (copies == 0) $fatal(1, "no copy");
    if (bad_epochs == 0) $fatal(1, "no word with a foreign epoch");
    if (resets == 0) $fatal(1, "no reset under traffic");
    if (other_bank_steps == 0) $fatal(1, "no step read the shadow bank");
    if (last_load_writes == 0) $fatal(1, "no write in the cycle of a last bank load");

    $display(
        "PASS tb_bmu seed=%0d cycles=%0d words=%0d steps=%0d windows=%0d saturated=%0d swaps=%0d in_flight=%0d swap_writes=%0d copies=%0d writes=%0d last_load_writes=%0d resets=%0d pam4_windows=%0d pam4_after_nrz=%0d nrz_after_pam4=%0d mode_swaps=%0d prefetches=%0d prefetch_writes=%0d installs=%0d profile_swaps=%0d metas=%0d fitted_copy_clears=%0d fitted_meta_clears=%0d",
        seed, cycle, words, step_checks, window_checks, saturated_checks, swaps, swaps_in_flight,
        swap_writes, copies, writes, last_load_writes, resets, pam4_windows, pam4_after_nrz,
        nrz_after_pam4, mode_swaps, prefetches, prefetch_writes, installs, profile_swaps, metas,
        fitted_copy_clears, fitted_meta_clears);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without an end", CYCLE_LIMIT);
  end

endmodule
