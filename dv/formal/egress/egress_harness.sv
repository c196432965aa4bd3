// =============================================================================
// egress_harness.sv : proof harness following one word to the output
// =============================================================================

module egress_harness
  import eru_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_valid,
    input sample_t      [SAMPLES-1:0]             i_samples,
    input word_flags_t                            i_flags,
    input logic                                   i_flush,
    input table_info_t                            i_table_info,
    input logic                                   i_acquired,
    input logic         [ BLOCKS-1:0][STATES-1:0] i_metric_lsb,
    input profile_tag_t                           i_burst_profile,
    input logic                                   i_pick
);

  localparam int RELEASE_LAT = 1 + BMU_LAT + TRELLIS_LAT + MERGE_LAT + EGRESS_LAT;
  localparam int WAIT_W = 8;

  // ===========================================================================
  // Reset and the ingress's promise
  // ===========================================================================

  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  // The ingress never flushes in a cycle that carries a word
  always_comb assume (!(i_valid && i_flush));

  // ===========================================================================
  // Window, tag path and egress as shipped
  // ===========================================================================

  symbol_samples_t [       BLOCKS-1:0][BLOCK_SPAN-1:0] blocks;
  word_tag_t                                           window_tag;
  word_tag_t       [      BMU_LAT-1:0]                 bmu_tag_r;
  word_tag_t                                           trellis_tag;
  word_tag_t                                           merge_tag;
  pm_t             [       STATES-1:0]                 metrics;
  surv_t           [       STATES-1:0]                 survivors;
  logic            [BLOCK_SYMBOLS-1:0]                 bits;
  logic                                                dec_valid;
  logic                                                dec_squelch;
  logic                                                dec_burst;
  epoch_t                                              dec_epoch;
  logic            [      SYMBOLS-1:0]                 dec_data;
  tap_t                                                tap;

  eru_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_valid        (i_valid),
      .i_samples      (i_samples),
      .i_flags        (i_flags),
      .i_flush        (i_flush),
      .i_table_info   (i_table_info),
      .i_acquired     (i_acquired),
      .i_burst_profile(i_burst_profile),
      .o_blocks       (blocks),
      .o_tag          (window_tag)
  );

  // The branch-metric unit's tag path is a plain delay line, checked there
  always_ff @(posedge i_clk) begin
    if (!rst_n_r) bmu_tag_r <= '0;
    else bmu_tag_r <= {bmu_tag_r[BMU_LAT-2:0], window_tag};
  end

  eru_trellis #(
      .FORWARD(1'b1)
  ) u_trellis (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n_r),
      .i_test_en  (1'b0),
      .i_bm       ('0),
      .i_step_tags('0),
      .i_tag      (bmu_tag_r[BMU_LAT-1]),
      .o_metrics  (metrics),
      .o_survivors(survivors),
      .o_tag      (trellis_tag)
  );

  // Survivors and metrics do not reach valid or the tag, so the merge takes
  // free metrics in place of the trellis outputs
  pm_t [STATES-1:0] merge_metrics;

  always_comb begin
    for (int s = 0; s < STATES; s++) merge_metrics[s] = pm_t'(i_metric_lsb[0][s]);
  end

  eru_merge u_merge (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_fwd_metrics  (merge_metrics),
      .i_fwd_survivors('0),
      .i_bwd_metrics  (merge_metrics),
      .i_bwd_survivors('0),
      .i_tag          (trellis_tag),
      .o_bits         (bits),
      .o_tag          (merge_tag)
  );

  eru_egress u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_bits       ({BLOCKS{bits}}),
      .i_tag        (merge_tag),
      .o_dec_valid  (dec_valid),
      .o_dec_squelch(dec_squelch),
      .o_dec_burst  (dec_burst),
      .o_dec_epoch  (dec_epoch),
      .o_dec_data   (dec_data),
      .o_tap        (tap)
  );

  // ===========================================================================
  // Tag stages by cycles since release
  // ===========================================================================

  // Stage k holds the word released k cycles ago. The last stage is the
  // output itself.
  localparam int LAST = RELEASE_LAT;

  logic      [LAST:1] stage_valid;
  word_tag_t [LAST:1] stage_tag;

  always_comb begin
    stage_valid[1] = u_window.release_valid_r;
    stage_tag[1]   = window_tag;
    for (int k = 0; k < BMU_LAT; k++) begin
      stage_valid[2+k] = bmu_tag_r[k].valid;
      stage_tag[2+k]   = bmu_tag_r[k];
    end
    for (int k = 0; k < TRELLIS_LAT; k++) begin
      stage_valid[2+BMU_LAT+k] = u_trellis.tag_r[k].valid;
      stage_tag[2+BMU_LAT+k]   = u_trellis.tag_r[k];
    end
    for (int k = 0; k < MERGE_LAT; k++) begin
      stage_valid[2+BMU_LAT+TRELLIS_LAT+k] = u_merge.tag_r[k].valid;
      stage_tag[2+BMU_LAT+TRELLIS_LAT+k]   = u_merge.tag_r[k];
    end
    stage_valid[LAST-1]     = u_egress.word_valid_r;
    stage_tag[LAST-1]       = u_egress.word_tag_r;
    stage_tag[LAST-1].valid = u_egress.word_valid_r;
    stage_valid[LAST]       = dec_valid;
    stage_tag[LAST]         = tap.tag;
  end

  // ===========================================================================
  // Accepted count and the followed word
  // ===========================================================================

  // The followed word is the one accepted in the first cycle i_pick is high.
  // Its sequence number is the count of words released before it.
  typedef enum logic [1:0] {
    IDLE,
    HELD,
    RELEASED,
    LEFT
  } phase_t;

  seq_t                   accepted_r;
  phase_t                 phase_r;
  seq_t                   pick_r;
  logic                   flag_r;
  logic      [WAIT_W-1:0] wait_r;
  word_tag_t              tag_r;
  logic                   release_picked;

  assign release_picked = phase_r == HELD && u_window.release_word;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      accepted_r <= '0;
      phase_r    <= IDLE;
      wait_r     <= '0;
    end else begin
      if (i_valid) accepted_r <= accepted_r + 1'b1;
      if (wait_r != '1) wait_r <= wait_r + 1'b1;
      case (phase_r)
        IDLE:
        if (i_valid && i_pick) begin
          phase_r <= HELD;
          pick_r  <= accepted_r;
          flag_r  <= i_flags.flagged;
          wait_r  <= WAIT_W'(1);
        end
        HELD:
        if (u_window.release_word) begin
          phase_r <= RELEASED;
          tag_r   <= u_window.tag_nxt;
          wait_r  <= WAIT_W'(1);
        end
        RELEASED: if (wait_r == WAIT_W'(LAST)) phase_r <= LEFT;
        default:  ;
      endcase
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The word in stage k was released after as many words as there are
  // words in stages 1 to k, so every stage holds a word of its own.
  seq_t [LAST:1] distance;
  seq_t [LAST:0] released;
  seq_t          picked_distance;
  logic          stages_ordered;

  always_comb begin
    picked_distance = u_window.seq_r - pick_r;
    stages_ordered  = 1'b1;
    released[0]     = '0;
    for (int k = 1; k <= LAST; k++) begin
      released[k] = released[k-1] + seq_t'(stage_valid[k]);
      distance[k] = u_window.seq_r - stage_tag[k].seq;
      if (stage_valid[k] && distance[k] != released[k]) stages_ordered = 1'b0;
    end
  end

  always_comb begin
    if (rst_n_r) begin
      // Every accepted word is held or released, and released once
      a_accounted : assert (accepted_r == u_window.seq_r + seq_t'(u_window.held_r));
      a_hold_bound : assert (!u_window.held_r || u_window.age_r <= HOLD_MAX);
      a_in_order : assert (stages_ordered);

      // The followed word is held until the hold limit at most, with the
      // burst flag it was accepted with
      a_held :
      assert (phase_r != HELD || (u_window.held_r && u_window.seq_r == pick_r &&
          wait_r == WAIT_W'(u_window.age_r) + 1'b1 && u_window.word_flags_r.flagged == flag_r));

      // Once released, it is in the stage of its age with its own tag, in no
      // other stage, and it leaves once with that tag and its own burst flag.
      a_released :
      assert (phase_r != RELEASED || (wait_r >= 1 && wait_r <= WAIT_W'(LAST) &&
          stage_valid[wait_r] && stage_tag[wait_r] == tag_r &&
          picked_distance == released[wait_r] && tag_r.flagged == flag_r));
      a_own_tag :
      assert (!(phase_r == RELEASED && wait_r == WAIT_W'(LAST)) ||
          (dec_epoch == tag_r.epoch && dec_squelch == |tag_r.squelch && dec_burst == flag_r));

      // No burst flag leaves without a word
      a_burst_alone : assert (dec_valid || !dec_burst);
    end
  end

  // Non-vacuity: a followed word leaves after a flush, one after the hold
  // limit, a flagged word leaves with a profile other than that of the word
  // before it and not squelched for it, as at a burst switch, and a flagged
  // word leaves squelched for its profile, as in a late burst.
  logic         flushed_r;
  logic         limited_r;
  logic         switched_r;
  logic         released_any_r;
  profile_tag_t last_profile_r;
  profile_tag_t last_profile;
  logic         leaving;

  assign last_profile = window_tag.valid ? window_tag.profile : last_profile_r;
  // The harness registers are free in the reset cycle, so no cover counts there.
  assign leaving = rst_n_r && phase_r == RELEASED && wait_r == WAIT_W'(LAST);

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      released_any_r <= 1'b0;
    end else if (window_tag.valid) begin
      released_any_r <= 1'b1;
      last_profile_r <= window_tag.profile;
    end
    if (release_picked) begin
      flushed_r <= u_window.release_flush;
      limited_r <= u_window.release_limit;
      switched_r <= (released_any_r || window_tag.valid) && u_window.tag_nxt.profile.valid
          && u_window.tag_nxt.profile != last_profile;
    end
  end

  always_comb begin
    c_flushed : cover (leaving && flushed_r);
    c_limited : cover (leaving && limited_r);
    c_switch :
    cover (leaving && switched_r && dec_burst && tag_r.burst_mode && !tag_r.squelch.profile);
    c_flag_squelched : cover (leaving && flag_r && tag_r.squelch.profile);
  end

endmodule
