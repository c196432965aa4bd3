// =============================================================================
// eru_ingress.sv : ADC sample correction, word flags and phase mapping
// =============================================================================

module eru_ingress
  import eru_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_adc_valid,
    input  logic                                 i_adc_los,
    input  logic                                 i_adc_burst,
    input  logic          [SAMPLES*SAMPLE_W-1:0] i_adc_data,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ingress fields of the shared configuration are used here.
    input  cfg_t                                 i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 o_valid,
    output sample_t       [         SAMPLES-1:0] o_samples,
    output word_flags_t                          o_flags,
    output logic                                 o_flag,
    output logic          [    CLIP_COUNT_W-1:0] o_clip_count,
    output logic                                 o_flush,
    output logic                                 o_los,
    output logic                                 o_stuck,
    output level_result_t                        o_level,
    output logic                                 o_level_fail,
    output irq_t                                 o_events
);

  localparam int WIDE_W = SAMPLE_W + 1;
  localparam int LIMIT_W = SAMPLE_W + 2;
  localparam int CLIP_W = $bits(i_cfg.clip);
  localparam int RUN_W = $bits(i_cfg.stuck_words);
  localparam int HOLDOFF_W = $bits(i_cfg.los_holdoff);

  localparam logic signed [WIDE_W-1:0] SAMPLE_MAX = WIDE_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [WIDE_W-1:0] SAMPLE_MIN = -WIDE_W'(2 ** (SAMPLE_W - 1));

  // ===========================================================================
  // Capture
  // ===========================================================================

  // Every setting drives one capture register, and the settings act from
  // these registers in the next cycle, next to their loads across the word.
  // Only the clip bounds are formed before the register, from the few bits
  // they need, so that the port sees no fan-out over the samples.
  logic                               accept;
  logic                               enable_r;
  logic                               started_r;

  logic signed [         LIMIT_W-1:0] clip_level;
  logic signed [         LIMIT_W-1:0] offset;
  logic signed [         LIMIT_W-1:0] above_bound;
  logic signed [         LIMIT_W-1:0] below_bound;
  logic                               full_clip;
  logic                               zero_clipped;

  logic                               raw_valid_r;
  logic                               raw_flush_r;
  logic                               raw_los_r;
  logic                               raw_start_r;
  logic                               raw_flagged_r;
  logic                               raw_burst_mode_r;
  logic        [SAMPLES*SAMPLE_W-1:0] raw_codes_r;
  logic                               raw_railed_r;
  logic                               raw_polarity_r;
  logic                               raw_phase_r;
  sample_t                            raw_offset_r;
  logic        [          CLIP_W-1:0] raw_clip_r;
  logic signed [         LIMIT_W-1:0] raw_upper_bound_r;
  logic signed [         LIMIT_W-1:0] raw_lower_bound_r;
  logic                               raw_rail_above_r;
  logic                               raw_rail_below_r;
  logic                               raw_upper_counts_r;
  logic                               raw_lower_counts_r;
  logic                               raw_zero_clipped_r;
  logic        [           RUN_W-1:0] raw_stuck_words_r;
  logic        [       HOLDOFF_W-1:0] raw_holdoff_r;
  logic        [   LEVEL_WORDS_W-1:0] raw_level_words_r;

  assign accept = i_adc_valid & i_cfg.enable;

  // With offset o and clip level c, the sum exceeds +c when the polarized
  // sample exceeds c - o, and it falls below -c when the polarized sample is
  // below -c - o. Inverted polarity swaps and negates the two bounds, except
  // for code 0, whose polarized value is the saturated +63 and which gets
  // its own flags.
  assign clip_level = LIMIT_W'($signed({1'b0, i_cfg.clip}));
  assign offset = LIMIT_W'(i_cfg.offset);
  assign above_bound = clip_level - offset;
  assign below_bound = -clip_level - offset;

  // Code 0 under inverted polarity is the saturated +63.
  assign full_clip = i_cfg.clip == '1;
  assign zero_clipped = (LIMIT_W'(SAMPLE_MAX) > above_bound & ~full_clip)
      | (LIMIT_W'(SAMPLE_MAX) < below_bound);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= 1'b0;
      started_r        <= 1'b0;
      raw_valid_r      <= 1'b0;
      raw_flush_r      <= 1'b0;
      raw_los_r        <= 1'b0;
      raw_start_r      <= 1'b0;
      raw_flagged_r    <= 1'b0;
      raw_burst_mode_r <= 1'b0;
    end else begin
      enable_r         <= i_cfg.enable;
      started_r        <= i_cfg.enable & (started_r | i_adc_valid);
      raw_valid_r      <= accept;
      raw_flush_r      <= enable_r & ~i_cfg.enable;
      raw_los_r        <= i_adc_los;
      raw_start_r      <= ~started_r;
      raw_flagged_r    <= i_adc_burst;
      raw_burst_mode_r <= i_cfg.burst_enable;
    end
  end

  // Settings are taken with the word, so a write in the accept cycle is seen
  // only by the next word. The data registers load in every cycle and are
  // read only behind raw_valid_r.
  always_ff @(posedge i_clk) begin
    raw_codes_r        <= i_adc_data;
    raw_railed_r       <= (i_adc_data == '0) | (i_adc_data == '1);
    raw_polarity_r     <= i_cfg.polarity;
    raw_phase_r        <= i_cfg.phase;
    raw_offset_r       <= i_cfg.offset;
    raw_clip_r         <= i_cfg.clip;
    raw_upper_bound_r  <= i_cfg.polarity ? -below_bound : above_bound;
    raw_lower_bound_r  <= i_cfg.polarity ? -above_bound : below_bound;
    raw_rail_above_r   <= LIMIT_W'(SAMPLE_MAX) > above_bound;
    raw_rail_below_r   <= LIMIT_W'(SAMPLE_MAX) < below_bound;
    raw_upper_counts_r <= i_cfg.polarity | ~full_clip;
    raw_lower_counts_r <= ~i_cfg.polarity | ~full_clip;
    raw_zero_clipped_r <= zero_clipped;
    raw_stuck_words_r  <= i_cfg.stuck_words;
    raw_holdoff_r      <= i_cfg.los_holdoff;
    raw_level_words_r  <= i_cfg.level_words;
  end

  // ===========================================================================
  // Clip decision
  // ===========================================================================

  logic [SAMPLES-1:0] above;
  logic [SAMPLES-1:0] below;
  logic [SAMPLES-1:0] clipped;

  for (genvar i = 0; i < SAMPLES; i++) begin : g_clip
    logic        [SAMPLE_W-1:0] code;
    logic signed [ LIMIT_W-1:0] centered;
    logic                       upper;
    logic                       lower;

    assign code     = raw_codes_r[i*SAMPLE_W+:SAMPLE_W];
    assign centered = LIMIT_W'($signed({~code[SAMPLE_W-1], code[SAMPLE_W-2:0]}));
    assign upper    = centered > raw_upper_bound_r;
    assign lower    = centered < raw_lower_bound_r;

    always_comb begin
      above[i] = raw_polarity_r ? lower : upper;
      below[i] = raw_polarity_r ? upper : lower;
      if (raw_polarity_r && code == '0) begin
        above[i] = raw_rail_above_r;
        below[i] = raw_rail_below_r;
      end
    end

    // A sum above +63 at full clip level only saturates and is not a clip.
    // The count takes the bounds without the polarity select, which only
    // decides whether a sum above the clip level counts.
    always_comb begin
      clipped[i] = (upper & raw_upper_counts_r) | (lower & raw_lower_counts_r);
      if (raw_polarity_r && code == '0) clipped[i] = raw_zero_clipped_r;
    end
  end

  // ===========================================================================
  // Sample correction
  // ===========================================================================

  sample_t [SAMPLES-1:0] corrected;

  for (genvar i = 0; i < SAMPLES; i++) begin : g_sample
    logic        [SAMPLE_W-1:0] code;
    logic signed [  WIDE_W-1:0] centered;
    logic signed [  WIDE_W-1:0] level;
    sample_t                    polarized;
    sample_t                    sum;

    assign code     = raw_codes_r[i*SAMPLE_W+:SAMPLE_W];
    assign centered = WIDE_W'($signed({~code[SAMPLE_W-1], code[SAMPLE_W-2:0]}));
    assign level    = WIDE_W'($signed({1'b0, raw_clip_r}));

    // polarity
    always_comb begin
      polarized = centered[SAMPLE_W-1:0];
      if (raw_polarity_r) begin
        polarized = (centered == SAMPLE_MIN) ? SAMPLE_MAX[SAMPLE_W-1:0] : sample_t'(-centered);
      end
    end

    // The clip range lies inside the sample range, so clamping the plain sum
    // equals saturating it first, and the low bits of the sum suffice.
    assign sum = polarized + raw_offset_r;

    always_comb begin
      corrected[i] = sum;
      if (above[i]) begin
        corrected[i] = level[SAMPLE_W-1:0];
      end else if (below[i]) begin
        corrected[i] = sample_t'(-level);
      end
    end
  end

  // ===========================================================================
  // Clip count
  // ===========================================================================

  logic [     SAMPLES-1:0][CLIP_COUNT_W-1:0] clip_partial;
  logic [CLIP_COUNT_W-1:0]                   clip_count;

  // pairwise adder tree, summed in place
  always_comb begin
    for (int i = 0; i < SAMPLES; i++) begin
      clip_partial[i] = CLIP_COUNT_W'(clipped[i]);
    end
    for (int stride = 1; stride < SAMPLES; stride = 2 * stride) begin
      for (int i = 0; i < SAMPLES; i += 2 * stride) begin
        clip_partial[i] = clip_partial[i] + clip_partial[i+stride];
      end
    end
    clip_count = clip_partial[0];
  end

  // ===========================================================================
  // Word flags
  // ===========================================================================

  logic [    RUN_W-1:0] run_r;
  logic [    RUN_W-1:0] run_nxt;
  logic [HOLDOFF_W-1:0] since_los_r;
  logic [HOLDOFF_W-1:0] since_los_nxt;
  logic                 flag;
  logic                 acting;
  logic                 stuck;
  logic                 holdoff;
  logic                 zero_word;

  // A burst flag acts in burst mode.
  assign flag   = raw_flagged_r & raw_burst_mode_r;
  assign acting = raw_valid_r & flag;

  // railed and stuck, with an acting flag starting a new run
  always_comb begin
    run_nxt = '0;
    if (raw_railed_r) begin
      run_nxt = (run_r == '1) ? run_r : run_r + 1'b1;
      if (flag) run_nxt = RUN_W'(1);
    end
  end

  assign stuck = (raw_stuck_words_r != '0) & (run_nxt >= raw_stuck_words_r);

  // LOS holdoff, counted in words since the last LOS-flagged word. An acting
  // flag ends it by jumping the count to its limit, which no holdoff reaches.
  always_comb begin
    holdoff       = 1'b0;
    since_los_nxt = '0;
    if (!raw_los_r) begin
      holdoff       = ~flag & (since_los_r < raw_holdoff_r);
      since_los_nxt = (since_los_r == '1 || flag) ? '1 : since_los_r + 1'b1;
    end
  end

  assign zero_word = raw_los_r | stuck;

  // ===========================================================================
  // Zeroing and phase mapping
  // ===========================================================================

  sample_t [SAMPLES-1:0] zeroed;
  sample_t [SAMPLES-1:0] mapped;
  sample_t               last_sample_r;
  sample_t               carried;

  assign zeroed  = zero_word ? '0 : corrected;
  assign carried = raw_start_r ? '0 : last_sample_r;
  assign mapped  = raw_phase_r ? {zeroed[SAMPLES-2:0], carried} : zeroed;

  // ===========================================================================
  // Output
  // ===========================================================================

  logic                           valid_r;
  logic                           flush_r;
  word_flags_t                    flags_r;
  logic                           flag_r;
  logic                           los_r;
  logic                           stuck_r;
  irq_t                           events_r;
  sample_t     [     SAMPLES-1:0] samples_r;
  logic                           phase_r;
  logic        [CLIP_COUNT_W-1:0] clip_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      flush_r     <= 1'b0;
      flags_r     <= '0;
      flag_r      <= 1'b0;
      los_r       <= 1'b0;
      stuck_r     <= 1'b0;
      events_r    <= '0;
      run_r       <= '0;
      since_los_r <= '1;
    end else begin
      valid_r  <= raw_valid_r;
      flush_r  <= raw_flush_r;
      flag_r   <= acting;
      events_r <= '0;
      if (raw_valid_r) begin
        flags_r.los         <= raw_los_r;
        flags_r.stuck       <= stuck;
        flags_r.start       <= raw_start_r;
        flags_r.holdoff     <= holdoff;
        flags_r.flagged     <= raw_flagged_r;
        flags_r.burst_mode  <= raw_burst_mode_r;
        los_r               <= raw_los_r;
        stuck_r             <= stuck;
        events_r[IRQ_LOS]   <= raw_los_r & ~los_r;
        events_r[IRQ_STUCK] <= stuck & ~stuck_r;
        run_r               <= run_nxt;
        since_los_r         <= since_los_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (raw_valid_r) begin
      samples_r     <= mapped;
      phase_r       <= raw_phase_r;
      clip_count_r  <= clip_count;
      last_sample_r <= zeroed[SAMPLES-1];
    end
  end

  assign o_valid      = valid_r;
  assign o_samples    = samples_r;
  assign o_flags      = flags_r;
  assign o_flag       = flag_r;
  assign o_clip_count = clip_count_r;
  assign o_flush      = flush_r;
  assign o_los        = los_r;
  assign o_stuck      = stuck_r;
  assign o_events     = events_r;

  // ===========================================================================
  // Level measurement
  // ===========================================================================

  // The trees run beside the sample path, one stage behind it: the sum of a
  // word is done when the word leaves, so the mean of the first measured word
  // is ready for the deviation of the second. The first word itself is kept
  // and its deviation is taken in the cycle after the last word's, which no
  // measured word can need.
  localparam int SAMPLES_LOG = $clog2(SAMPLES);
  localparam int MEAN_GROUP = 2;
  localparam int MEAN_PARTS = SAMPLES / MEAN_GROUP;
  localparam int MEAN_PART_W = SAMPLE_W + $clog2(MEAN_GROUP);
  localparam int WORD_SUM_W = SAMPLE_W + SAMPLES_LOG;
  localparam int WORDS_LOG_W = $clog2($clog2(LEVEL_WORDS_MAX) + 1);
  localparam int MEAN_ACC_W = WORD_SUM_W + $clog2(LEVEL_WORDS_MAX);
  localparam int MEAN_SHIFT = SAMPLES_LOG - 2;
  localparam int DEV_GROUP = 8;
  localparam int DEV_PARTS = SAMPLES / DEV_GROUP;
  localparam int DEV_PART_W = SAMPLE_W + $clog2(DEV_GROUP);
  localparam int ABOVE_PART_W = $clog2(DEV_GROUP + 1);
  localparam int ABOVE_W = SAMPLES_LOG + 1;
  localparam int WORD_DEV_W = REP_W + SAMPLES_LOG;
  localparam int WIDE_DEV_W = WORD_DEV_W + 2;
  localparam int DEV_ACC_W = WORD_DEV_W + $clog2(LEVEL_WORDS_MAX);
  localparam int DEV_SHIFT = SAMPLES_LOG;

  // Measured words
  logic                     measured;
  logic                     counted;
  logic                     ending;
  logic                     first;
  logic                     last;
  logic                     measuring_r;
  logic                     measuring_nxt;
  logic                     none_counted_r;
  logic                     none_counted_nxt;
  logic                     one_left_r;
  logic                     one_left_nxt;
  logic                     level_fail_r;
  logic                     level_fail_nxt;
  logic [LEVEL_WORDS_W-1:0] remaining_r;
  logic [LEVEL_WORDS_W-1:0] remaining_nxt;
  logic [  WORDS_LOG_W-1:0] words_log;
  logic [  WORDS_LOG_W-1:0] words_log_r;

  // The flagged word only opens the measurement, because its burst may start
  // after the word's first symbol. A LOS, stuck or burst-mode-off word among
  // the measured words ends it without a result.
  assign measured = raw_valid_r & ~flag & measuring_r;
  assign counted  = measured & raw_burst_mode_r & ~raw_los_r & ~stuck;
  assign ending   = measured & ~(raw_burst_mode_r & ~raw_los_r & ~stuck);
  assign first    = counted & none_counted_r;
  assign last     = counted & one_left_r;

  always_comb begin
    words_log = '0;
    for (int bit_index = 0; bit_index < LEVEL_WORDS_W; bit_index++) begin
      if (raw_level_words_r[bit_index]) words_log = WORDS_LOG_W'(bit_index);
    end
  end

  // An acting flag starts a measurement and drops every word of the one
  // before that is still in the trees, its result included.
  logic l1_counted_r;
  logic l1_first_r;
  logic l1_last_r;
  logic l2_counted_r;
  logic l2_first_r;
  logic l2_last_r;
  logic l3_first_r;
  logic l3_last_r;
  logic l4_last_r;
  logic dev_part_valid_r;
  logic dev_word_valid_r;
  logic replay;

  assign replay = l2_last_r;

  // The count keeps a flag for one word left, so that the last word needs no
  // compare behind the stuck flag.
  always_comb begin
    measuring_nxt    = measuring_r;
    none_counted_nxt = none_counted_r;
    one_left_nxt     = one_left_r;
    level_fail_nxt   = level_fail_r;
    remaining_nxt    = remaining_r;
    if (acting) begin
      measuring_nxt    = 1'b1;
      none_counted_nxt = 1'b1;
      one_left_nxt     = raw_level_words_r == LEVEL_WORDS_W'(1);
      level_fail_nxt   = 1'b0;
      remaining_nxt    = raw_level_words_r;
    end else if (counted) begin
      measuring_nxt    = ~one_left_r;
      none_counted_nxt = 1'b0;
      one_left_nxt     = remaining_r == LEVEL_WORDS_W'(2);
      remaining_nxt    = remaining_r - 1'b1;
    end else if (ending) begin
      measuring_nxt  = 1'b0;
      level_fail_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measuring_r      <= 1'b0;
      none_counted_r   <= 1'b0;
      one_left_r       <= 1'b0;
      level_fail_r     <= 1'b0;
      remaining_r      <= '0;
      l1_counted_r     <= 1'b0;
      l1_first_r       <= 1'b0;
      l1_last_r        <= 1'b0;
      l2_counted_r     <= 1'b0;
      l2_first_r       <= 1'b0;
      l2_last_r        <= 1'b0;
      l3_first_r       <= 1'b0;
      l3_last_r        <= 1'b0;
      l4_last_r        <= 1'b0;
      dev_part_valid_r <= 1'b0;
      dev_word_valid_r <= 1'b0;
    end else begin
      measuring_r      <= measuring_nxt;
      none_counted_r   <= none_counted_nxt;
      one_left_r       <= one_left_nxt;
      level_fail_r     <= level_fail_nxt;
      remaining_r      <= remaining_nxt;
      l1_counted_r     <= counted;
      l1_first_r       <= first;
      l1_last_r        <= last;
      l2_counted_r     <= l1_counted_r & ~acting;
      l2_first_r       <= l1_first_r & ~acting;
      l2_last_r        <= l1_last_r & ~acting;
      l3_first_r       <= l2_first_r & ~acting;
      l3_last_r        <= l2_last_r & ~acting;
      l4_last_r        <= l3_last_r & ~acting;
      dev_part_valid_r <= ((l1_counted_r & ~l1_first_r) | replay) & ~acting;
      dev_word_valid_r <= dev_part_valid_r & ~acting;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acting) words_log_r <= words_log;
  end

  // Mean tree, groups of the corrected samples in the word's own stage
  logic signed [MEAN_PARTS-1:0][MEAN_PART_W-1:0] mean_part;
  logic signed [MEAN_PARTS-1:0][MEAN_PART_W-1:0] mean_part_r;
  logic signed [MEAN_PARTS-1:0][ WORD_SUM_W-1:0] word_partial;
  logic signed [WORD_SUM_W-1:0]                  word_sum;
  logic signed [WORD_SUM_W-1:0]                  word_sum_r;
  logic signed [MEAN_ACC_W-1:0]                  mean_acc_r;
  sample_t     [   SAMPLES-1:0]                  first_word_r;
  rep_t                                          first_mean_r;
  sample_t                                       threshold_r;
  logic signed [     REP_W+1:0]                  threshold;

  always_comb begin
    for (int part = 0; part < MEAN_PARTS; part++) begin
      mean_part[part] = '0;
      for (int i = 0; i < MEAN_GROUP; i++) begin
        mean_part[part] = mean_part[part] + MEAN_PART_W'($signed(corrected[part*MEAN_GROUP+i]));
      end
    end
  end

  // pairwise adder tree, summed in place
  always_comb begin
    for (int part = 0; part < MEAN_PARTS; part++) begin
      word_partial[part] = WORD_SUM_W'($signed(mean_part_r[part]));
    end
    for (int stride = 1; stride < MEAN_PARTS; stride = 2 * stride) begin
      for (int part = 0; part < MEAN_PARTS; part += 2 * stride) begin
        word_partial[part] = word_partial[part] + word_partial[part+stride];
      end
    end
    word_sum = word_partial[0];
  end

  // A sample lies at or above the first word's mean u when it is at least
  // ceil(u / 4).
  assign threshold = (REP_W + 2)'(word_sum >>> MEAN_SHIFT) + (REP_W + 2)'(3);

  always_ff @(posedge i_clk) begin
    mean_part_r <= mean_part;
    word_sum_r  <= word_sum;
    if (first) first_word_r <= corrected;
    if (l1_first_r) begin
      first_mean_r <= rep_t'(word_sum >>> MEAN_SHIFT);
      threshold_r  <= sample_t'(threshold >>> 2);
    end
    if (l2_counted_r) mean_acc_r <= (l2_first_r ? '0 : mean_acc_r) + MEAN_ACC_W'(word_sum_r);
  end

  // Deviation tree. The word's own samples are sample 1 to 255 of the
  // output register and, when mapped to the next phase, its last sample,
  // which the output register has moved out. With P of the N samples at or
  // above u, the sum of |4 s - u| is 4 times the sum of s signed by side,
  // less u (2 P - N). A sample below u is negated in ones' complement, and
  // N - P restores the missing ones, so no sample needs an adder of its own.
  sample_t     [   SAMPLES-1:0]                   dev_samples;
  logic signed [ DEV_PARTS-1:0][  DEV_PART_W-1:0] dev_part;
  logic signed [ DEV_PARTS-1:0][  DEV_PART_W-1:0] dev_part_r;
  logic        [ DEV_PARTS-1:0][ABOVE_PART_W-1:0] above_part;
  logic        [ DEV_PARTS-1:0][ABOVE_PART_W-1:0] above_part_r;
  logic signed [WIDE_DEV_W-1:0]                   signed_sum;
  logic        [   ABOVE_W-1:0]                   above_count;
  logic signed [   ABOVE_W+1:0]                   side_balance;
  // verilator lint_off UNUSEDSIGNAL
  // The deviation of a word is never negative and fits WORD_DEV_W bits.
  logic signed [WIDE_DEV_W-1:0]                   word_dev;
  // verilator lint_on UNUSEDSIGNAL
  logic        [WORD_DEV_W-1:0]                   word_dev_r;
  logic        [ DEV_ACC_W-1:0]                   dev_acc_r;

  always_comb begin
    dev_samples    = samples_r;
    dev_samples[0] = phase_r ? last_sample_r : samples_r[0];
    if (replay) dev_samples = first_word_r;
  end

  for (genvar part = 0; part < DEV_PARTS; part++) begin : g_dev_part
    sample_t [DEV_GROUP-1:0] sided;
    logic    [DEV_GROUP-1:0] above_mean;

    always_comb begin
      for (int i = 0; i < DEV_GROUP; i++) begin
        above_mean[i] = $signed(dev_samples[part*DEV_GROUP+i]) >= threshold_r;
        sided[i] = above_mean[i] ? dev_samples[part*DEV_GROUP+i] : ~dev_samples[part*DEV_GROUP+i];
      end
    end

    always_comb begin
      dev_part[part]   = '0;
      above_part[part] = '0;
      for (int i = 0; i < DEV_GROUP; i++) begin
        dev_part[part]   = dev_part[part] + DEV_PART_W'($signed(sided[i]));
        above_part[part] = above_part[part] + ABOVE_PART_W'(above_mean[i]);
      end
    end
  end

  always_comb begin
    signed_sum  = WIDE_DEV_W'(SAMPLES);
    above_count = '0;
    for (int part = 0; part < DEV_PARTS; part++) begin
      signed_sum  = signed_sum + WIDE_DEV_W'($signed(dev_part_r[part]));
      above_count = above_count + ABOVE_W'(above_part_r[part]);
    end
    signed_sum   = signed_sum - WIDE_DEV_W'(above_count);
    side_balance = $signed({1'b0, above_count, 1'b0}) - (ABOVE_W + 2)'(SAMPLES);
    word_dev     = (signed_sum <<< 2) - WIDE_DEV_W'(first_mean_r) * WIDE_DEV_W'(side_balance);
  end

  always_ff @(posedge i_clk) begin
    dev_part_r   <= dev_part;
    above_part_r <= above_part;
    word_dev_r   <= WORD_DEV_W'(word_dev);
    if (l3_first_r) dev_acc_r <= '0;
    else if (dev_word_valid_r) dev_acc_r <= dev_acc_r + DEV_ACC_W'(word_dev_r);
  end

  // Result, with the first word's deviation added as it leaves the tree
  logic          [ DEV_ACC_W-1:0] dev_total;
  // verilator lint_off UNUSEDSIGNAL
  // The mean of the words fits a table entry, so the bits above are sign.
  logic signed   [MEAN_ACC_W-1:0] mean_scaled;
  // verilator lint_on UNUSEDSIGNAL
  logic          [ DEV_ACC_W-1:0] dev_scaled;
  level_result_t                  level_r;

  assign dev_total   = dev_acc_r + DEV_ACC_W'(word_dev_r);
  assign mean_scaled = mean_acc_r >>> (MEAN_SHIFT + int'(words_log_r));
  assign dev_scaled  = dev_total >> (DEV_SHIFT + int'(words_log_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r.valid <= 1'b0;
    end else begin
      level_r.valid <= l4_last_r & ~acting;
    end
  end

  always_ff @(posedge i_clk) begin
    if (l4_last_r) begin
      level_r.level.mean <= rep_t'(mean_scaled);
      level_r.level.dev  <= dev_t'(dev_scaled);
    end
  end

  assign o_level      = level_r;
  assign o_level_fail = level_fail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The proof front end takes no implication or delay, so these run in the
  // simulators only.
`ifndef FORMAL

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  // a flush marks a cycle in which no word was accepted
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (in_reset) !(o_valid && o_flush));

  a_events_known :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (o_events & ~(irq_t'(1) << IRQ_LOS | irq_t'(1) << IRQ_STUCK)) == '0);

  a_event_with_word :
  assert property (@(posedge i_clk) disable iff (in_reset) o_events != '0 |-> o_valid);

  // sample 0 may carry the last sample of the word before
  a_zeroed_word :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && (o_flags.los || o_flags.stuck) |-> o_samples[SAMPLES-1:1] == '0);

  a_no_holdoff_on_los :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid && o_flags.los |-> !o_flags.holdoff);

  a_clip_count_range :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid |-> o_clip_count <= CLIP_COUNT_W'(SAMPLES));

  a_accept_to_output :
  assert property (@(posedge i_clk) disable iff (in_reset) accept |-> ##INGRESS_LAT o_valid);

  // the flag and the burst mode travel with their word
  a_flag_with_word :
  assert property (@(posedge i_clk) disable iff (in_reset)
      accept |-> ##INGRESS_LAT o_flags.flagged == $past(
      i_adc_burst, INGRESS_LAT
  ) && o_flags.burst_mode == $past(
      i_cfg.burst_enable, INGRESS_LAT
  ));

  a_holdoff_ends_at_flag :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid && burst_flag(
      o_flags
  ) |-> !o_flags.holdoff);

  // a flagged word starts a new railed run
  a_run_restarts_at_flag :
  assert property (@(posedge i_clk) disable iff (in_reset) acting |-> run_nxt <= RUN_W'(1));

  a_level_one_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) o_level.valid |=> !o_level.valid);

  a_level_words_legal :
  assert property (@(posedge i_clk) disable iff (in_reset) acting |-> $onehot(
      raw_level_words_r
  ) && raw_level_words_r >= LEVEL_WORDS_W'(LEVEL_WORDS_MIN) &&
      raw_level_words_r <= LEVEL_WORDS_W'(LEVEL_WORDS_MAX));

  // The acting flag leaves from a register. It equals the form the word's
  // fields give one stage later, with ENABLE taken in the accept cycle.
  a_acting_registered :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) |-> o_flag == $past(
      acting
  ));

  a_acting_fields :
  assert property (@(posedge i_clk) disable iff (in_reset) o_flag == (o_valid && burst_flag(
      o_flags
  )));

  a_acting_at_accept :
  assert property (@(posedge i_clk) disable iff (in_reset) accept |-> ##INGRESS_LAT o_flag == $past(
      i_adc_burst && i_cfg.burst_enable, INGRESS_LAT
  ));

  a_flagged_not_measured :
  assert property (@(posedge i_clk) disable iff (in_reset) acting |-> !counted && !ending);

  // The measured words are the LEVEL_WORDS words accepted after an acting
  // flag, counted here from the output flags. A LOS, stuck or burst-mode-off
  // word among them ends the measurement.
  logic [LEVEL_WORDS_W-1:0] check_count_r;
  logic [LEVEL_WORDS_W-1:0] check_words_r;
  logic                     check_open_r;
  logic                     check_measured;
  logic                     check_counted;
  logic                     check_end;
  logic                     check_last;
  logic                     out_acting;
  logic [LEVEL_WORDS_W-1:0] out_words_r;

  assign out_acting     = o_valid && burst_flag(o_flags);
  assign check_measured = o_valid && !out_acting && check_open_r;
  assign check_counted  = check_measured && o_flags.burst_mode && !o_flags.los && !o_flags.stuck;
  assign check_end      = check_measured && !check_counted;
  assign check_last     = check_counted && check_count_r + 1'b1 == check_words_r;

  always_ff @(posedge i_clk) out_words_r <= raw_level_words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_open_r  <= 1'b0;
      check_count_r <= '0;
      check_words_r <= '0;
    end else if (out_acting) begin
      check_open_r  <= 1'b1;
      check_count_r <= '0;
      check_words_r <= out_words_r;
    end else if (check_counted) begin
      check_open_r  <= !check_last;
      check_count_r <= check_count_r + 1'b1;
    end else if (check_end) begin
      check_open_r <= 1'b0;
    end
  end

  a_measured_words :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) && o_valid |-> $past(
      counted
  ) == check_counted && $past(
      ending
  ) == check_end);

  a_level_after_words :
  assert property (@(posedge i_clk) disable iff (in_reset) o_level.valid |-> $past(
      check_last, LEVEL_LAT - INGRESS_LAT
  ));

  a_level_dropped_by_flag :
  assert property (@(posedge i_clk) disable iff (in_reset)
      check_last ##1 !out_acting [* LEVEL_LAT - INGRESS_LAT] |-> o_level.valid);

  // LEVEL_FAIL changes with the output of the word that ends a measurement or
  // of a flagged word, so it reads as STATUS.LOS does from c + 2.
  a_level_fail_set :
  assert property (@(posedge i_clk) disable iff (in_reset) check_end |-> o_level_fail);

  a_level_fail_cleared :
  assert property (@(posedge i_clk) disable iff (in_reset) out_acting |-> !o_level_fail);

  a_level_fail_rise :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) && o_level_fail && !$past(
      o_level_fail
  ) |-> check_end);

  a_level_fail_fall :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) && !o_level_fail && $past(
      o_level_fail
  ) |-> out_acting);

  // Each term |4 s - u| is at most 4 times the code span, so the mean
  // deviation fits a reference without a limit.
  localparam int DEV_MAX = 4 * (2 ** SAMPLE_W - 1);

  a_level_dev_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      l4_last_r |-> dev_scaled <= DEV_ACC_W'(DEV_MAX));

  a_level_mean_range :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_level.valid |-> int'(o_level.level.mean) >= -256 && int'(o_level.level.mean) <= 252);

`endif

endmodule
