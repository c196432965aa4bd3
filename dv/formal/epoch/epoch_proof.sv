// =============================================================================
// epoch_proof.sv : one table epoch and mode per word, proof harness
// =============================================================================

module epoch_proof
  import eru_pkg::*;
  import top_harness_pkg::*;
  import epoch_word_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input top_inputs_t i_top,
    // picks the followed word
    input logic        i_pick
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic   dec_valid;
  logic   dec_squelch;
  logic   dec_burst;
  epoch_t dec_epoch;

  top_harness u_harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_top        (i_top),
      .o_dec_valid  (dec_valid),
      .o_dec_squelch(dec_squelch),
      .o_dec_burst  (dec_burst),
      .o_dec_epoch  (dec_epoch)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // Reset in the first cycle
  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // The units take the reset from a register of the top, one cycle after
  // the port, so the harness is reset and its checks are held off by that
  // register. It holds no value in the first cycle.
  assign rst_n = u_harness.u_top.rst_n_r && !first_r;

  // The profile store is a black box, so its outputs are free. Its mode and
  // L are taken to be an allowed pair, because it only stores pairs that
  // the register file accepts or that a bank held.
  always_comb begin
    assume (word_allowed(
        u_harness.u_top.profile_status.prefetch.meta.mode,
        u_harness.u_top.profile_status.prefetch.meta.l
    ));
    assume (word_allowed(
        u_harness.u_top.profile_status.op_meta.mode, u_harness.u_top.profile_status.op_meta.l
    ));
  end

  // ===========================================================================
  // Bank writes
  // ===========================================================================

  // Every change of a bank's entries, epoch or L, taken from the table's own
  // enables. A swap rewrites the epoch, mode and L of the bank that was the
  // shadow.
  logic [1:0] bank_written;
  logic [1:0] bank_written_r;

  assign bank_written[0] = u_harness.u_top.u_bmu.u_table.g_bank[0].write_in
      || u_harness.u_top.u_bmu.u_table.g_bank[0].copy_in
      || (u_harness.u_top.table_ctrl.swap && u_harness.u_top.u_bmu.u_table.shadow == 1'b0);
  assign bank_written[1] = u_harness.u_top.u_bmu.u_table.g_bank[1].write_in
      || u_harness.u_top.u_bmu.u_table.g_bank[1].copy_in
      || (u_harness.u_top.table_ctrl.swap && u_harness.u_top.u_bmu.u_table.shadow == 1'b1);

  always_ff @(posedge i_clk) bank_written_r <= bank_written;

  // ===========================================================================
  // Sample placement
  // ===========================================================================

  // Placement of the window in the release cycle
  logic place_pam4_r;

  always_ff @(posedge i_clk) place_pam4_r <= u_harness.u_top.u_window.pam4;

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
  assign start   = u_harness.u_top.window_tag.valid && i_pick && !followed_r;
  assign active  = start || following_r;
  assign age     = start ? '0 : age_r;
  assign word    = start ? u_harness.u_top.window_tag : word_r;
  assign reading = active && age <= AGE_W'(LAST_READ);

  always_ff @(posedge i_clk) begin
    info_r <= u_harness.u_top.table_info;
    if (!rst_n) begin
      following_r <= 1'b0;
      followed_r  <= 1'b0;
      age_r       <= '0;
    end else if (start) begin
      following_r <= 1'b1;
      followed_r  <= 1'b1;
      age_r       <= AGE_W'(1);
      word_r      <= u_harness.u_top.window_tag;
    end else if (following_r) begin
      age_r <= age_r + 1'b1;
      if (age_r == AGE_W'(RELEASE_TO_OUT)) following_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Burst profile of each word
  // ===========================================================================

  // A flag takes the profile that the profile store offers in the flag's
  // arrival cycle, and the words after it belong to that burst. A word
  // accepted outside burst mode belongs to no profile. The window holds one
  // word, so the profile held in the cycle before a release is the released
  // word's.
  profile_tag_t accepted_burst;
  profile_tag_t held_burst_r;
  profile_tag_t stamped_burst_r;
  profile_tag_t word_burst_r;

  always_comb begin
    accepted_burst = held_burst_r;
    if (burst_flag(u_harness.u_top.word_flags)) accepted_burst = u_harness.u_top.burst_profile;
    if (!u_harness.u_top.word_flags.burst_mode) accepted_burst = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) held_burst_r <= '0;
    else if (u_harness.u_top.word_valid) held_burst_r <= accepted_burst;
    stamped_burst_r <= held_burst_r;
    if (start) word_burst_r <= stamped_burst_r;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The word carries the active bank, epoch, mode and L of the cycle before its
  // release, and that bank took no write in that cycle.
  always_ff @(posedge i_clk) begin
    if (rst_n && start) begin
      a_stamp_bank : assert (u_harness.u_top.window_tag.bank == info_r.bank);
      a_stamp_epoch : assert (u_harness.u_top.window_tag.epoch == info_r.active_epoch);
      a_stamp_mode : assert (u_harness.u_top.window_tag.mode == info_r.active_mode);
      a_stamp_l : assert (u_harness.u_top.window_tag.l == info_r.active_l);
      a_stamp_profile : assert (u_harness.u_top.window_tag.profile == info_r.active_profile);
      a_stamp_unwritten : assert (!bank_written_r[u_harness.u_top.window_tag.bank]);
      a_stamp_burst :
      assert (u_harness.u_top.window_tag.squelch.profile == (u_harness.u_top.window_tag.burst_mode
          && !(stamped_burst_r.valid && stamped_burst_r == u_harness.u_top.window_tag.profile)));
      a_place_mode : assert (place_pam4_r == (u_harness.u_top.window_tag.mode == MODE_PAM4));
    end
  end

  // A bank filled from the profile store takes the profile tag of what
  // filled it: a switch writes the complete prefetch bank and tags the new
  // active bank with its target, and a LOAD tags the shadow with its
  // profile.
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (u_harness.u_top.table_ctrl.swap && u_harness.u_top.table_ctrl.prefetch) begin
        a_switch_profile :
        assert (u_harness.u_top.profile_status.prefetch.complete
            && u_harness.u_top.table_ctrl.profile
            == u_harness.u_top.profile_status.prefetch.target);
      end
      if (u_harness.u_top.table_ctrl.shadow_meta) begin
        a_load_profile :
        assert (u_harness.u_top.table_ctrl.profile == u_harness.u_top.profile_status.op_profile);
      end
    end
  end

  // No write reaches the word's bank from its release to its last step read,
  // and the bank keeps the word's profile tag.
  always_ff @(posedge i_clk) begin
    if (rst_n && reading) begin
      a_bank_unwritten : assert (!bank_written[word.bank]);
      a_bank_profile : assert (u_harness.u_top.u_bmu.u_table.profile_r[word.bank] == word.profile);
    end
  end

  // Step j loads the word's bank at age 2j and shows the bank and epoch it
  // read three cycles later.
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    always_ff @(posedge i_clk) begin
      if (rst_n && active && age == AGE_W'(2 * step)) begin
        a_step_load :
        assert (u_harness.u_top.u_bmu.g_step[step].u_step.i_valid
            && u_harness.u_top.u_bmu.g_step[step].u_step.i_bank == word.bank
            && u_harness.u_top.u_bmu.g_step[step].u_step.i_mode == word.mode
            && u_harness.u_top.u_bmu.g_step[step].u_step.i_l == word.l);
      end
      if (rst_n && following_r && age_r == AGE_W'(2 * step + BMU_LAT)) begin
        a_step_tag :
        assert (u_harness.u_top.step_tags[step].valid
            && u_harness.u_top.step_tags[step].bank == word_r.bank
            && u_harness.u_top.step_tags[step].epoch == word_r.epoch
            && u_harness.u_top.step_tags[step].mode == word_r.mode
            && u_harness.u_top.step_tags[step].l == word_r.l);
      end
    end
  end

  // Every mode-dependent select of step j acts for the word: the bank load
  // opens every pattern group of its width at age 2j, the newer symbol's
  // metric is cleared at age 2j + 1 exactly for a PAM4 word, and the older
  // metric is picked by its width at age 2j + 2.
  for (genvar step = 0; step < STEPS; step++) begin : g_step_mode
    logic [GROUPS-1:0] needed;

    assign needed = pattern_groups(word_width(word.mode, word.l));

    always_ff @(posedge i_clk) begin
      if (rst_n && active && age == AGE_W'(2 * step)) begin
        a_load_mode :
        assert ((u_harness.u_top.u_bmu.g_step[step].u_step.load_on & needed) == needed);
      end
      if (rst_n && following_r && age_r == AGE_W'(2 * step + 1)) begin
        a_metric_mode :
        assert (u_harness.u_top.u_bmu.g_step[step].u_step.high_clear == (word_r.mode == MODE_PAM4));
      end
      if (rst_n && following_r && age_r == AGE_W'(2 * step + 2)) begin
        a_pair_mode :
        assert (int'(u_harness.u_top.u_bmu.g_step[step].u_step.pair_width_r) == word_width(
            word_r.mode, word_r.l
        ));
      end
    end
  end

  // Every trellis stage decodes the word at its trellis L with every column
  // of that L clocked, and the merge sums and splices at that L.
  int                length;
  logic [GROUPS-1:0] columns;

  assign length  = word_trellis_l(word_r.mode, word_r.l);
  assign columns = column_groups(length);

  for (genvar stage = 0; stage < TRELLIS_LAT; stage++) begin : g_stage_mode
    for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
      l_t                stage_l;
      logic [GROUPS-1:0] clocked;

      assign stage_l = u_harness.u_top.g_block[0].g_direction[direction].u_trellis.stage_l[stage];
      assign clocked =
          u_harness.u_top.g_block[0].g_direction[direction].u_trellis.gate_enable[stage];

      always_ff @(posedge i_clk) begin
        if (rst_n && following_r && age_r == AGE_W'(BMU_LAT + stage)) begin
          a_trellis_mode : assert (int'(stage_l) == length && (clocked & columns) == columns);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && following_r) begin
      if (age_r == AGE_W'(TRELLIS_OUT)) begin
        a_sum_mode : assert (int'(u_harness.u_top.g_block[0].u_merge.sum_l) == length);
      end
      if (age_r == AGE_W'(MERGE_OUT - 1)) begin
        a_splice_mode : assert (int'(u_harness.u_top.g_block[0].u_merge.splice_l) == length);
      end
    end
  end

  // The bank, epoch, mode, L, profile and burst fields pass the trellises,
  // merge and egress unchanged.
  function automatic logic same_table(word_tag_t tag, word_tag_t word);
    return tag.valid && tag.bank == word.bank && tag.epoch == word.epoch && tag.mode == word.mode
        && tag.l == word.l && tag.profile == word.profile && tag.flagged == word.flagged
        && tag.burst_mode == word.burst_mode && tag.squelch.profile == word.squelch.profile;
  endfunction

  always_ff @(posedge i_clk) begin
    if (rst_n && following_r) begin
      if (age_r == AGE_W'(BMU_LAT)) begin
        a_bmu_tag : assert (same_table(u_harness.u_top.bmu_tag, word_r));
      end
      if (age_r == AGE_W'(TRELLIS_OUT)) begin
        a_forward_tag : assert (same_table(u_harness.u_top.trellis_tags[0][0], word_r));
        a_backward_tag : assert (same_table(u_harness.u_top.trellis_tags[0][1], word_r));
      end
      if (age_r == AGE_W'(MERGE_OUT)) begin
        a_merge_tag : assert (same_table(u_harness.u_top.merge_tags[0], word_r));
      end
      if (age_r == AGE_W'(RELEASE_TO_OUT)) begin
        a_output_epoch : assert (dec_valid && dec_epoch == word_r.epoch);
        a_output_mode :
        assert (u_harness.u_top.tap.valid && u_harness.u_top.tap.tag.mode == word_r.mode
            && u_harness.u_top.tap.tag.l == word_r.l);
        a_output_profile :
        assert (same_table(
            u_harness.u_top.tap.tag, word_r
        ) && dec_burst == word_r.flagged && (dec_squelch || !word_r.squelch.profile));
        a_output_burst :
        assert (!word_r.burst_mode || dec_squelch
            || (word_burst_r.valid && word_burst_r == word_r.profile));
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // These place the followed word in every tag register it passes and tie a
  // recent swap to the sequencer's drain count, so that induction closes in
  // a few steps. They are proved with the rest and assumed by nothing.
  function automatic logic same_step(step_tag_t tag, word_tag_t word);
    return tag.valid && tag.bank == word.bank && tag.epoch == word.epoch && tag.mode == word.mode
        && tag.l == word.l;
  endfunction

  // Every source of a word's mode and L holds an allowed pair, because the
  // register file takes no other pair into L_NEXT.
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      h_allowed_next :
      assert (word_allowed(u_harness.u_top.cfg.next_mode, u_harness.u_top.cfg.next_l));
      h_allowed_target :
      assert (word_allowed(
          u_harness.u_top.u_reconf.mode_target, u_harness.u_top.u_reconf.l_target
      ));
      h_allowed_active :
      assert (word_allowed(
          u_harness.u_top.table_info.active_mode, u_harness.u_top.table_info.active_l
      ));
      h_allowed_shadow :
      assert (word_allowed(
          u_harness.u_top.table_info.shadow_mode, u_harness.u_top.table_info.shadow_l
      ));
      if (following_r) h_allowed_word : assert (word_allowed(word_r.mode, word_r.l));
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_allowed
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        h_allowed_bank :
        assert (word_allowed(
            u_harness.u_top.u_bmu.u_table.mode_r[bank], u_harness.u_top.u_bmu.u_table.l_r[bank]
        ));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      h_age :
      assert (!following_r || (followed_r && age_r != '0 && age_r <= AGE_W'(RELEASE_TO_OUT)));
      if (reading) begin
        h_bank_epoch :
        assert (u_harness.u_top.u_bmu.u_table.epoch_r[word.bank] == word.epoch
            && u_harness.u_top.u_bmu.u_table.mode_r[word.bank] == word.mode
            && u_harness.u_top.u_bmu.u_table.l_r[word.bank] == word.l);
        if (word.bank != u_harness.u_top.table_info.bank) begin
          h_recent_swap :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_DRAIN
              && u_harness.u_top.u_reconf.count_r != '0
              && 32'(u_harness.u_top.u_reconf.count_r) <= 32'(age) + 1);
        end
      end
      if (following_r && age_r <= AGE_W'(LAST_READ)) begin
        h_bank_delay :
        assert (u_harness.u_top.u_bmu.valid_delay[age_r]
            && u_harness.u_top.u_bmu.bank_delay[age_r] == word_r.bank
            && u_harness.u_top.u_bmu.mode_delay[age_r] == word_r.mode
            && u_harness.u_top.u_bmu.l_delay[age_r] == word_r.l);
      end
      if (following_r && age_r == AGE_W'(BMU_LAT + TRELLIS_LAT + MERGE_LAT + 1)) begin
        h_egress_word :
        assert (u_harness.u_top.u_egress.word_valid_r && same_table(
            u_harness.u_top.u_egress.word_tag_r, word_r
        ));
      end
      h_burst_held : assert (u_harness.u_top.u_window.burst_profile_r == held_burst_r);
      if (following_r) begin
        h_word_burst :
        assert (word_r.squelch.profile == (word_r.burst_mode
            && !(word_burst_r.valid && word_burst_r == word_r.profile)));
      end
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step_helper
    always_ff @(posedge i_clk) begin
      if (rst_n && following_r) begin
        if (age_r == AGE_W'(2 * step + 1)) begin
          h_metric_tag :
          assert (same_step(u_harness.u_top.u_bmu.g_step[step].u_step.metric_tag_r, word_r));
        end
        if (age_r == AGE_W'(2 * step + 2)) begin
          h_pair_tag :
          assert (same_step(u_harness.u_top.u_bmu.g_step[step].u_step.pair_tag_r, word_r));
        end
      end
    end
  end

  for (genvar stage = 0; stage < BMU_LAT; stage++) begin : g_bmu_helper
    always_ff @(posedge i_clk) begin
      if (rst_n && following_r && age_r == AGE_W'(stage + 1)) begin
        h_bmu_tag : assert (same_table(u_harness.u_top.u_bmu.word_tag_r[stage], word_r));
      end
    end
  end

  for (genvar stage = 0; stage < TRELLIS_LAT; stage++) begin : g_trellis_helper
    always_ff @(posedge i_clk) begin
      if (rst_n && following_r && age_r == AGE_W'(BMU_LAT + stage + 1)) begin
        h_forward_tag :
        assert (same_table(
            u_harness.u_top.g_block[0].g_direction[0].u_trellis.tag_r[stage], word_r
        ));
        h_backward_tag :
        assert (same_table(
            u_harness.u_top.g_block[0].g_direction[1].u_trellis.tag_r[stage], word_r
        ));
      end
    end
  end

  for (genvar stage = 0; stage < MERGE_LAT; stage++) begin : g_merge_helper
    always_ff @(posedge i_clk) begin
      if (rst_n && following_r && age_r == AGE_W'(TRELLIS_OUT + stage + 1)) begin
        h_merge_tag : assert (same_table(u_harness.u_top.g_block[0].u_merge.tag_r[stage], word_r));
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The followed word leaves after a swap during its reads, and after a
  // mode change that swapped during its reads with the next word released
  // in the new mode, and a followed PAM4 word leaves.
  logic swapped_r;
  logic mode_swapped_r;
  logic successor_seen_r;
  logic successor_other_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || start) begin
      swapped_r         <= 1'b0;
      mode_swapped_r    <= 1'b0;
      successor_seen_r  <= 1'b0;
      successor_other_r <= 1'b0;
    end else begin
      if (reading && u_harness.u_top.table_ctrl.swap) swapped_r <= 1'b1;
      if (reading && u_harness.u_top.table_ctrl.swap
          && u_harness.u_top.table_ctrl.mode != u_harness.u_top.table_info.active_mode)
        mode_swapped_r <= 1'b1;
      if (following_r && u_harness.u_top.window_tag.valid && !successor_seen_r) begin
        successor_seen_r  <= 1'b1;
        successor_other_r <= u_harness.u_top.window_tag.mode != word_r.mode;
      end
    end
  end

  // A burst switch: the followed word is flagged and is the first word
  // released with a bank that a switch filled from the prefetch bank, whose
  // profile differs from that of the word released before it and is the
  // burst's own.
  logic         [1:0] bank_switched_r;
  logic               released_any_r;
  profile_tag_t       last_profile_r;
  logic               switch_word_r;
  logic               shadow_bank;

  assign shadow_bank = u_harness.u_top.u_bmu.u_table.shadow;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bank_switched_r <= '0;
      released_any_r  <= 1'b0;
      last_profile_r  <= '0;
    end else begin
      if (u_harness.u_top.table_ctrl.swap)
        bank_switched_r[shadow_bank] <= u_harness.u_top.table_ctrl.prefetch;
      else if (u_harness.u_top.table_ctrl.copy) bank_switched_r[shadow_bank] <= 1'b0;
      if (u_harness.u_top.window_tag.valid) begin
        released_any_r <= 1'b1;
        last_profile_r <= u_harness.u_top.window_tag.profile;
      end
    end
    if (start) begin
      switch_word_r <= released_any_r && u_harness.u_top.window_tag.flagged
          && u_harness.u_top.window_tag.burst_mode
          && bank_switched_r[u_harness.u_top.window_tag.bank]
          && u_harness.u_top.window_tag.profile.valid
          && u_harness.u_top.window_tag.profile != last_profile_r
          && !u_harness.u_top.window_tag.squelch.profile;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && following_r) begin
      if (age_r == AGE_W'(RELEASE_TO_OUT)) begin
        c_out_after_swap : cover (swapped_r);
        c_out_after_mode_change : cover (mode_swapped_r && successor_other_r);
        c_pam4_out : cover (word_r.mode == MODE_PAM4);
        c_switch_out : cover (switch_word_r && dec_burst);
      end
    end
  end

endmodule
