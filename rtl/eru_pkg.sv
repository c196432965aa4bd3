// =============================================================================
// eru_pkg.sv : shared sizes, types and register map
// =============================================================================

package eru_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // ERU_REDUCED selects the proof and layout size and changes nothing else.
`ifdef ERU_REDUCED
  localparam int SYMBOLS = 32;
  localparam int L_MAX = 3;
  localparam int PROFILES = 4;
`else
  localparam int SYMBOLS = 128;
  localparam int L_MAX = 5;
  localparam int PROFILES = 64;
`endif

  localparam int L_MIN = 2;
  localparam int L_W = 3;

  // PAM4 memory in PAM4 symbols, so that 2 L_p + 2 patterns bits fit the table
  localparam int PAM4_L_MIN = 1;
  localparam int PAM4_L_MAX = (L_MAX - 1) / 2;
  localparam int SAMPLES = 2 * SYMBOLS;
  localparam int SAMPLE_W = 7;
  localparam int PHASES = 2;
  localparam int BLOCK_SYMBOLS = 32;
  localparam int BLOCKS = SYMBOLS / BLOCK_SYMBOLS;
  localparam int HALF = BLOCK_SYMBOLS / 2;
  localparam int HEAD = 2 * (L_MAX + 1);
  localparam int BLOCK_SPAN = BLOCK_SYMBOLS + 2 * HEAD;
  localparam int WORD_SPAN = SYMBOLS + 2 * HEAD;
  localparam int STEPS = (HALF + HEAD) / 2;
  localparam int STATES = 2 ** L_MAX;
  localparam int PATTERNS = 2 ** (L_MAX + 1);
  localparam int WINDOWS = 2 ** (L_MAX + 2);
  localparam int GROUPS = L_MAX - L_MIN + 1;
  localparam int DIRECTIONS = 2;

  localparam int SYMBOL_W = $clog2(SYMBOLS);
  localparam int STATE_W = L_MAX;
  localparam int PATTERN_W = L_MAX + 1;
  localparam int WINDOW_W = L_MAX + 2;
  localparam int SEQ_W = 8;

  // ===========================================================================
  // Fixed-point formats
  // ===========================================================================

  localparam int REP_W = 9;  // Q1.8 table entry
  localparam int DIFF_W = 10;  // 4x - r, in 1/256
  localparam int SQUARE_W = 10;  // floor((4x - r)^2 / 256), at most 1020
  localparam int BM_W = 10;  // symbol metric, Q2.8, saturating
  localparam int BM4_W = BM_W + 1;  // radix-4 pair sum
  localparam int PM_W = 14;  // modulo path metric
  localparam int SURV_W = HALF;
  localparam int EPOCH_W = 4;
  localparam int CLIP_COUNT_W = $clog2(SAMPLES + 1);

  // Trainer, tracker and monitor
  localparam int PRBS_W = 31;
  localparam int TRAIN_COUNT_W = 19;
  localparam int TRAIN_SUM_W = TRAIN_COUNT_W + SAMPLE_W - 1;  // 2^18 samples of -64..63
  localparam int TRACK_FRACTION_W = 8;
  localparam int TRACK_W = REP_W + TRACK_FRACTION_W;
  localparam int MON_BITS_W = 48;
  localparam int MON_LOSS_W = 16;
  localparam int COUNTER_W = 32;

  localparam int BM_MAX = 2 ** BM_W - 1;

  // Reset table: REP_BASE plus REP_STEP for every one among b(k-1), b(k-2)
  // and b(k-3), so the levels are -0.75, -0.25, +0.25 and +0.75.
  localparam int REP_BASE = -192;
  localparam int REP_STEP = 128;
  localparam int DEFAULT_KEY_LSB = L_MAX - 3;  // b(k-3)
  localparam int DEFAULT_KEY_W = 3;

  // PAM4 reset table: the Gray levels of symbols m and m-1 of the longest
  // PAM4 pattern, symbol m-1 in bits b(2m-1) and b(2m-2)
  localparam int PAM4_KEY_LSB = 2 * PAM4_L_MAX - 2;

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  localparam int INGRESS_LAT = 2;
  localparam int WINDOW_LAT = 2;
  localparam int BMU_LAT = 3;
  localparam int TRELLIS_LAT = 2 * STEPS;
  localparam int MERGE_LAT = 4;
  localparam int EGRESS_LAT = 2;
  localparam int LATENCY = INGRESS_LAT + WINDOW_LAT + BMU_LAT + TRELLIS_LAT + MERGE_LAT + EGRESS_LAT;
  localparam int LATENCY_MAX = 64;
  localparam int HOLD_MAX = LATENCY_MAX - LATENCY;
  localparam int RELEASE_TO_OUT = BMU_LAT + TRELLIS_LAT + MERGE_LAT + EGRESS_LAT;
  localparam int MON_READ_LAT = 2;
  localparam int D_DRAIN = RELEASE_TO_OUT + MON_READ_LAT + 1;
  localparam int COMMIT_BOUND = D_DRAIN + 2;
  localparam int L_CHANGE_BOUND = PATTERNS + D_DRAIN + 2;

  // Divide into the result buffer: pattern q written at the end of cycle
  // d + TRAIN_FIRST_WRITE + TRAIN_SLOT q, complete TRAIN_DIVIDE_LAT cycles
  // after the start d.
  localparam int TRAIN_SLOT = 12;
  localparam int TRAIN_FIRST_WRITE = 2 * TRAIN_SLOT;
  localparam int TRAIN_DIVIDE_LAT = TRAIN_FIRST_WRITE + TRAIN_SLOT * (PATTERNS - 1) + 1;

  // ===========================================================================
  // Burst mode
  // ===========================================================================

  // Profile store: two patterns a RAM row, so a profile is PROFILE_ROWS rows
  localparam int PROFILE_W = $clog2(PROFILES);
  localparam int PROFILE_ROWS = PATTERNS / 2;
  localparam int ROW_W = $clog2(PROFILE_ROWS);
  localparam int RAM_ROWS = PROFILES * PROFILE_ROWS;
  localparam int RAM_ADDR_W = $clog2(RAM_ROWS);
  localparam int RAM_DATA_W = 2 * PHASES * REP_W;

  // Level references and the level fit, in table units (1/256)
  localparam int DEV_W = 9;  // mean absolute deviation, 0..511
  localparam int TRAIN_MEAN_SUM_W = TRAIN_COUNT_W + REP_W - 1;  // 2^18 means of -256..255
  localparam int TRAIN_DEV_SUM_W = TRAIN_COUNT_W + DEV_W - 1;  // 2^18 deviations of 0..511
  localparam int GAIN_W = 10;  // unsigned Q2.8
  localparam int GAIN_ONE = 256;
  localparam int GAIN_MIN = 128;
  localparam int GAIN_MAX = 512;
  localparam int LEVEL_WORDS_MIN = 4;
  localparam int LEVEL_WORDS_MAX = 64;
  localparam int LEVEL_WORDS_RESET = 16;
  localparam int LEVEL_WORDS_W = $clog2(LEVEL_WORDS_MAX + 1);

  // Announcements wait as long as words take through the ingress.
  localparam int ANNOUNCE_LAT = INGRESS_LAT;

  // Cycles from the last clean word's acceptance to the level result
  localparam int LEVEL_LAT = 6;

  // Prefetch: PROFILE_ROWS reads from its start cycle p, the bank complete
  // and usable by a switch from p + PREFETCH_LAT.
  localparam int PREFETCH_LAT = PROFILE_ROWS + 2;

  // A switch's save writes one row a cycle from s + 1 and ends before the
  // copy of the drain.
  localparam int SAVE_LAT = PROFILE_ROWS;

  // Host profile operations, from the serve cycle h to the unlock. A LOAD
  // reads a row every second cycle and writes one pattern a cycle.
  localparam int PROFILE_LOAD_BOUND = PATTERNS + 2;
  localparam int PROFILE_SAVE_BOUND = PROFILE_ROWS + 1;
  localparam int PROFILE_SET_BOUND = 2;

  // Level fit: the gain divide, then one pattern a cycle and the swap with
  // the last write.
  localparam int FIT_FIRST_WRITE = 16;
  localparam int FIT_SWAP = FIT_FIRST_WRITE + PATTERNS - 1;
  localparam int FIT_BOUND = FIT_SWAP + D_DRAIN + 2;

  // Longest lock: a fit ended by a flag in its last write cycle, whose switch
  // is served in the cycle after and drains. A host shadow write waits out
  // at most this, less its serve cycle.
  localparam int LOCK_BOUND = FIT_SWAP + 1 + COMMIT_BOUND;

  // Training install: the result buffer written and swapped in the serve
  // cycle, then the drain of a commit.
  localparam int INSTALL_BOUND = D_DRAIN + 2;

  // Cycles from a word's output cycle to the effect of its tap
  localparam int TRAIN_LAT = 2;  // trainer outcome applied
  localparam int TRACK_WRITE_LAT = 1;  // tracker shadow write
  localparam int TRACK_REQUEST_LAT = 2;  // tracker commit request
  localparam int MON_LAT = 2;  // monitor counters and lock
  localparam int CLIP_LAT = INGRESS_LAT;  // clip count after acceptance

  // ===========================================================================
  // Samples, tables and metrics
  // ===========================================================================

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef sample_t [PHASES-1:0] symbol_samples_t;
  typedef logic signed [REP_W-1:0] rep_t;
  typedef rep_t [PHASES-1:0] entry_t;
  typedef entry_t [PATTERNS-1:0] table_t;
  typedef logic [BM_W-1:0] bm_t;
  typedef logic [BM4_W-1:0] bm4_t;
  typedef logic [PM_W-1:0] pm_t;
  typedef logic [SURV_W-1:0] surv_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [L_W-1:0] l_t;
  typedef logic [PATTERN_W-1:0] pattern_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // ===========================================================================
  // Modes
  // ===========================================================================

  typedef enum logic {
    MODE_NRZ  = 1'b0,
    MODE_PAM4 = 1'b1
  } mode_t;

  // L counts NRZ symbols in NRZ and PAM4 symbols in PAM4, and one PAM4
  // symbol is one radix-4 step of the bit trellis.
  function automatic l_t trellis_l(input mode_t mode, input l_t l);
    return (mode == MODE_PAM4) ? {l[L_W-2:0], 1'b0} : l;
  endfunction

  // Pattern width P: bits of a table pattern
  function automatic l_t pattern_width(input mode_t mode, input l_t l);
    return (mode == MODE_PAM4) ? {l[L_W-2:0], 1'b0} + l_t'(2) : l + l_t'(1);
  endfunction

  function automatic logic l_allowed(input mode_t mode, input l_t l);
    if (mode == MODE_PAM4) return l >= l_t'(PAM4_L_MIN) && l <= l_t'(PAM4_L_MAX);
    return l >= l_t'(L_MIN) && l <= l_t'(L_MAX);
  endfunction

  // ===========================================================================
  // Reset tables
  // ===========================================================================

  function automatic int gray_level(input int value);
    return value ^ (value >> 1);
  endfunction

  // Entry of the longest memory of a mode. NRZ phases are alike. The PAM4
  // phase 0 sample lies on the boundary after symbol m-1, so it takes the
  // mean of both levels, and phase 1 the level of symbol m.
  function automatic rep_t reset_longest_entry(input mode_t mode, input int pattern,
                                               input int phase);
    int ones;
    int newest;
    int previous;
    if (mode == MODE_PAM4) begin
      newest   = gray_level((pattern >> (PAM4_KEY_LSB + 2)) & 3);
      previous = gray_level((pattern >> PAM4_KEY_LSB) & 3);
      if (phase == 1) return rep_t'(REP_BASE + REP_STEP * newest);
      return rep_t'(REP_BASE + REP_STEP / 2 * (newest + previous));
    end
    ones = 0;
    for (int bit_index = 0; bit_index < DEFAULT_KEY_W; bit_index++) begin
      ones += (pattern >> (DEFAULT_KEY_LSB + bit_index)) & 1;
    end
    return rep_t'(REP_BASE + REP_STEP * ones);
  endfunction

  // A shorter memory takes the longest table collapsed by the L change rule,
  // and the patterns from 2^P up keep their longest entries.
  function automatic rep_t reset_table_entry(input mode_t mode, input l_t l, input int pattern,
                                             input int phase);
    int longest;
    int span;
    int sum;
    longest = (mode == MODE_PAM4) ? 2 * PAM4_L_MAX + 2 : L_MAX + 1;
    span = longest - int'(pattern_width(mode, l));
    if (pattern >= 2 ** int'(pattern_width(mode, l)) || span == 0) begin
      return reset_longest_entry(mode, pattern, phase);
    end
    sum = 0;
    for (int index = 0; index < 2 ** span; index++) begin
      sum += int'(reset_longest_entry(mode, (pattern << span) + index, phase));
    end
    return rep_t'((sum + 2 ** (span - 1)) >>> span);
  endfunction

  function automatic table_t reset_table(input mode_t mode, input l_t l);
    table_t result;
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        result[pattern][phase] = reset_table_entry(mode, l, pattern, phase);
      end
    end
    return result;
  endfunction

  // Reset tables of every mode and L code, indexed [mode][L]. A pair that no
  // register accepts holds the table given as refused.
  function automatic table_t [2**$bits(mode_t)-1:0][2**L_W-1:0] reset_tables(input table_t refused);
    table_t [2**$bits(mode_t)-1:0][2**L_W-1:0] tables;
    for (int mode = 0; mode < 2 ** $bits(mode_t); mode++) begin
      for (int l = 0; l < 2 ** L_W; l++) begin
        if (l_allowed(mode_t'(mode), l_t'(l))) begin
          tables[mode][l] = reset_table(mode_t'(mode), l_t'(l));
        end else begin
          tables[mode][l] = refused;
        end
      end
    end
    return tables;
  endfunction

  // ===========================================================================
  // Profiles and levels
  // ===========================================================================

  typedef logic [PROFILE_W-1:0] profile_t;
  typedef logic [DEV_W-1:0] dev_t;
  typedef logic [GAIN_W-1:0] gain_t;

  // A bank, a word or a burst either holds one profile or none.
  typedef struct packed {
    logic     valid;
    profile_t index;
  } profile_tag_t;

  // Level references: mean and mean absolute deviation, in table units
  typedef struct packed {
    rep_t mean;
    dev_t dev;
  } level_t;

  // Flip-flop part of a stored profile
  typedef struct packed {
    logic   valid;
    mode_t  mode;
    l_t     l;
    level_t level;
  } profile_meta_t;

  // Level references of a reset table: the mean of its 2^P patterns of both
  // phases, and their mean absolute deviation about that mean, each rounded
  // down.
  function automatic level_t reset_level(input mode_t mode, input l_t l);
    int     count;
    int     sum;
    int     mean;
    int     deviation;
    level_t result;
    count = 2 ** int'(pattern_width(mode, l));
    sum   = 0;
    for (int pattern = 0; pattern < count; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        sum += int'(reset_table_entry(mode, l, pattern, phase));
      end
    end
    mean = (sum >= 0) ? sum / (PHASES * count) : -((-sum + PHASES * count - 1) / (PHASES * count));
    deviation = 0;
    for (int pattern = 0; pattern < count; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        int difference;
        difference = int'(reset_table_entry(mode, l, pattern, phase)) - mean;
        deviation += (difference < 0) ? -difference : difference;
      end
    end
    result.mean = rep_t'(mean);
    result.dev  = dev_t'(deviation / (PHASES * count));
    return result;
  endfunction

  // ===========================================================================
  // Word tag
  // ===========================================================================

  typedef struct packed {
    logic absent;   // a neighbour word is missing
    logic los;
    logic stuck;
    logic holdoff;
    logic acquire;  // no acquired table yet
    logic profile;  // burst mode: the bank does not hold the burst's profile
  } squelch_t;

  typedef struct packed {
    logic                valid;
    logic                bank;
    epoch_t              epoch;
    mode_t               mode;
    l_t                  l;
    profile_tag_t        profile;      // profile tag of the bank
    logic                fitted;       // fitted bit of the bank
    logic                flagged;      // i_adc_burst of the word
    logic                last;         // the successor is LOS-flagged or flagged
    logic                burst_mode;   // BURST_CTRL.ENABLE at acceptance
    squelch_t            squelch;
    logic [SYMBOL_W-1:0] tap_pos;
    logic                tap_unused;   // pattern reaches into a hold-limit tail
    symbol_samples_t     tap_samples;
    seq_t                seq;
  } word_tag_t;

  typedef struct packed {
    logic   valid;
    logic   bank;
    epoch_t epoch;
    mode_t  mode;
    l_t     l;
  } step_tag_t;

  // ===========================================================================
  // Ingress word
  // ===========================================================================

  typedef struct packed {
    logic los;
    logic stuck;
    logic start;    // first word after reset or enable
    logic holdoff;
    logic flagged;     // i_adc_burst of the word
    logic burst_mode;  // BURST_CTRL.ENABLE at acceptance
  } word_flags_t;

  // A flag acts when it comes with a word accepted in burst mode.
  function automatic logic burst_flag(input word_flags_t flags);
    return flags.flagged && flags.burst_mode;
  endfunction

  // Level measurement of a burst, presented for one cycle
  typedef struct packed {
    logic   valid;
    level_t level;
  } level_result_t;

  // ===========================================================================
  // Egress tap
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    word_tag_t          tag;
    logic [SYMBOLS-1:0] decisions;  // raw, never squelched
    logic [L_MAX-1:0]   previous;   // last L_MAX raw bits of the word before
    pattern_t           pattern;    // tap pattern at L_MAX, newest bit high
  } tap_t;

  // ===========================================================================
  // Configuration and requests
  // ===========================================================================

  typedef struct packed {
    logic                     enable;
    logic                     track_enable;
    logic                     polarity;
    logic                     phase;
    sample_t                  offset;
    logic [5:0]               clip;
    logic [7:0]               stuck_words;
    logic [6:0]               los_holdoff;
    mode_t                    next_mode;
    l_t                       next_l;
    logic [18:0]              train_count;
    logic [7:0]               train_check_words;
    logic [7:0]               train_err_max;
    logic [15:0]              train_min_ones;
    logic [15:0]              train_timeout;
    logic [3:0]               track_shift;
    logic [15:0]              track_interval;
    logic [15:0]              mon_window;
    logic                     burst_enable;
    logic                     burst_level;
    logic                     burst_save;
    logic [LEVEL_WORDS_W-1:0] level_words;
    profile_t                 profile_select;
    level_t                   profile_level;
  } cfg_t;

  typedef enum logic [1:0] {
    PROFILE_NONE = 2'd0,
    PROFILE_LOAD = 2'd1,
    PROFILE_SAVE = 2'd2,
    PROFILE_SET  = 2'd3
  } profile_op_t;

  typedef struct packed {
    logic        commit;
    logic        l_change;
    logic        retrain;
    logic        snapshot;
    logic        staging_clear;
    profile_op_t profile_op;
    profile_t    profile_index;
    mode_t       profile_mode;
    l_t          profile_l;
  } host_req_t;

  typedef enum logic [1:0] {
    SRC_SEQUENCER = 2'd0,
    SRC_TRAIN     = 2'd1,
    SRC_HOST      = 2'd2,
    SRC_TRACK     = 2'd3
  } write_src_t;

  typedef struct packed {
    logic       valid;
    write_src_t src;
    pattern_t   pattern;
    entry_t     entry;
  } table_write_t;

  typedef struct packed {
    logic         swap;         // shadow becomes active
    logic         prefetch;     // with swap: the prefetch bank is written first
    logic         install;      // with swap: the training result is written first
    epoch_t       epoch;        // epoch of the new active bank
    mode_t        mode;         // mode of the new active bank
    l_t           l;            // memory length of the new active bank
    profile_tag_t profile;      // profile tag of the new active bank
    level_t       level;        // level references of the new active bank
    logic         refined;      // refined bit of the new active bank
    logic         fitted;       // with swap: fitted bit of the new active bank;
                                // without: 0 clears both banks' bits
    logic         copy;         // active bank copied into the shadow
    logic         shadow_meta;  // without a swap: the shadow takes mode, L, profile, level
  } table_ctrl_t;

  typedef struct packed {
    logic         bank;            // active bank index
    epoch_t       active_epoch;
    mode_t        active_mode;
    l_t           active_l;
    profile_tag_t active_profile;
    level_t       active_level;
    logic         active_refined;  // changed by more than level fits since its switch
    logic         active_fitted;   // fitted to the burst in progress
    epoch_t       shadow_epoch;
    mode_t        shadow_mode;
    l_t           shadow_l;
    profile_tag_t shadow_profile;
    level_t       shadow_level;
    logic         shadow_refined;
    logic         shadow_fitted;
  } table_info_t;

  // Prefetch bank as the sequencer sees it
  typedef struct packed {
    logic          complete;  // holds the whole of its target profile
    profile_tag_t  target;    // profile being or last fetched
    profile_meta_t meta;      // the profile's metadata, reset table's if invalid
  } prefetch_info_t;

  // Profile store state for the registers
  typedef struct packed {
    prefetch_info_t prefetch;
    logic           queued;          // an announcement waits behind a switch
    profile_tag_t   queued_profile;
    profile_tag_t   announced;       // profile of the next flag
    logic           ram_busy;        // a save, a prefetch or a host operation holds the RAM
    profile_meta_t  selected;        // PROFILE_INFO
    profile_tag_t   op_profile;      // profile of the host operation
    profile_meta_t  op_meta;         // its metadata, the reset table's if invalid
  } profile_status_t;

  // Sequencer phase of the operation in progress
  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_WRITE   = 3'd1,  // L or mode change writes
    PHASE_DRAIN   = 3'd2,
    PHASE_FIT     = 3'd4,
    PHASE_PROFILE = 3'd5,
    PHASE_CUT     = 3'd6   // copy after a fit ended by a flag
  } reconf_phase_t;

  // Sequencer operation, kept from its serve to its unlock
  typedef enum logic [2:0] {
    KIND_COMMIT   = 3'd0,
    KIND_L_CHANGE = 3'd1,
    KIND_INSTALL  = 3'd2,
    KIND_TRACK    = 3'd3,
    KIND_SWITCH   = 3'd4,
    KIND_FIT      = 3'd5,
    KIND_PROFILE  = 3'd6
  } reconf_kind_t;

  typedef struct packed {
    logic busy;
    logic locked;
    logic pend_commit;
    logic pend_l_change;
    logic pend_load;
    logic pend_track;
    logic staging;
    logic staging_lost;
    logic acquired;
    logic pend_switch;
    logic pend_fit;
    logic pend_profile;
    gain_t fit_gain;  // last level fit
    rep_t fit_mean;
  } reconf_status_t;

  // Host profile operation, presented to the profile store in its serve
  // cycle
  typedef struct packed {
    profile_op_t op;
    profile_t    index;
    mode_t       mode;   // SET
    l_t          l;      // SET
    level_t      level;  // SAVE: PROFILE_LEVEL
  } profile_cmd_t;

  // Burst events that the monitor counts
  typedef struct packed {
    logic burst;  // an acting flag reached the sequencer
    logic late;   // the burst is late or has no profile
  } burst_events_t;

  // Burst mode requests, as the sequencer's service order takes them
  typedef struct packed {
    logic         switch_ready;    // a switch is pending and its prefetch is complete
    logic         switch_pending;  // STATUS.PEND_SWITCH
    profile_tag_t switch_profile;  // profile that the switch swaps in
    logic         fit;             // a level fit wants service
    logic         profile;         // a host profile operation wants service
    logic         profile_load;    // the host profile operation last requested is a LOAD
  } burst_request_t;

  // Burst mode operations that the sequencer serves in this cycle
  typedef struct packed {
    logic burst_switch;
    logic fit;
    logic profile;
  } burst_serve_t;

  // ===========================================================================
  // Trainer and monitor status
  // ===========================================================================

  typedef enum logic [1:0] {
    TRAIN_IDLE       = 2'd0,
    TRAIN_LOCK       = 2'd1,
    TRAIN_ACCUMULATE = 2'd2,
    TRAIN_LOAD       = 2'd3
  } train_state_t;

  typedef struct packed {
    train_state_t             state;
    logic                     failed;
    logic                     done;
    logic [TRAIN_COUNT_W-1:0] count;
    logic                     locked;
  } train_status_t;

  // Result buffer of the trainer's divide, installed by the sequencer
  typedef struct packed {
    logic                valid;    // buffer complete
    mode_t               mode;     // mode of the divide
    l_t                  l;        // L of the divide
    logic [PATTERNS-1:0] counted;  // C(q) > 0 and q < 2^P
    table_t              entries;  // divided entries, 0 where not counted
    level_t              level;    // tap-weighted means of the references
  } train_result_t;

  // Captured tap word, as the trainer's PRBS31 checker takes it
  typedef struct packed {
    logic                valid;
    logic                usable;      // the run may learn from it
    logic                burst_mode;  // accepted in burst mode
    logic [SYMBOLS-1:0]  bits;        // raw decisions
    logic [SYMBOL_W-1:0] position;    // tap position in the word
  } train_tap_t;

  // What the trainer does with the word that the checker has predicted
  typedef struct packed {
    logic         restart;     // the run restarts
    logic         locking;     // taken in TRAIN_LOCK
    logic         accumulate;  // usable and taken in TRAIN_ACCUMULATE
    logic         paused;      // taken and pausing the run
    logic         drop;        // an unusable word or a failed group clears the sums
    logic         load;        // TRAIN_COUNT reached
    logic         usable;
    train_state_t state_next;  // trainer state in the next cycle
  } train_step_t;

  // Checker outcome for that word
  typedef struct packed {
    logic lock;
    logic timeout;       // TRAIN_TIMEOUT words in TRAIN_LOCK
    logic group_failed;  // error threshold exceeded in TRAIN_ACCUMULATE
  } train_check_t;

  typedef struct packed {
    logic [MON_BITS_W-1:0] bits;
    logic [COUNTER_W-1:0]  errors;
    logic [MON_LOSS_W-1:0] losses;
    logic [COUNTER_W-1:0]  quality;
    logic [COUNTER_W-1:0]  clipped;
    logic [COUNTER_W-1:0]  saturated;
    logic [COUNTER_W-1:0]  squelched;
    logic [COUNTER_W-1:0]  bursts;
    logic [COUNTER_W-1:0]  late_bursts;
  } mon_counters_t;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  localparam int IRQ_W = 13;
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_L_CHANGE_DONE = 1;
  localparam int IRQ_TRAIN_DONE = 2;
  localparam int IRQ_TRAIN_FAIL = 3;
  localparam int IRQ_LOS = 4;
  localparam int IRQ_STUCK = 5;
  localparam int IRQ_MON_LOCK_LOSS = 6;
  localparam int IRQ_STAGING_LOST = 7;
  localparam int IRQ_TRACK_COMMIT = 8;
  localparam int IRQ_BURST_LATE = 9;
  localparam int IRQ_CANCELLED = 10;
  localparam int IRQ_PROFILE_DONE = 11;
  localparam int IRQ_FIT_DONE = 12;

  typedef logic [IRQ_W-1:0] irq_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_L_NEXT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_IN_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IN_OFFSET = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_IN_CLIP = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_STUCK_WORDS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOS_HOLDOFF = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN_COUNT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN_LOCK = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN_TIMEOUT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN_STATUS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_CTRL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_CTRL = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_BITS_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_BITS_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_ERRORS = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_LOCK_LOSS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_QUALITY = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_CLIPPED = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_SATURATED = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_SQUELCHED = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_BURSTS = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_LATE_BURSTS = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_INFO = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_INFO = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_CTRL = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_STATUS = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_FIT = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROFILE_CMD = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROFILE_INFO = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROFILE_LEVEL = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_TABLE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_TABLE = 12'h500;

  localparam logic [31:0] ID_VALUE = 32'h4552_554D;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // CTRL fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_TRACK_ENABLE = 1;
  localparam int CTRL_COMMIT = 8;
  localparam int CTRL_L_CHANGE = 9;
  localparam int CTRL_RETRAIN = 10;
  localparam int CTRL_SNAPSHOT = 11;
  localparam int CTRL_STAGING_CLEAR = 12;

  // STATUS fields
  localparam int STATUS_EPOCH_LSB = 0;
  localparam int STATUS_L_LSB = 4;
  localparam int STATUS_MODE = 7;
  localparam int STATUS_BUSY = 8;
  localparam int STATUS_PEND_COMMIT = 9;
  localparam int STATUS_PEND_L_CHANGE = 10;
  localparam int STATUS_PEND_LOAD = 11;
  localparam int STATUS_PEND_TRACK = 12;
  localparam int STATUS_STAGING = 13;
  localparam int STATUS_STAGING_LOST = 14;
  localparam int STATUS_ACQUIRED = 15;
  localparam int STATUS_LOS = 16;
  localparam int STATUS_STUCK = 17;
  localparam int STATUS_TRAIN_LOCKED = 18;
  localparam int STATUS_MON_LOCKED = 19;
  localparam int STATUS_PEND_SWITCH = 20;
  localparam int STATUS_PEND_FIT = 21;
  localparam int STATUS_PEND_PROFILE = 22;

  // L_NEXT fields, and the mode codes of L_NEXT.MODE and the MODE bits
  localparam int L_NEXT_L_LSB = 0;
  localparam int L_NEXT_MODE_LSB = 8;
  localparam int L_NEXT_MODE_W = 2;
  // ACTIVE_INFO and SHADOW_INFO fields
  localparam int INFO_EPOCH_LSB = 0;  // 4 bits
  localparam int INFO_L_LSB = 4;  // 3 bits
  localparam int INFO_MODE = 7;
  localparam int INFO_BANK = 8;
  localparam int INFO_LOCKED = 9;  // SHADOW_INFO only
  localparam int CONFIG_PAM4 = 24;
  localparam int CONFIG_PROFILES_LSB = 25;  // 7 bits

  // BURST_CTRL fields
  localparam int BURST_CTRL_ENABLE = 0;
  localparam int BURST_CTRL_LEVEL = 1;
  localparam int BURST_CTRL_SAVE = 2;
  localparam int BURST_CTRL_LEVEL_WORDS_LSB = 8;  // 7 bits

  // BURST_STATUS fields
  localparam int BURST_STATUS_ACTIVE_LSB = 0;  // 6 bits
  localparam int BURST_STATUS_ACTIVE_HELD = 6;
  localparam int BURST_STATUS_REFINED = 7;
  localparam int BURST_STATUS_PREFETCH_LSB = 8;  // 6 bits
  localparam int BURST_STATUS_PREFETCH_HELD = 14;
  localparam int BURST_STATUS_PREFETCH_DONE = 15;
  localparam int BURST_STATUS_QUEUED = 16;
  localparam int BURST_STATUS_ANNOUNCED = 17;
  localparam int BURST_STATUS_LEVEL_FAIL = 18;
  localparam int BURST_STATUS_FITTED = 19;
  localparam int BURST_STATUS_NEXT_LSB = 24;  // 6 bits

  // BURST_FIT fields
  localparam int BURST_FIT_GAIN_LSB = 0;  // 10 bits
  localparam int BURST_FIT_MEAN_LSB = 16;  // 9 bits

  // PROFILE_CMD fields
  localparam int PROFILE_CMD_PROFILE_LSB = 0;  // 6 bits
  localparam int PROFILE_CMD_L_LSB = 8;  // 3 bits
  localparam int PROFILE_CMD_MODE_LSB = 12;  // 2 bits
  localparam int PROFILE_CMD_OP_LSB = 16;  // 2 bits, write for a pulse

  // PROFILE_INFO and PROFILE_LEVEL fields
  localparam int PROFILE_INFO_VALID = 0;
  localparam int PROFILE_INFO_MODE = 1;
  localparam int PROFILE_INFO_L_LSB = 4;  // 3 bits
  localparam int PROFILE_LEVEL_MEAN_LSB = 0;  // 9 bits
  localparam int PROFILE_LEVEL_DEV_LSB = 16;  // 9 bits
  localparam int PROFILE_INFO_MEAN_LSB = 8;  // 9 bits
  localparam int PROFILE_INFO_DEV_LSB = 20;  // 9 bits

endpackage
