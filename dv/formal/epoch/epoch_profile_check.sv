// =============================================================================
// epoch_profile_check.sv : one bank profile and burst profile per word
// =============================================================================

// Simulation form of the profile assertions of the epoch proof, bound into
// the top level
module epoch_profile_check
  import eru_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_word_valid,
    input word_flags_t        i_word_flags,
    input profile_tag_t       i_burst_profile,
    input profile_tag_t       i_active_profile,
    input profile_tag_t [1:0] i_bank_profiles,
    input table_ctrl_t        i_table_ctrl,
    input logic               i_prefetch_complete,
    input profile_tag_t       i_prefetch_target,
    input profile_tag_t       i_op_profile,
    input word_tag_t          i_release_tag,
    input logic               i_dec_valid,
    input logic               i_dec_squelch,
    input logic               i_dec_burst,
    input tap_t               i_tap
);

  localparam int LAST_READ = 2 * (STEPS - 1);

  typedef struct packed {
    logic         valid;
    logic         bank;
    profile_tag_t profile;
    profile_tag_t burst;
    logic         flagged;
    logic         burst_mode;
    logic         squelched;
  } followed_t;

  // ===========================================================================
  // Burst profile of each word
  // ===========================================================================

  // A flag takes the profile offered in its arrival cycle, and a word
  // accepted outside burst mode belongs to no profile.
  profile_tag_t accepted_burst;
  profile_tag_t held_burst_r;
  profile_tag_t stamped_burst_r;
  profile_tag_t active_profile_r;

  always_comb begin
    accepted_burst = held_burst_r;
    if (burst_flag(i_word_flags)) accepted_burst = i_burst_profile;
    if (!i_word_flags.burst_mode) accepted_burst = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_burst_r <= '0;
    else if (i_word_valid) held_burst_r <= accepted_burst;
    stamped_burst_r  <= held_burst_r;
    active_profile_r <= i_active_profile;
  end

  // ===========================================================================
  // Released words by age
  // ===========================================================================

  followed_t                    released;
  followed_t [RELEASE_TO_OUT:0] by_age;
  followed_t [RELEASE_TO_OUT:1] by_age_r;

  always_comb begin
    released.valid      = i_release_tag.valid && i_rst_n;
    released.bank       = i_release_tag.bank;
    released.profile    = i_release_tag.profile;
    released.burst      = stamped_burst_r;
    released.flagged    = i_release_tag.flagged;
    released.burst_mode = i_release_tag.burst_mode;
    released.squelched  = i_release_tag.squelch.profile;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) by_age_r <= '0;
    else by_age_r <= by_age[RELEASE_TO_OUT-1:0];
  end

  assign by_age = {by_age_r, released};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_switch_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_ctrl.swap && i_table_ctrl.prefetch |->
      i_prefetch_complete && i_table_ctrl.profile == i_prefetch_target);

  a_load_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_ctrl.shadow_meta |-> i_table_ctrl.profile == i_op_profile);

  a_stamp_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_tag.valid |-> i_release_tag.profile == active_profile_r);

  a_stamp_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_tag.valid |-> i_release_tag.squelch.profile == (i_release_tag.burst_mode
      && !(stamped_burst_r.valid && stamped_burst_r == i_release_tag.profile)));

  for (genvar age = 0; age <= LAST_READ; age++) begin : g_read
    a_bank_profile :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        by_age[age].valid |-> i_bank_profiles[by_age[age].bank] == by_age[age].profile);
  end

  a_output_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> by_age[RELEASE_TO_OUT].valid
      && i_tap.tag.profile == by_age[RELEASE_TO_OUT].profile
      && i_tap.tag.flagged == by_age[RELEASE_TO_OUT].flagged
      && i_tap.tag.burst_mode == by_age[RELEASE_TO_OUT].burst_mode
      && i_tap.tag.squelch.profile == by_age[RELEASE_TO_OUT].squelched
      && i_dec_burst == by_age[RELEASE_TO_OUT].flagged
      && (i_dec_squelch || !by_age[RELEASE_TO_OUT].squelched));

  a_output_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && by_age[RELEASE_TO_OUT].burst_mode && !i_dec_squelch |->
      by_age[RELEASE_TO_OUT].burst.valid
      && by_age[RELEASE_TO_OUT].burst == by_age[RELEASE_TO_OUT].profile);

endmodule

bind eru_top epoch_profile_check u_epoch_profile_check (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n_r),
    .i_word_valid       (word_valid),
    .i_word_flags       (word_flags),
    .i_burst_profile    (burst_profile),
    .i_active_profile   (table_info.active_profile),
    .i_bank_profiles    (u_bmu.u_table.profile_r),
    .i_table_ctrl       (table_ctrl),
    .i_prefetch_complete(profile_status.prefetch.complete),
    .i_prefetch_target  (profile_status.prefetch.target),
    .i_op_profile       (profile_status.op_profile),
    .i_release_tag      (window_tag),
    .i_dec_valid        (o_dec_valid),
    .i_dec_squelch      (o_dec_squelch),
    .i_dec_burst        (o_dec_burst),
    .i_tap              (tap)
);
