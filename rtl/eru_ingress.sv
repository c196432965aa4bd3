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
    output logic          [    CLIP_COUNT_W-1:0] o_clip_count,
    output logic                                 o_flush,
    output logic                                 o_los,
    output logic                                 o_stuck,
    output level_result_t                        o_level,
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
  // Clip thresholds
  // ===========================================================================

  // The clip decision is made on the centered code in the capture stage, so
  // the second stage is left with the clip count alone. With offset o and
  // clip level c, the sum exceeds +c when the polarized sample exceeds c - o,
  // and it falls below -c when the polarized sample is below -c - o. Inverted
  // polarity swaps and negates the two bounds, except for code 0, whose
  // polarized value is the saturated +63 and which gets its own flags.
  logic signed [LIMIT_W-1:0] clip_level;
  logic signed [LIMIT_W-1:0] offset;
  logic signed [LIMIT_W-1:0] above_bound;
  logic signed [LIMIT_W-1:0] below_bound;
  logic signed [LIMIT_W-1:0] upper_bound;
  logic signed [LIMIT_W-1:0] lower_bound;
  logic                      rail_above;
  logic                      rail_below;

  assign clip_level  = LIMIT_W'($signed({1'b0, i_cfg.clip}));
  assign offset      = LIMIT_W'(i_cfg.offset);
  assign above_bound = clip_level - offset;
  assign below_bound = -clip_level - offset;
  assign upper_bound = i_cfg.polarity ? -below_bound : above_bound;
  assign lower_bound = i_cfg.polarity ? -above_bound : below_bound;
  assign rail_above  = LIMIT_W'(SAMPLE_MAX) > above_bound;
  assign rail_below  = LIMIT_W'(SAMPLE_MAX) < below_bound;

  logic [SAMPLES-1:0] above;
  logic [SAMPLES-1:0] below;

  for (genvar i = 0; i < SAMPLES; i++) begin : g_clip
    logic        [SAMPLE_W-1:0] code;
    logic signed [ LIMIT_W-1:0] centered;
    logic                       upper;
    logic                       lower;

    assign code     = i_adc_data[i*SAMPLE_W+:SAMPLE_W];
    assign centered = LIMIT_W'($signed({~code[SAMPLE_W-1], code[SAMPLE_W-2:0]}));
    assign upper    = centered > upper_bound;
    assign lower    = centered < lower_bound;

    always_comb begin
      above[i] = i_cfg.polarity ? lower : upper;
      below[i] = i_cfg.polarity ? upper : lower;
      if (i_cfg.polarity && code == '0) begin
        above[i] = rail_above;
        below[i] = rail_below;
      end
    end
  end

  // ===========================================================================
  // Capture
  // ===========================================================================

  logic                           accept;
  logic                           enable_r;
  logic                           started_r;

  logic                           raw_valid_r;
  logic                           raw_flush_r;
  logic                           raw_los_r;
  logic                           raw_start_r;
  logic                           raw_flagged_r;
  logic                           raw_burst_mode_r;
  logic    [SAMPLES*SAMPLE_W-1:0] raw_codes_r;
  logic    [         SAMPLES-1:0] raw_above_r;
  logic    [         SAMPLES-1:0] raw_below_r;
  logic                           raw_polarity_r;
  logic                           raw_phase_r;
  sample_t                        raw_offset_r;
  logic    [          CLIP_W-1:0] raw_clip_r;
  logic                           raw_full_clip_r;
  logic    [           RUN_W-1:0] raw_stuck_words_r;
  logic    [       HOLDOFF_W-1:0] raw_holdoff_r;

  assign accept = i_adc_valid & i_cfg.enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      started_r   <= 1'b0;
      raw_valid_r <= 1'b0;
      raw_flush_r <= 1'b0;
      raw_los_r   <= 1'b0;
      raw_start_r <= 1'b0;
      raw_flagged_r <= 1'b0;
      raw_burst_mode_r <= 1'b0;
    end else begin
      enable_r    <= i_cfg.enable;
      started_r   <= i_cfg.enable & (started_r | i_adc_valid);
      raw_valid_r <= accept;
      raw_flush_r <= enable_r & ~i_cfg.enable;
      raw_los_r   <= i_adc_los;
      raw_start_r <= ~started_r;
      raw_flagged_r <= i_adc_burst;
      raw_burst_mode_r <= i_cfg.burst_enable;
    end
  end

  // Settings are sampled with the word, so a write in the accept cycle is
  // seen only by the next word.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      raw_codes_r       <= i_adc_data;
      raw_above_r       <= above;
      raw_below_r       <= below;
      raw_polarity_r    <= i_cfg.polarity;
      raw_phase_r       <= i_cfg.phase;
      raw_offset_r      <= i_cfg.offset;
      raw_clip_r        <= i_cfg.clip;
      raw_full_clip_r   <= i_cfg.clip == '1;
      raw_stuck_words_r <= i_cfg.stuck_words;
      raw_holdoff_r     <= i_cfg.los_holdoff;
    end
  end

  // ===========================================================================
  // Sample correction
  // ===========================================================================

  sample_t [SAMPLES-1:0] corrected;
  logic    [SAMPLES-1:0] clipped;

  // A sum above +63 at full clip level only saturates and is not a clip.
  assign clipped = (raw_above_r & {SAMPLES{~raw_full_clip_r}}) | raw_below_r;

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
      if (raw_above_r[i]) begin
        corrected[i] = level[SAMPLE_W-1:0];
      end else if (raw_below_r[i]) begin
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
  logic                 railed;
  logic                 stuck;
  logic                 holdoff;
  logic                 zero_word;

  // railed and stuck
  assign railed = (raw_codes_r == '0) | (raw_codes_r == '1);

  always_comb begin
    run_nxt = '0;
    if (railed) begin
      run_nxt = (run_r == '1) ? run_r : run_r + 1'b1;
    end
  end

  assign stuck = (raw_stuck_words_r != '0) & (run_nxt >= raw_stuck_words_r);

  // LOS holdoff, counted in words since the last LOS-flagged word
  always_comb begin
    holdoff       = 1'b0;
    since_los_nxt = '0;
    if (!raw_los_r) begin
      holdoff       = since_los_r < raw_holdoff_r;
      since_los_nxt = (since_los_r == '1) ? since_los_r : since_los_r + 1'b1;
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
  logic                           los_r;
  logic                           stuck_r;
  irq_t                           events_r;
  sample_t     [     SAMPLES-1:0] samples_r;
  logic        [CLIP_COUNT_W-1:0] clip_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      flush_r     <= 1'b0;
      flags_r     <= '0;
      los_r       <= 1'b0;
      stuck_r     <= 1'b0;
      events_r    <= '0;
      run_r       <= '0;
      since_los_r <= '1;
    end else begin
      valid_r  <= raw_valid_r;
      flush_r  <= raw_flush_r;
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
      clip_count_r  <= clip_count;
      last_sample_r <= zeroed[SAMPLES-1];
    end
  end

  assign o_valid      = valid_r;
  assign o_samples    = samples_r;
  assign o_flags      = flags_r;
  assign o_clip_count = clip_count_r;
  assign o_flush      = flush_r;
  assign o_los        = los_r;
  assign o_stuck      = stuck_r;
  assign o_events     = events_r;
  assign o_level      = '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The proof front end takes no implication or delay, so these run in the
  // simulators only.
`ifndef FORMAL

  // a flush marks a cycle in which no word was accepted
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && o_flush));

  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_events & ~(irq_t'(1) << IRQ_LOS | irq_t'(1) << IRQ_STUCK)) == '0);

  a_event_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_events != '0 |-> o_valid);

  // sample 0 may carry the last sample of the word before
  a_zeroed_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_flags.los || o_flags.stuck) |-> o_samples[SAMPLES-1:1] == '0);

  a_no_holdoff_on_los :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_flags.los |-> !o_flags.holdoff);

  a_clip_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_clip_count <= CLIP_COUNT_W'(SAMPLES));

  a_accept_to_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##INGRESS_LAT o_valid);

`endif

endmodule
