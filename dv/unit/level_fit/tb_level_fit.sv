// =============================================================================
// tb_level_fit.sv : unit testbench of the level fit datapath
// =============================================================================

module tb_level_fit;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int FITS = 400;
  localparam int CYCLE_LIMIT = 200_000;
  localparam int ENTRY_MIN = -256;
  localparam int ENTRY_MAX = 255;
  localparam int DEV_MAX = 511;
  localparam int GAP_MAX = 12;
  localparam int NEAR_MEAN = 48;
  localparam int NEAR_ENTRY = 160;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  logic         start;
  logic         abandon;
  level_t       level;
  level_t       active_level;
  table_t       bank;
  table_write_t write;
  gain_t        gain;
  logic         last;

  eru_level_fit u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_abandon     (abandon),
      .i_level       (level),
      .i_active_level(active_level),
      .i_bank        (bank),
      .o_write       (write),
      .o_gain        (gain),
      .o_last        (last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic int floor_divide(int numerator, int denominator);
    if (numerator >= 0) return numerator / denominator;
    return -((-numerator + denominator - 1) / denominator);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // 256 a / a_ref rounded to nearest, halves up, and clamped
  function automatic int reference_gain(int deviation, int reference);
    if (reference == 0) return GAIN_MAX;
    return clamp((512 * deviation + reference) / (2 * reference), GAIN_MIN, GAIN_MAX);
  endfunction

  function automatic int truncated_gain(int deviation, int reference);
    return (256 * deviation) / reference;
  endfunction

  function automatic int reference_entry(int entry, int gain_value, int mean, int reference_mean);
    return clamp(mean + floor_divide(gain_value * (entry - reference_mean) + 128, 256), ENTRY_MIN,
                 ENTRY_MAX);
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================

  int     cycle;
  longint fits;
  longint completed;
  longint checked_writes;
  longint gains_low;
  longint gains_high;
  longint gains_zero_reference;
  longint gains_inside;
  longint gains_edge;
  longint gains_rounded_up;
  longint gains_rounded_to_min;
  longint entries_low;
  longint entries_high;
  longint abandons_early;
  longint abandons_writing;
  longint abandons_last;
  longint back_to_back;
  longint resets_inside;
  longint starts_after_reset;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int     expected_gain;

  // Levels of one fit, drawn so that every clamp of the gain is reached
  function automatic void draw_levels(output int deviation, output int reference);
    int kind;
    kind = pick(0, 9);
    case (kind)
      0: begin
        reference = 0;
        deviation = pick(0, DEV_MAX);
      end
      1: begin
        reference = pick(1, 127);
        deviation = clamp(4 * reference + pick(0, 40), 0, DEV_MAX);
      end
      2: begin
        reference = pick(64, DEV_MAX);
        deviation = pick(0, reference / 2);
      end
      // gains at 128, 512 and next to them
      3: begin
        reference = pick(1, 255);
        deviation = clamp(2 * reference + pick(-1, 1), 0, DEV_MAX);
      end
      4: begin
        reference = 2 * pick(1, 255);
        deviation = clamp(reference / 2 + pick(-1, 1), 0, DEV_MAX);
      end
      5: begin
        reference = DEV_MAX;
        deviation = chance(50) ? DEV_MAX : pick(0, DEV_MAX);
      end
      // quotients just below 128 that round up to it
      6: begin
        reference = 2 * pick(128, 255) + 1;
        deviation = (reference - 1) / 2;
      end
      default: begin
        reference = pick(1, DEV_MAX);
        deviation = clamp(reference + pick(-reference / 2, reference), 0, DEV_MAX);
      end
    endcase
  endfunction

  function automatic int draw_mean();
    int kind;
    kind = pick(0, 19);
    if (kind == 0) return ENTRY_MIN;
    if (kind == 1) return ENTRY_MAX;
    if (kind < 10) return pick(-NEAR_MEAN, NEAR_MEAN);
    return pick(ENTRY_MIN, ENTRY_MAX);
  endfunction

  // Half the banks hold entries near zero, as a trained table does, so that
  // most fitted entries stay inside the range.
  function automatic void draw_bank();
    int kind;
    int value;
    bit near;
    near = chance(50);
    for (int item = 0; item < PATTERNS * PHASES; item++) begin
      kind = pick(0, 15);
      if (kind == 0) value = ENTRY_MIN;
      else if (kind == 1) value = ENTRY_MAX;
      else if (near) value = pick(-NEAR_ENTRY, NEAR_ENTRY);
      else value = pick(ENTRY_MIN, ENTRY_MAX);
      bank[item/PHASES][item%PHASES] = rep_t'(value);
    end
  endfunction

  // Checks the outputs of the cycle before the next falling edge.
  task automatic check_cycle(input bit expect_write, input int pattern, input int gain_value,
                             input int mean, input int reference_mean);
    int expected;
    if (write.valid !== expect_write)
      $fatal(1, "cycle %0d: write valid %b, expected %b", cycle, write.valid, expect_write);
    if (last !== (expect_write && pattern == PATTERNS - 1))
      $fatal(1, "cycle %0d: last %b with write %b pattern %0d", cycle, last, expect_write, pattern);
    if (int'(gain) != expected_gain)
      $fatal(1, "cycle %0d: gain %0d, expected %0d", cycle, gain, expected_gain);
    if (!expect_write) return;
    if (write.src != SRC_SEQUENCER || int'(write.pattern) != pattern)
      $fatal(
          1, "cycle %0d: write %p, expected pattern %0d from the sequencer", cycle, write, pattern
      );
    for (int phase = 0; phase < PHASES; phase++) begin
      expected = reference_entry(int'(bank[pattern][phase]), gain_value, mean, reference_mean);
      if (int'(write.entry[phase]) != expected)
        $fatal(
            1,
            "cycle %0d pattern %0d phase %0d: entry %0d from %0d, expected %0d (gain %0d mean %0d reference %0d)",
            cycle,
            pattern,
            phase,
            int'(write.entry[phase]),
            int'(bank[pattern][phase]),
            expected,
            gain_value,
            mean,
            reference_mean
        );
      if (expected == ENTRY_MIN) entries_low++;
      if (expected == ENTRY_MAX) entries_high++;
    end
    checked_writes++;
  endtask

  // Idle cycles with random operands, which the unit must ignore
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      check_cycle(1'b0, 0, 0, 0, 0);
      rst_n        = 1'b1;
      start        = 1'b0;
      abandon      = 1'b0;
      level        = level_t'(next_random());
      active_level = level_t'(next_random());
    end
  endtask

  // One fit from its start cycle t. The operands change after t, because
  // the unit keeps those of cycle t. abandon_at and reset_at are offsets
  // from t, or -1. A reset holds for two cycles.
  task automatic run_fit(input int abandon_at, input int reset_at);
    int deviation;
    int reference;
    int mean;
    int reference_mean;
    int gain_value;
    int truncated;
    bit expect_write;

    draw_levels(deviation, reference);
    mean           = draw_mean();
    reference_mean = draw_mean();
    gain_value     = reference_gain(deviation, reference);
    if (reference == 0) gains_zero_reference++;
    else if (gain_value == GAIN_MIN) gains_low++;
    else if (gain_value == GAIN_MAX) gains_high++;
    else gains_inside++;
    if (reference != 0 && (256 * deviation == GAIN_MIN * reference || 256 * deviation == GAIN_MAX * reference))
      gains_edge++;
    truncated = (reference == 0) ? GAIN_MAX : truncated_gain(deviation, reference);
    if (gain_value > GAIN_MIN && gain_value < GAIN_MAX && gain_value == truncated + 1)
      gains_rounded_up++;
    if (gain_value == GAIN_MIN && truncated == GAIN_MIN - 1) gains_rounded_to_min++;

    // start cycle
    @(negedge clk);
    cycle++;
    check_cycle(1'b0, 0, 0, 0, 0);
    rst_n             = 1'b1;
    start             = 1'b1;
    abandon           = 1'b0;
    level.mean        = rep_t'(mean);
    level.dev         = dev_t'(deviation);
    active_level.mean = rep_t'(reference_mean);
    active_level.dev  = dev_t'(reference);
    fits++;

    for (int offset = 1; offset <= FIT_SWAP; offset++) begin
      @(negedge clk);
      cycle++;
      expect_write = offset >= FIT_FIRST_WRITE && (abandon_at < 0 || offset <= abandon_at)
          && (reset_at < 0 || offset <= reset_at);
      if (reset_at >= 0 && offset == reset_at + 1) expected_gain = GAIN_ONE;
      else if (offset == FIT_FIRST_WRITE && expect_write) expected_gain = gain_value;
      check_cycle(expect_write, offset - FIT_FIRST_WRITE, gain_value, mean, reference_mean);

      rst_n        = !(reset_at >= 0 && (offset == reset_at || offset == reset_at + 1));
      start        = 1'b0;
      abandon      = offset == abandon_at;
      level        = level_t'(next_random());
      active_level = level_t'(next_random());
      if (abandon_at >= 0 && offset >= abandon_at) break;
      if (reset_at >= 0 && offset > reset_at) break;
    end
    if (abandon_at < 0 && reset_at < 0) completed++;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int seed;
    int abandon_at;
    int reset_at;
    int kind;
    bit after_reset;

    seed = plusarg_seed();
    seed_xorshift(64'h2545_F491_4F6C_DD1D, seed);

    cycle         = 0;
    expected_gain = GAIN_ONE;
    start         = 1'b0;
    abandon       = 1'b0;
    level         = '0;
    active_level  = '0;
    draw_bank();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    idle(2);
    after_reset = 1'b0;

    for (int index = 0; index < FITS; index++) begin
      draw_bank();
      abandon_at = -1;
      reset_at = -1;
      kind = pick(0, 9);
      case (kind)
        0: begin
          abandon_at = pick(1, FIT_FIRST_WRITE - 1);
          abandons_early++;
        end
        1: begin
          abandon_at = pick(FIT_FIRST_WRITE, FIT_SWAP - 1);
          abandons_writing++;
        end
        2: begin
          if (chance(30)) begin
            abandon_at = FIT_SWAP;
            abandons_last++;
          end else if (chance(20)) begin
            reset_at = pick(1, FIT_SWAP - 1);
            resets_inside++;
          end
        end
        3: begin
          if (chance(25)) begin
            reset_at = pick(1, FIT_SWAP - 1);
            resets_inside++;
          end
        end
        default: ;
      endcase
      // a start right after the end of the last fit or reset, or after a gap
      if (chance(40)) begin
        back_to_back++;
        if (after_reset) starts_after_reset++;
      end else begin
        idle(pick(1, GAP_MAX));
      end
      run_fit(abandon_at, reset_at);
      after_reset = reset_at >= 0;
    end
    idle(FIT_SWAP);

    // coverage of the stated cases
    if (completed == 0) $fatal(1, "no fit completed");
    if (gains_low == 0) $fatal(1, "no gain clamped at GAIN_MIN");
    if (gains_high == 0) $fatal(1, "no gain clamped at GAIN_MAX");
    if (gains_zero_reference == 0) $fatal(1, "no fit with a zero reference deviation");
    if (gains_inside == 0) $fatal(1, "no gain inside its range");
    if (gains_edge == 0) $fatal(1, "no quotient exactly at a clamp");
    if (gains_rounded_up == 0) $fatal(1, "no gain rounded up inside its range");
    if (gains_rounded_to_min == 0) $fatal(1, "no quotient below GAIN_MIN rounded up to it");
    if (entries_low == 0) $fatal(1, "no entry saturated low");
    if (entries_high == 0) $fatal(1, "no entry saturated high");
    if (abandons_early == 0) $fatal(1, "no fit abandoned before its first write");
    if (abandons_writing == 0) $fatal(1, "no fit abandoned during its writes");
    if (abandons_last == 0) $fatal(1, "no fit abandoned in its last write");
    if (back_to_back == 0) $fatal(1, "no fit started right after another");
    if (resets_inside == 0) $fatal(1, "no reset during a fit");
    if (starts_after_reset == 0) $fatal(1, "no start in the first cycle after a reset");

    $display(
        "PASS tb_level_fit seed=%0d cycles=%0d fits=%0d completed=%0d writes=%0d gains_low=%0d gains_high=%0d zero_reference=%0d inside=%0d edge=%0d rounded_up=%0d rounded_to_min=%0d entries_low=%0d entries_high=%0d abandons=%0d/%0d/%0d back_to_back=%0d resets=%0d starts_after_reset=%0d",
        seed, cycle, fits, completed, checked_writes, gains_low, gains_high, gains_zero_reference,
        gains_inside, gains_edge, gains_rounded_up, gains_rounded_to_min, entries_low,
        entries_high, abandons_early, abandons_writing, abandons_last, back_to_back, resets_inside,
        starts_after_reset);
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
