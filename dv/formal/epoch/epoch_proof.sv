// =============================================================================
// epoch_proof.sv : one table epoch per word, proof harness
// =============================================================================

module epoch_proof
  import eru_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    // window
    input logic                       i_valid,
    input sample_t      [SAMPLES-1:0] i_samples,
    input word_flags_t                i_flags,
    input logic                       i_flush,
    // sequencer requests and shadow writers
    input cfg_t                       i_cfg,
    input host_req_t                  i_host_req,
    input table_write_t               i_host_write,
    input logic                       i_load_request,
    input table_write_t               i_train_write,
    input logic                       i_track_request,
    input table_write_t               i_track_write,
    // picks the followed word
    input logic                       i_pick
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  symbol_samples_t [ BLOCKS-1:0][   BLOCK_SPAN-1:0]                          block_samples;
  word_tag_t                                                                 window_tag;
  table_t          [        1:0]                                             banks;
  table_info_t                                                               table_info;
  table_write_t                                                              table_write;
  table_ctrl_t                                                               table_ctrl;
  bm4_t            [ BLOCKS-1:0][   DIRECTIONS-1:0][ STEPS-1:0][WINDOWS-1:0] branch_metrics;
  step_tag_t       [  STEPS-1:0]                                             step_tags;
  word_tag_t                                                                 bmu_tag;
  pm_t             [ BLOCKS-1:0][   DIRECTIONS-1:0][STATES-1:0]              final_metrics;
  surv_t           [ BLOCKS-1:0][   DIRECTIONS-1:0][STATES-1:0]              survivors;
  word_tag_t       [ BLOCKS-1:0][   DIRECTIONS-1:0]                          trellis_tags;
  logic            [ BLOCKS-1:0][BLOCK_SYMBOLS-1:0]                          block_bits;
  word_tag_t       [ BLOCKS-1:0]                                             merge_tags;
  logic                                                                      dec_valid;
  logic                                                                      dec_squelch;
  epoch_t                                                                    dec_epoch;
  logic            [SYMBOLS-1:0]                                             dec_data;
  tap_t                                                                      tap;
  reconf_status_t                                                            reconf_status;
  logic                                                                      host_write_ready;
  logic                                                                      load_grant;
  logic                                                                      track_applied;
  logic                                                                      serve;
  irq_t                                                                      reconf_events;

  eru_window u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_samples   (i_samples),
      .i_flags     (i_flags),
      .i_flush     (i_flush),
      .i_table_info(table_info),
      .i_acquired  (reconf_status.acquired),
      .o_blocks    (block_samples),
      .o_tag       (window_tag)
  );

  eru_bmu u_bmu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (1'b0),
      .i_blocks     (block_samples),
      .i_tag        (window_tag),
      .i_table_write(table_write),
      .i_table_ctrl (table_ctrl),
      .o_banks      (banks),
      .o_table_info (table_info),
      .o_bm         (branch_metrics),
      .o_step_tags  (step_tags),
      .o_tag        (bmu_tag)
  );

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
      eru_trellis #(
          .FORWARD(direction == 0)
      ) u_trellis (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_test_en  (1'b0),
          .i_bm       (branch_metrics[block][direction]),
          .i_step_tags(step_tags),
          .i_tag      (bmu_tag),
          .o_metrics  (final_metrics[block][direction]),
          .o_survivors(survivors[block][direction]),
          .o_tag      (trellis_tags[block][direction])
      );
    end

    eru_merge u_merge (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_fwd_metrics  (final_metrics[block][0]),
        .i_fwd_survivors(survivors[block][0]),
        .i_bwd_metrics  (final_metrics[block][1]),
        .i_bwd_survivors(survivors[block][1]),
        .i_tag          (trellis_tags[block][0]),
        .o_bits         (block_bits[block]),
        .o_tag          (merge_tags[block])
    );
  end

  eru_egress u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bits       (block_bits),
      .i_tag        (merge_tags[0]),
      .o_dec_valid  (dec_valid),
      .o_dec_squelch(dec_squelch),
      .o_dec_epoch  (dec_epoch),
      .o_dec_data   (dec_data),
      .o_tap        (tap)
  );

  eru_reconf u_reconf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_host_req        (i_host_req),
      .i_host_write      (i_host_write),
      .o_host_write_ready(host_write_ready),
      .i_load_request    (i_load_request),
      .o_load_grant      (load_grant),
      .i_train_write     (i_train_write),
      .i_track_request   (i_track_request),
      .i_track_write     (i_track_write),
      .o_track_applied   (track_applied),
      .i_banks           (banks),
      .i_table_info      (table_info),
      .o_table_write     (table_write),
      .o_table_ctrl      (table_ctrl),
      .o_status          (reconf_status),
      .o_serve           (serve),
      .o_events          (reconf_events)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // Reset first. The register file accepts only L_MIN to L_MAX in L_NEXT.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (i_cfg.next_l >= l_t'(L_MIN) && i_cfg.next_l <= l_t'(L_MAX));
  end

  // ===========================================================================
  // Bank writes
  // ===========================================================================

  // Every change of a bank's entries, epoch or L, taken from the table's own
  // enables. A swap rewrites the epoch and L of the bank that was the shadow.
  logic [1:0] bank_written;
  logic [1:0] bank_written_r;

  assign bank_written[0] = u_bmu.u_table.g_bank[0].write_in || u_bmu.u_table.g_bank[0].copy_in
      || (table_ctrl.swap && u_bmu.u_table.shadow == 1'b0);
  assign bank_written[1] = u_bmu.u_table.g_bank[1].write_in || u_bmu.u_table.g_bank[1].copy_in
      || (table_ctrl.swap && u_bmu.u_table.shadow == 1'b1);

  always_ff @(posedge i_clk) bank_written_r <= bank_written;

  // ===========================================================================
  // Followed word
  // ===========================================================================

  localparam int LAST_READ = 2 * (STEPS - 1);
  localparam int TRELLIS_OUT = BMU_LAT + TRELLIS_LAT;
  localparam int MERGE_OUT = TRELLIS_OUT + MERGE_LAT;
  localparam int AGE_W = $clog2(RELEASE_TO_OUT + 2);

  table_info_t             info_r;
  logic                    following_r;
  logic                    followed_r;
  logic        [AGE_W-1:0] age_r;
  word_tag_t               word_r;
  logic                    start;
  logic                    active;
  logic        [AGE_W-1:0] age;
  word_tag_t               word;
  logic                    reading;

  // The pick cycle is age 0, the word's release into the branch metrics.
  assign start   = window_tag.valid && i_pick && !followed_r;
  assign active  = start || following_r;
  assign age     = start ? '0 : age_r;
  assign word    = start ? window_tag : word_r;
  assign reading = active && age <= AGE_W'(LAST_READ);

  always_ff @(posedge i_clk) begin
    info_r <= table_info;
    if (!i_rst_n) begin
      following_r <= 1'b0;
      followed_r  <= 1'b0;
      age_r       <= '0;
    end else if (start) begin
      following_r <= 1'b1;
      followed_r  <= 1'b1;
      age_r       <= AGE_W'(1);
      word_r      <= window_tag;
    end else if (following_r) begin
      age_r <= age_r + 1'b1;
      if (age_r == AGE_W'(RELEASE_TO_OUT)) following_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The word carries the active bank, epoch and L of the cycle before its
  // release, and that bank took no write in that cycle.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r && start) begin
      a_stamp_bank : assert (window_tag.bank == info_r.bank);
      a_stamp_epoch : assert (window_tag.epoch == info_r.active_epoch);
      a_stamp_l : assert (window_tag.l == info_r.active_l);
      a_stamp_unwritten : assert (!bank_written_r[window_tag.bank]);
    end
  end

  // No write reaches the word's bank from its release to its last step read.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && reading) begin
      a_bank_unwritten : assert (!bank_written[word.bank]);
    end
  end

  // Step j loads the word's bank at age 2j and shows the bank and epoch it
  // read three cycles later.
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    always_ff @(posedge i_clk) begin
      if (i_rst_n && active && age == AGE_W'(2 * step)) begin
        a_step_load :
        assert (u_bmu.g_step[step].u_step.i_valid
            && u_bmu.g_step[step].u_step.i_bank == word.bank
            && u_bmu.g_step[step].u_step.i_l == word.l);
      end
      if (i_rst_n && following_r && age_r == AGE_W'(2 * step + BMU_LAT)) begin
        a_step_tag :
        assert (step_tags[step].valid && step_tags[step].bank == word_r.bank
            && step_tags[step].epoch == word_r.epoch && step_tags[step].l == word_r.l);
      end
    end
  end

  // The bank, epoch and L pass the trellises, merge and egress unchanged.
  function automatic logic same_table(word_tag_t tag, word_tag_t word);
    return tag.valid && tag.bank == word.bank && tag.epoch == word.epoch && tag.l == word.l;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_rst_n && following_r) begin
      if (age_r == AGE_W'(BMU_LAT)) begin
        a_bmu_tag : assert (same_table(bmu_tag, word_r));
      end
      if (age_r == AGE_W'(TRELLIS_OUT)) begin
        a_forward_tag : assert (same_table(trellis_tags[0][0], word_r));
        a_backward_tag : assert (same_table(trellis_tags[0][1], word_r));
      end
      if (age_r == AGE_W'(MERGE_OUT)) begin
        a_merge_tag : assert (same_table(merge_tags[0], word_r));
      end
      if (age_r == AGE_W'(RELEASE_TO_OUT)) begin
        a_output_epoch : assert (dec_valid && dec_epoch == word_r.epoch);
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // These place the followed word in every tag register it passes and tie a
  // recent swap to the sequencer's drain count, so that induction closes in
  // a few steps. They are proved with the rest and assumed by nothing.
  localparam logic [1:0] PHASE_DRAIN = 2'd2;

  function automatic logic same_step(step_tag_t tag, word_tag_t word);
    return tag.valid && tag.bank == word.bank && tag.epoch == word.epoch && tag.l == word.l;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      h_age :
      assert (!following_r || (followed_r && age_r != '0 && age_r <= AGE_W'(RELEASE_TO_OUT)));
      if (reading) begin
        h_bank_epoch :
        assert (u_bmu.u_table.epoch_r[word.bank] == word.epoch
                               && u_bmu.u_table.l_r[word.bank] == word.l);
        if (word.bank != table_info.bank) begin
          h_recent_swap :
          assert (u_reconf.phase_r == PHASE_DRAIN && u_reconf.count_r != '0
                                  && 32'(u_reconf.count_r) <= 32'(age) + 1);
        end
      end
      if (following_r && age_r <= AGE_W'(LAST_READ)) begin
        h_bank_delay :
        assert (u_bmu.valid_delay[age_r] && u_bmu.bank_delay[age_r] == word_r.bank
                               && u_bmu.l_delay[age_r] == word_r.l);
      end
      if (following_r && age_r == AGE_W'(BMU_LAT + TRELLIS_LAT + MERGE_LAT + 1)) begin
        h_egress_word : assert (u_egress.word_valid_r && u_egress.word_tag_r.epoch == word_r.epoch);
      end
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step_helper
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r && following_r) begin
        if (age_r == AGE_W'(2 * step + 1)) begin
          h_metric_tag : assert (same_step(u_bmu.g_step[step].u_step.metric_tag_r, word_r));
        end
        if (age_r == AGE_W'(2 * step + 2)) begin
          h_pair_tag : assert (same_step(u_bmu.g_step[step].u_step.pair_tag_r, word_r));
        end
      end
    end
  end

  for (genvar stage = 0; stage < BMU_LAT; stage++) begin : g_bmu_helper
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r && following_r && age_r == AGE_W'(stage + 1)) begin
        h_bmu_tag : assert (same_table(u_bmu.word_tag_r[stage], word_r));
      end
    end
  end

  for (genvar stage = 0; stage < TRELLIS_LAT; stage++) begin : g_trellis_helper
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r && following_r && age_r == AGE_W'(BMU_LAT + stage + 1)) begin
        h_forward_tag :
        assert (same_table(g_block[0].g_direction[0].u_trellis.tag_r[stage], word_r));
        h_backward_tag :
        assert (same_table(g_block[0].g_direction[1].u_trellis.tag_r[stage], word_r));
      end
    end
  end

  for (genvar stage = 0; stage < MERGE_LAT; stage++) begin : g_merge_helper
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r && following_r && age_r == AGE_W'(TRELLIS_OUT + stage + 1)) begin
        h_merge_tag : assert (same_table(g_block[0].u_merge.tag_r[stage], word_r));
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The followed word leaves after a swap during its reads.
  logic swapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) swapped_r <= 1'b0;
    else if (reading && table_ctrl.swap) swapped_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && following_r) begin
      if (age_r == AGE_W'(RELEASE_TO_OUT)) c_out_after_swap : cover (swapped_r);
    end
  end

endmodule
