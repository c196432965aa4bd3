// =============================================================================
// train_stimulus_pkg.sv : PRBS31 line, tap words and random tables
// =============================================================================

package train_stimulus_pkg;
  import eru_pkg::*;
  import tb_util_pkg::*;

  typedef enum int {
    SAMPLES_RANDOM,
    SAMPLES_LOW,
    SAMPLES_HIGH,
    SAMPLES_LEVEL
  } sample_mode_t;

  // Burst-mode words that pause a run
  typedef enum int {
    PAUSE_NONE,
    PAUSE_SQUELCHED,
    PAUSE_OTHER_PROFILE,
    PAUSE_GUARD,
    PAUSE_LAST,
    PAUSE_UNFITTED,
    PAUSE_COUNT
  } pause_t;

  // A word of the other mode carries the mode that the line is not in.
  typedef struct {
    bit [SYMBOLS-1:0] bits;
    squelch_t         squelch;
    bit               other_mode;
    pause_t           pause;
    bit               shadow_bank;      // decoded with the bank before the last swap
    bit continuous;                     // accepted with burst mode off in a burst-mode run
    int               samples[PHASES];
  } stimulus_t;

  // The words are built in a class so that the simulator keeps one copy of
  // each routine instead of one per call site.
  class word_source extends xorshift_star_source;

    // knobs
    bit                        stream;
    int                        word_rate;
    int                        errors_low;
    int                        errors_high;
    int                        unusable_rate;
    int                        other_mode_rate;
    int                        pause_rate;
    int                        zero_rate;
    int                        ones_rate;
    int                        garbage_rate;
    int                        jump_rate;
    sample_mode_t              sample_mode;

    bit           [PRBS_W-1:0] line;
    bit           [PRBS_W-1:0] head;
    bit                        head_pending;

    function new(int unsigned seed);
      super.new(seed);
      head_pending = 1'b0;
      defaults();
      jump_line();
    endfunction

    function void defaults();
      stream          = 1'b1;
      word_rate       = 100;
      errors_low      = 0;
      errors_high     = SYMBOLS / 64;
      unusable_rate   = 0;
      other_mode_rate = 0;
      pause_rate      = 0;
      zero_rate       = 0;
      ones_rate       = 0;
      garbage_rate    = 0;
      jump_rate       = 0;
      sample_mode     = SAMPLES_RANDOM;
    endfunction

    // =========================================================================
    // Random numbers
    // =========================================================================

    // A range of one value takes no draw.
    virtual function int pick(int low, int high);
      if (high <= low) return low;
      return super.pick(low, high);
    endfunction

    // =========================================================================
    // Line
    // =========================================================================

    function bit line_bit();
      bit t = line[0] ^ line[3];
      line = {t, line[PRBS_W-1:1]};
      return t;
    endfunction

    function bit [SYMBOLS-1:0] line_word();
      bit [SYMBOLS-1:0] bits;
      int first = 0;
      if (head_pending) begin
        bits[PRBS_W-1:0] = head;
        line             = head;
        head_pending     = 1'b0;
        first            = PRBS_W;
      end
      for (int k = first; k < SYMBOLS; k++) bits[k] = line_bit();
      return bits;
    endfunction

    // The next word of the line begins with the given 31 bits
    function void start_line(bit [PRBS_W-1:0] bits);
      head         = bits;
      head_pending = 1'b1;
    endfunction

    function void jump_line();
      line = PRBS_W'(next_random());
      if (line == '0) line = PRBS_W'(1);
    endfunction

    // Starts the line at the state with a single one, whose next words have
    // few ones
    function void sparse_line();
      line = PRBS_W'(1);
    endfunction

    // =========================================================================
    // Words
    // =========================================================================

    // Flips exactly `count` distinct bits
    function bit [SYMBOLS-1:0] flip(bit [SYMBOLS-1:0] bits, int count);
      bit [SYMBOLS-1:0] mask = '0;
      int placed = 0;
      while (placed < count && placed < SYMBOLS) begin
        int k = pick(0, SYMBOLS - 1);
        if (!mask[k]) begin
          mask[k] = 1'b1;
          placed++;
        end
      end
      return bits ^ mask;
    endfunction

    function int sample_for(int level);
      case (sample_mode)
        SAMPLES_LOW:   return -64;
        SAMPLES_HIGH:  return 63;
        SAMPLES_LEVEL: return level * 24 - 60 + pick(-4, 4);
        default:       return pick(-64, 63);
      endcase
    endfunction

    function stimulus_t clean_word();
      stimulus_t word;
      int level;
      word.bits        = line_word();
      word.squelch     = '0;
      word.other_mode  = 1'b0;
      word.pause       = PAUSE_NONE;
      word.shadow_bank = 1'b0;
      word.continuous  = 1'b0;
      level            = $countones(word.bits[SYMBOLS/2+:3]);
      for (int phase = 0; phase < PHASES; phase++) word.samples[phase] = sample_for(level + phase);
      return word;
    endfunction

    function stimulus_t dirty_word(int errors);
      stimulus_t word = clean_word();
      word.bits = flip(word.bits, errors);
      return word;
    endfunction

    function stimulus_t constant_word(bit value);
      stimulus_t word = clean_word();
      word.bits = value ? '1 : '0;
      return word;
    endfunction

    function squelch_t random_cause();
      squelch_t squelch = '0;
      case (pick(
          0, 3
      ))
        0: squelch.absent = 1'b1;
        1: squelch.los = 1'b1;
        2: squelch.stuck = 1'b1;
        default: begin
          squelch.absent = chance(50);
          squelch.los    = chance(50);
          squelch.stuck  = 1'b1;
        end
      endcase
      return squelch;
    endfunction

    function stimulus_t stream_word();
      stimulus_t word;
      if (chance(jump_rate)) jump_line();
      word = dirty_word(pick(errors_low, errors_high));
      if (chance(zero_rate)) word.bits = '0;
      else if (chance(ones_rate)) word.bits = '1;
      else if (chance(garbage_rate)) begin
        for (int k = 0; k < SYMBOLS; k += 32) word.bits[k+:32] = next_random();
      end
      if (chance(unusable_rate)) word.squelch = random_cause();
      word.other_mode = chance(other_mode_rate);
      if (chance(pause_rate)) word.pause = pause_t'(pick(PAUSE_SQUELCHED, PAUSE_UNFITTED));
      word.shadow_bank = chance(10);
      return word;
    endfunction

    // =========================================================================
    // Tables
    // =========================================================================

    function table_t random_table();
      table_t contents;
      for (int p = 0; p < PATTERNS; p++) begin
        for (int phase = 0; phase < PHASES; phase++) contents[p][phase] = rep_t'(next_random());
      end
      return contents;
    endfunction

  endclass

endpackage
