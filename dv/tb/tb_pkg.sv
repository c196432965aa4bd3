// =============================================================================
// tb_pkg.sv : testbench types, text parsing and register map
// =============================================================================

package tb_pkg;

  import eru_pkg::*;

  // ===========================================================================
  // Sizes and limits
  // ===========================================================================

  // Port widths follow the package. Timing and reset values are typed in
  // from the specification, the reduced build's from its sizes section.
  localparam int DATA_W = SAMPLES * SAMPLE_W;
  localparam int DATA_DIGITS = DATA_W / 4;
  localparam int WORD_DIGITS = SYMBOLS / 4;
  localparam longint LATENCY_LIMIT = 64;
  localparam int IDLE_LIMIT = 200;
  localparam int ERROR_PRINT_LIMIT = 40;
`ifdef ERU_REDUCED
  localparam longint LATENCY_CONTINUOUS = 37;
  localparam longint HOLD_LIMIT = 27;
  localparam longint COMMIT_CYCLES = 38;
  localparam longint L_CHANGE_CYCLES = 54;
  localparam int APB_WAIT_LIMIT = 70;
  localparam int L_RESET = 3;
  localparam int PAM4_L_HIGH = 1;
  localparam longint PROFILE_LOAD_CYCLES = 18;
  localparam longint PROFILE_SAVE_CYCLES = 9;
  localparam longint PREFETCH_CYCLES = 10;
  localparam logic [31:0] CONFIG_VALUE = {7'd4, 1'b1, 8'd37, 4'd1, 4'd3, 8'd32};
`else
  localparam longint LATENCY_CONTINUOUS = 41;
  localparam longint HOLD_LIMIT = 23;
  localparam longint COMMIT_CYCLES = 42;
  localparam longint L_CHANGE_CYCLES = 106;
  localparam int APB_WAIT_LIMIT = 122;
  localparam int L_RESET = 5;
  localparam int PAM4_L_HIGH = 2;
  localparam longint PROFILE_LOAD_CYCLES = 66;
  localparam longint PROFILE_SAVE_CYCLES = 33;
  localparam longint PREFETCH_CYCLES = 34;
  localparam logic [31:0] CONFIG_VALUE = {7'd64, 1'b1, 8'd41, 4'd4, 4'd5, 8'd128};
`endif

  typedef logic [DATA_W-1:0] adc_data_t;
  typedef logic [SYMBOLS-1:0] dec_data_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // ===========================================================================
  // Case file records
  // ===========================================================================

  typedef struct {
    bit    valid;
    bit    write;
    addr_t addr;
    data_t data;
    logic [3:0] strb;
    bit    check_data;
    data_t free;
    bit    error;
    int    line;
  } apb_op_t;

  typedef struct {
    bit        rst_n;
    bit        valid;
    bit        los;
    adc_data_t data;
    apb_op_t   apb;
    bit        burst;
    bit        next_valid;
    profile_t  next_profile;
  } stim_cycle_t;

  typedef struct {
    longint    cycle;
    longint    accept;
    bit        squelch;
    epoch_t    epoch;
    dec_data_t data;
    bit        burst;
    int        line;
  } exp_word_t;

  // ===========================================================================
  // Text helpers
  // ===========================================================================

  function automatic string strip_eol(string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text.getc(last) == "\n" || text.getc(last) == "\r")) last--;
    return (last < 0) ? "" : text.substr(0, last);
  endfunction

  function automatic void split(string text, byte separator, ref string parts[$]);
    int start;
    parts.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == separator) begin
        parts.push_back((i > start) ? text.substr(start, i - 1) : "");
        start = i + 1;
      end
    end
  endfunction

  function automatic bit is_hex_digit(byte c);
    return (c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
  endfunction

  function automatic logic [3:0] hex_value(byte c);
    if (c >= "0" && c <= "9") return 4'(c - 8'h30);
    if (c >= "a" && c <= "f") return 4'(c - 8'h57);
    return 4'(c - 8'h37);
  endfunction

  // Digits beyond DATA_W bits are refused by the callers' length checks.
  function automatic bit parse_hex(string text, int digits_max, output adc_data_t value);
    value = '0;
    if (text.len() == 0 || text.len() > digits_max) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (!is_hex_digit(text.getc(i))) return 0;
      value = {value[DATA_W-5:0], hex_value(text.getc(i))};
    end
    return 1;
  endfunction

  function automatic bit parse_dec(string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) < "0" || text.getc(i) > "9") return 0;
      value = value * 10 + longint'(text.getc(i)) - 48;
    end
    return 1;
  endfunction

  function automatic bit parse_bit(string text, output bit value);
    value = (text == "1");
    return text == "0" || text == "1";
  endfunction

  // ===========================================================================
  // Deterministic random source
  // ===========================================================================

  // The testbench keeps its own xorshift state so a +seed value gives the
  // same stimulus under every simulator.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (rng_state == 0) rng_state = 1;
    repeat (8) void'(rng_next());
  endfunction

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int unsigned rng_below(int unsigned limit);
    return rng_next() % limit;
  endfunction

  function automatic adc_data_t rng_adc_data();
    adc_data_t value;
    for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = rng_next();
    return value;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_CTRL,
    ACCESS_PROFILE_CMD
  } access_t;

  typedef struct {
    string name;
    addr_t addr;
    access_t access;
    data_t reset;
    data_t mask;
  } reg_spec_t;

  typedef struct packed {
    logic [15:0] major;
    logic [15:0] minor;
  } version_t;

  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd2;

  // Mode fields of Section 14.7
  localparam int L_NEXT_MODE_POSITION = 8;
  localparam int MODE_FIELD_BIT = 7;
  localparam int PAM4_L_LOW = 1;
  localparam int NRZ_L_LOW = 2;
  localparam data_t L_NEXT_MASK = 32'h0000_0307;

  localparam data_t STATUS_RESET = data_t'(L_RESET) << 4;
  localparam data_t ACTIVE_INFO_RESET = data_t'(L_RESET) << 4;
  localparam data_t SHADOW_INFO_RESET = 32'h0000_0100 | data_t'(L_RESET) << 4;
  localparam data_t CTRL_RW_MASK = 32'h0000_0003;

  // Burst registers of Section 15
  localparam longint PROFILE_SET_CYCLES = 2;
  localparam data_t IRQ_MASK = 32'h0000_1FFF;
  localparam data_t BURST_CTRL_MASK = 32'h0000_7F07;
  localparam data_t BURST_CTRL_RESET = 32'h0000_1000;
  localparam data_t BURST_FIT_RESET = 32'h0000_0100;
  localparam data_t PROFILE_CMD_MASK = 32'h0000_373F;
  localparam data_t PROFILE_CMD_OP_MASK = 32'h0003_0000;
  localparam data_t PROFILE_LEVEL_MASK = 32'h01FF_01FF;
  localparam int LEVEL_DEV_NRZ = 96;
  localparam int LEVEL_DEV_NRZ_2 = 64;
  localparam int LEVEL_DEV_PAM4 = 104;
  localparam data_t PROFILE_LEVEL_RESET = data_t'(LEVEL_DEV_NRZ) << 16;
  localparam data_t PROFILE_INFO_RESET = data_t'(LEVEL_DEV_NRZ) << 20 | data_t'(L_RESET) << 4;

  function automatic void reg_specs(ref reg_spec_t specs[$]);
    specs.delete();
    specs.push_back('{"ID", ADDR_ID, ACCESS_RO, 32'h4552_554D, 32'h0});
    specs.push_back('{"VERSION", ADDR_VERSION, ACCESS_RO, {VERSION_MAJOR, VERSION_MINOR}, 32'h0});
    specs.push_back('{"CONFIG", ADDR_CONFIG, ACCESS_RO, CONFIG_VALUE, 32'h0});
    specs.push_back('{"CTRL", ADDR_CTRL, ACCESS_CTRL, 32'h0, CTRL_RW_MASK});
    specs.push_back('{"STATUS", ADDR_STATUS, ACCESS_RO, STATUS_RESET, 32'h0});
    specs.push_back('{"L_NEXT", ADDR_L_NEXT, ACCESS_RW, data_t'(L_RESET), L_NEXT_MASK});
    specs.push_back('{"IN_CTRL", ADDR_IN_CTRL, ACCESS_RW, 32'd0, 32'h0000_0003});
    specs.push_back('{"IN_OFFSET", ADDR_IN_OFFSET, ACCESS_RW, 32'd0, 32'h0000_007F});
    specs.push_back('{"IN_CLIP", ADDR_IN_CLIP, ACCESS_RW, 32'd63, 32'h0000_003F});
    specs.push_back('{"STUCK_WORDS", ADDR_STUCK_WORDS, ACCESS_RW, 32'd8, 32'h0000_00FF});
    specs.push_back('{"LOS_HOLDOFF", ADDR_LOS_HOLDOFF, ACCESS_RW, 32'd16, 32'h0000_007F});
    specs.push_back('{"TRAIN_COUNT", ADDR_TRAIN_COUNT, ACCESS_RW, 32'd262144, 32'h0007_FFFF});
    specs.push_back('{"TRAIN_LOCK", ADDR_TRAIN_LOCK, ACCESS_RW, 32'h0080_8004, 32'hFFFF_FFFF});
    specs.push_back('{"TRAIN_TIMEOUT", ADDR_TRAIN_TIMEOUT, ACCESS_RW, 32'd4096, 32'h0000_FFFF});
    specs.push_back('{"TRAIN_STATUS", ADDR_TRAIN_STATUS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"TRACK_CTRL", ADDR_TRACK_CTRL, ACCESS_RW, 32'h0100_0005, 32'hFFFF_000F});
    specs.push_back('{"MON_CTRL", ADDR_MON_CTRL, ACCESS_RW, 32'd1024, 32'h0000_FFFF});
    specs.push_back('{"MON_BITS_LO", ADDR_MON_BITS_LO, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_BITS_HI", ADDR_MON_BITS_HI, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_ERRORS", ADDR_MON_ERRORS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_LOCK_LOSS", ADDR_MON_LOCK_LOSS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_QUALITY", ADDR_MON_QUALITY, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_CLIPPED", ADDR_MON_CLIPPED, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_SATURATED", ADDR_MON_SATURATED, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_SQUELCHED", ADDR_MON_SQUELCHED, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_BURSTS", ADDR_MON_BURSTS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"MON_LATE_BURSTS", ADDR_MON_LATE_BURSTS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"IRQ_STATUS", ADDR_IRQ_STATUS, ACCESS_W1C, 32'h0, IRQ_MASK});
    specs.push_back('{"IRQ_ENABLE", ADDR_IRQ_ENABLE, ACCESS_RW, 32'h0, IRQ_MASK});
    specs.push_back('{"ACTIVE_INFO", ADDR_ACTIVE_INFO, ACCESS_RO, ACTIVE_INFO_RESET, 32'h0});
    specs.push_back('{"SHADOW_INFO", ADDR_SHADOW_INFO, ACCESS_RO, SHADOW_INFO_RESET, 32'h0});
    specs.push_back('{"BURST_CTRL", ADDR_BURST_CTRL, ACCESS_RW, BURST_CTRL_RESET, BURST_CTRL_MASK});
    specs.push_back('{"BURST_STATUS", ADDR_BURST_STATUS, ACCESS_RO, 32'h0, 32'h0});
    specs.push_back('{"BURST_FIT", ADDR_BURST_FIT, ACCESS_RO, BURST_FIT_RESET, 32'h0});
    specs.push_back('{"PROFILE_CMD", ADDR_PROFILE_CMD, ACCESS_PROFILE_CMD,
                    32'h0000_0000 | data_t'(L_RESET) << 8, PROFILE_CMD_MASK});
    specs.push_back('{"PROFILE_INFO", ADDR_PROFILE_INFO, ACCESS_RO, PROFILE_INFO_RESET, 32'h0});
    specs.push_back('{"PROFILE_LEVEL", ADDR_PROFILE_LEVEL, ACCESS_RW, PROFILE_LEVEL_RESET,
                    PROFILE_LEVEL_MASK});
  endfunction

  function automatic bit is_table(addr_t addr);
    return addr[11:9] == 3'b010 && addr[1:0] == 2'b00;
  endfunction

  function automatic bit is_mapped(addr_t addr);
    reg_spec_t specs[$];
    if (is_table(addr)) return 1;
    reg_specs(specs);
    foreach (specs[i]) if (specs[i].addr == addr) return 1;
    return 0;
  endfunction

  // Mode and L pairs that L_NEXT takes, L in the mode's own symbols
  function automatic bit l_next_allowed(int mode, int l);
    if (mode == 0) return l >= NRZ_L_LOW && l <= L_RESET;
    if (mode == 1) return l >= PAM4_L_LOW && l <= PAM4_L_HIGH;
    return 0;
  endfunction

  // BURST_CTRL.LEVEL_WORDS: a power of two from 4 to 64
  function automatic bit level_words_allowed(int words);
    return words inside {4, 8, 16, 32, 64};
  endfunction

  // Field ranges of Section 11.3; a write outside them is refused whole.
  function automatic bit write_in_range(addr_t addr, data_t data);
    case (addr)
      ADDR_L_NEXT:        return l_next_allowed(int'(data[9:8]), int'(data[2:0]));
      ADDR_LOS_HOLDOFF:   return data[6:0] <= 64;
      ADDR_TRAIN_COUNT:   return data[18:0] >= 1 && data[18:0] <= 262144;
      ADDR_TRAIN_LOCK:    return data[7:0] != 0;
      ADDR_TRAIN_TIMEOUT: return data[15:0] != 0;
      ADDR_TRACK_CTRL:    return data[3:0] >= 1 && data[3:0] <= 12 && data[31:16] != 0;
      ADDR_MON_CTRL:      return data[15:0] != 0;
      ADDR_BURST_CTRL:    return level_words_allowed(int'(data[14:8]));
      default:            return 1;
    endcase
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  function automatic entry_t reset_entry(int pattern);
    rep_t value;
    // -192 plus 128 for each one among b(k-1), b(k-2) and b(k-3)
    value = rep_t'(-192 + 128 * (pattern[L_MAX-1] + pattern[L_MAX-2] + pattern[L_MAX-3]));
    return '{value, value};
  endfunction

  // Reset table R(mode, L) of Section 14.3 by its closed forms. Patterns
  // from 2^P up keep the longest table's entry.
  function automatic int ones(int value, int low, int high);
    int count;
    count = 0;
    for (int i = low; i <= high; i++) count += (value >> i) & 1;
    return count;
  endfunction

  function automatic int gray_level(int value);
    return (value & 3) ^ ((value & 3) >> 1);
  endfunction

  // PAM4 entry keyed by the newest symbol, bits top..top-1, and the one
  // before it. Phase 0 sits on their boundary and phase 1 on the newest.
  function automatic entry_t pam4_entry(int pattern, int top);
    entry_t entry;
    int     newest;
    int     previous;
    newest   = gray_level(pattern >> (top - 1));
    previous = gray_level(pattern >> (top - 3));
    entry[0] = rep_t'(-192 + 64 * (newest + previous));
    entry[1] = rep_t'(-192 + 128 * newest);
    return entry;
  endfunction

  function automatic entry_t mode_reset_entry(bit pam4, int l, int pattern);
    rep_t value;
    int   width;
    width = pam4 ? 2 * l + 2 : l + 1;
    if (pattern >= (1 << width)) begin
      if (pam4) return pam4_entry(pattern, L_MAX);
      else return reset_entry(pattern);
    end else if (pam4) begin
      return pam4_entry(pattern, width - 1);
    end else if (l == 2) begin
      value = rep_t'(-128 + 128 * ones(pattern, 0, 1));
    end else begin
      value = rep_t'(-192 + 128 * ones(pattern, l - 3, l - 1));
    end
    return '{value, value};
  endfunction

  function automatic data_t table_word(entry_t entry);
    return {{7{entry[1][REP_W-1]}}, entry[1], {7{entry[0][REP_W-1]}}, entry[0]};
  endfunction

  function automatic entry_t table_entry(data_t word);
    return '{rep_t'(word[24:16]), rep_t'(word[8:0])};
  endfunction

  // L change of Section 7.3, from memory l_old to l_new
  function automatic void l_change_table(input table_t active, input int l_old, input int l_new,
                                         output table_t shadow);
    int span;
    int sum;
    shadow = active;
    for (int q = 0; q < (1 << (l_new + 1)); q++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (l_new < l_old) begin
          span = 1 << (l_old - l_new);
          sum  = 0;
          for (int i = 0; i < span; i++) sum += int'(active[q*span+i][phase]);
          shadow[q][phase] = rep_t'((sum + span / 2) >>> (l_old - l_new));
        end else begin
          shadow[q][phase] = active[q>>(l_new-l_old)][phase];
        end
      end
    end
  endfunction

  // ===========================================================================
  // Ingress clip count
  // ===========================================================================

  function automatic int clip_count(adc_data_t data, bit polarity, logic [6:0] offset,
                                    logic [5:0] clip);
    int count;
    int sample;
    count = 0;
    for (int i = 0; i < SAMPLES; i++) begin
      sample = int'(data[SAMPLE_W*i+:SAMPLE_W]) - 64;
      if (polarity) sample = (sample == -64) ? 63 : -sample;
      sample += int'($signed(offset));
      if (sample > 63) sample = 63;
      if (sample < -64) sample = -64;
      if (sample > int'(clip) || sample < -int'(clip)) count++;
    end
    return count;
  endfunction

endpackage
