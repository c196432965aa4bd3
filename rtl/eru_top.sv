// =============================================================================
// eru_top.sv : Erubescite-MLSE equalizer top level
// =============================================================================

module eru_top
  import eru_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_test_en,
    // ADC
    input  logic                            i_adc_valid,
    input  logic                            i_adc_los,
    input  logic                            i_adc_burst,
    input  logic     [SAMPLES*SAMPLE_W-1:0] i_adc_data,
    // burst announcement
    input  logic                            i_burst_next_valid,
    input  profile_t                        i_burst_next_profile,
    // decisions
    output logic                            o_dec_valid,
    output logic                            o_dec_squelch,
    output logic                            o_dec_burst,
    output epoch_t                          o_dec_epoch,
    output logic     [         SYMBOLS-1:0] o_dec_data,
    // APB4
    input  logic                            i_psel,
    input  logic                            i_penable,
    input  logic                            i_pwrite,
    input  logic     [      APB_ADDR_W-1:0] i_paddr,
    input  logic     [      APB_DATA_W-1:0] i_pwdata,
    input  logic     [    APB_DATA_W/8-1:0] i_pstrb,
    input  logic     [                 2:0] i_pprot,
    output logic                            o_pready,
    output logic     [      APB_DATA_W-1:0] o_prdata,
    output logic                            o_pslverr,
    output logic                            o_irq
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  cfg_t                                                                           cfg;
  host_req_t                                                                      host_req;
  irq_t                                                                           ingress_events;
  irq_t                                                                           reconf_events;
  irq_t                                                                           train_events;
  irq_t                                                                           mon_events;
  logic                                                                           ingress_los;
  logic                                                                           ingress_stuck;
  logic                                                                           level_fail;

  logic                                                                           word_valid;
  sample_t         [     SAMPLES-1:0]                                             word_samples;
  word_flags_t                                                                    word_flags;
  logic            [CLIP_COUNT_W-1:0]                                             word_clip_count;
  logic                                                                           word_flush;
  logic                                                                           word_flag;
  level_result_t                                                                  level;

  symbol_samples_t [      BLOCKS-1:0][   BLOCK_SPAN-1:0]                          block_samples;
  word_tag_t                                                                      window_tag;

  table_t          [             1:0]                                             banks;
  table_info_t                                                                    table_info;
  table_write_t                                                                   table_write;
  table_ctrl_t                                                                    table_ctrl;

  bm4_t            [      BLOCKS-1:0][   DIRECTIONS-1:0][ STEPS-1:0][WINDOWS-1:0] branch_metrics;
  step_tag_t       [       STEPS-1:0]                                             step_tags;
  word_tag_t                                                                      bmu_tag;

  pm_t             [      BLOCKS-1:0][   DIRECTIONS-1:0][STATES-1:0]              final_metrics;
  surv_t           [      BLOCKS-1:0][   DIRECTIONS-1:0][STATES-1:0]              survivors;
  word_tag_t       [      BLOCKS-1:0][   DIRECTIONS-1:0]                          trellis_tags;

  logic            [      BLOCKS-1:0][BLOCK_SYMBOLS-1:0]                          block_bits;
  // Every merge carries its block's tag for its own checks, and the egress
  // takes the tag of block 0.
  /* verilator lint_off UNUSEDSIGNAL */
  word_tag_t       [      BLOCKS-1:0]                                             merge_tags;
  /* verilator lint_on UNUSEDSIGNAL */

  tap_t                                                                           tap;

  profile_tag_t                                                                   burst_profile;
  table_t                                                                         prefetch_table;
  profile_status_t                                                                profile_status;
  table_write_t                                                                   profile_write;
  logic                                                                           profile_done;
  profile_cmd_t                                                                   profile_cmd;
  logic                                                                           switch_served;
  logic                                                                           save;
  logic                                                                           save_valid;
  logic                                                                           track_reload;
  burst_events_t                                                                  burst_events;

  table_write_t                                                                   host_write;
  logic                                                                           host_write_ready;
  reconf_status_t                                                                 reconf_status;
  logic                                                                           serve;
  mode_t                                                                          target_mode;
  logic                                                                           mode_restart;

  logic                                                                           load_request;
  logic                                                                           load_grant;
  train_result_t                                                                  train_result;
  train_status_t                                                                  train_status;
  logic                                                                           train_hold;

  logic                                                                           track_request;
  table_write_t                                                                   track_write;
  logic                                                                           track_applied;

  mon_counters_t                                                                  mon_counters;
  logic                                                                           mon_locked;

  // Every event bit has exactly one source, so each bit is taken from it
  // rather than ORed over all units, which keeps gates off the late event
  // paths into the register block.
  irq_t                                                                           events;

  always_comb begin
    events                    = '0;
    events[IRQ_COMMIT_DONE]   = reconf_events[IRQ_COMMIT_DONE];
    events[IRQ_L_CHANGE_DONE] = reconf_events[IRQ_L_CHANGE_DONE];
    events[IRQ_TRAIN_DONE]    = reconf_events[IRQ_TRAIN_DONE];
    events[IRQ_TRAIN_FAIL]    = train_events[IRQ_TRAIN_FAIL];
    events[IRQ_LOS]           = ingress_events[IRQ_LOS];
    events[IRQ_STUCK]         = ingress_events[IRQ_STUCK];
    events[IRQ_MON_LOCK_LOSS] = mon_events[IRQ_MON_LOCK_LOSS];
    events[IRQ_STAGING_LOST]  = reconf_events[IRQ_STAGING_LOST];
    events[IRQ_TRACK_COMMIT]  = reconf_events[IRQ_TRACK_COMMIT];
    events[IRQ_BURST_LATE]    = reconf_events[IRQ_BURST_LATE];
    events[IRQ_CANCELLED]     = reconf_events[IRQ_CANCELLED];
    events[IRQ_PROFILE_DONE]  = reconf_events[IRQ_PROFILE_DONE];
    events[IRQ_FIT_DONE]      = reconf_events[IRQ_FIT_DONE];
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The reset is registered once here, so that its tree to every unit starts
  // at a flip-flop and has a whole cycle. The units take it one cycle after
  // i_rst_n, and the register file and the egress hold their ports quiet
  // while it is low, so the ports behave as the block's reset gives them.
  // The register is the reset itself and has no reset of its own.
  logic rst_n_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  // ===========================================================================
  // Registers
  // ===========================================================================

  eru_regs u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n_r),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (o_pready),
      .o_prdata            (o_prdata),
      .o_pslverr           (o_pslverr),
      .o_irq               (o_irq),
      .o_cfg               (cfg),
      .o_host_req          (host_req),
      .o_host_write        (host_write),
      .i_host_write_ready  (host_write_ready),
      .i_banks             (banks),
      .i_table_info        (table_info),
      .i_reconf_status     (reconf_status),
      .i_profile_status    (profile_status),
      .i_train_status      (train_status),
      .i_mon_counters      (mon_counters),
      .i_mon_locked        (mon_locked),
      .i_ingress_los       (ingress_los),
      .i_ingress_stuck     (ingress_stuck),
      .i_ingress_level_fail(level_fail),
      .i_events            (events)
  );

  // ===========================================================================
  // Ingress
  // ===========================================================================

  eru_ingress u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_adc_valid (i_adc_valid),
      .i_adc_los   (i_adc_los),
      .i_adc_burst (i_adc_burst),
      .i_adc_data  (i_adc_data),
      .i_cfg       (cfg),
      .o_valid     (word_valid),
      .o_samples   (word_samples),
      .o_flags     (word_flags),
      .o_flag      (word_flag),
      .o_clip_count(word_clip_count),
      .o_flush     (word_flush),
      .o_los       (ingress_los),
      .o_stuck     (ingress_stuck),
      .o_level     (level),
      .o_level_fail(level_fail),
      .o_events    (ingress_events)
  );

  // ===========================================================================
  // Window
  // ===========================================================================

  eru_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_valid        (word_valid),
      .i_samples      (word_samples),
      .i_flags        (word_flags),
      .i_flush        (word_flush),
      .i_table_info   (table_info),
      .i_acquired     (reconf_status.acquired),
      .i_burst_profile(burst_profile),
      .o_blocks       (block_samples),
      .o_tag          (window_tag)
  );

  // ===========================================================================
  // Branch metrics and tables
  // ===========================================================================

  eru_bmu u_bmu (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_test_en    (i_test_en),
      .i_blocks     (block_samples),
      .i_tag        (window_tag),
      .i_table_write(table_write),
      .i_table_ctrl (table_ctrl),
      .i_prefetch   (prefetch_table),
      .i_result     (train_result),
      .o_banks      (banks),
      .o_table_info (table_info),
      .o_bm         (branch_metrics),
      .o_step_tags  (step_tags),
      .o_tag        (bmu_tag)
  );

  // ===========================================================================
  // Trellises and merges
  // ===========================================================================

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
      eru_trellis #(
          .FORWARD(direction == 0)
      ) u_trellis (
          .i_clk      (i_clk),
          .i_rst_n    (rst_n_r),
          .i_test_en  (i_test_en),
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
        .i_rst_n        (rst_n_r),
        .i_fwd_metrics  (final_metrics[block][0]),
        .i_fwd_survivors(survivors[block][0]),
        .i_bwd_metrics  (final_metrics[block][1]),
        .i_bwd_survivors(survivors[block][1]),
        .i_tag          (trellis_tags[block][0]),
        .o_bits         (block_bits[block]),
        .o_tag          (merge_tags[block])
    );
  end

  // ===========================================================================
  // Egress
  // ===========================================================================

  eru_egress u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n_r),
      .i_bits       (block_bits),
      .i_tag        (merge_tags[0]),
      .o_dec_valid  (o_dec_valid),
      .o_dec_squelch(o_dec_squelch),
      .o_dec_burst  (o_dec_burst),
      .o_dec_epoch  (o_dec_epoch),
      .o_dec_data   (o_dec_data),
      .o_tap        (tap)
  );

  // ===========================================================================
  // Reconfiguration
  // ===========================================================================

  eru_reconf u_reconf (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_cfg             (cfg),
      .i_host_req        (host_req),
      .i_host_write      (host_write),
      .o_host_write_ready(host_write_ready),
      .i_load_request    (load_request),
      .o_load_grant      (load_grant),
      .i_track_request   (track_request),
      .i_track_write     (track_write),
      .o_track_applied   (track_applied),
      .i_banks           (banks),
      .i_table_info      (table_info),
      .o_table_write     (table_write),
      .o_table_ctrl      (table_ctrl),
      .o_status          (reconf_status),
      .o_serve           (serve),
      .o_target_mode     (target_mode),
      .o_mode_restart    (mode_restart),
      .i_flag            (word_flag),
      .i_burst_profile   (burst_profile),
      .i_profile_status  (profile_status),
      .i_level           (level),
      .i_profile_write   (profile_write),
      .i_profile_done    (profile_done),
      .o_switch          (switch_served),
      .o_save            (save),
      .o_save_valid      (save_valid),
      .o_profile_cmd     (profile_cmd),
      .o_track_reload    (track_reload),
      .o_burst_events    (burst_events),
      .o_events          (reconf_events)
  );

  // ===========================================================================
  // Profile store
  // ===========================================================================

  eru_profile u_profile (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_cfg             (cfg),
      .i_announce_valid  (i_burst_next_valid),
      .i_announce_profile(i_burst_next_profile),
      .i_flag            (word_flag),
      .i_switch          (switch_served),
      .i_save            (save),
      .i_save_valid      (save_valid),
      .i_cmd             (profile_cmd),
      .i_banks           (banks),
      .i_table_info      (table_info),
      .o_burst_profile   (burst_profile),
      .o_prefetch        (prefetch_table),
      .o_status          (profile_status),
      .o_write           (profile_write),
      .o_done            (profile_done)
  );

  // ===========================================================================
  // Trainer
  // ===========================================================================

  eru_train u_train (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_cfg         (cfg),
      .i_retrain     (host_req.retrain),
      .i_target_mode (target_mode),
      .i_mode_restart(mode_restart),
      .i_tap         (tap),
      .i_table_info  (table_info),
      .o_load_request(load_request),
      .i_load_grant  (load_grant),
      .i_load_done   (reconf_events[IRQ_TRAIN_DONE]),
      .o_result      (train_result),
      .o_status      (train_status),
      .o_track_hold  (train_hold),
      .o_events      (train_events)
  );

  // ===========================================================================
  // Tracker
  // ===========================================================================

  eru_track u_track (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_cfg           (cfg),
      .i_tap           (tap),
      .i_table_info    (table_info),
      .i_train_hold    (train_hold),
      .i_reload        (track_reload),
      .i_banks         (banks),
      .i_staging       (reconf_status.staging),
      .i_serve         (serve),
      .i_table_write   (table_write),
      .o_write         (track_write),
      .i_applied       (track_applied),
      .o_commit_request(track_request)
  );

  // ===========================================================================
  // Monitor
  // ===========================================================================

  eru_mon u_mon (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n_r),
      .i_cfg         (cfg),
      .i_snapshot    (host_req.snapshot),
      .i_tap         (tap),
      .i_banks       (banks),
      .i_clip_valid  (word_valid),
      .i_clip_count  (word_clip_count),
      .i_burst_events(burst_events),
      .o_counters    (mon_counters),
      .o_locked      (mon_locked),
      .o_events      (mon_events)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_event_sources :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      events == (ingress_events | reconf_events | train_events | mon_events));

`ifndef SYNTHESIS
  // A word carries the active bank, epoch, mode, L and fitted bit of the
  // cycle before its release.
  logic   active_bank_r;
  epoch_t active_epoch_r;
  mode_t  active_mode_r;
  l_t     active_l_r;
  logic   active_fitted_r;

  always_ff @(posedge i_clk) begin
    active_bank_r   <= table_info.bank;
    active_epoch_r  <= table_info.active_epoch;
    active_mode_r   <= table_info.active_mode;
    active_l_r      <= table_info.active_l;
    active_fitted_r <= table_info.active_fitted;
  end

  a_stamp_table :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      window_tag.valid |-> window_tag.bank == active_bank_r
      && window_tag.epoch == active_epoch_r && window_tag.mode == active_mode_r
      && window_tag.l == active_l_r && window_tag.fitted == active_fitted_r);

  // An install takes a complete result of the active mode and L.
  a_install_result :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      load_grant |-> train_result.valid && train_result.mode == table_info.active_mode
      && train_result.l == table_info.active_l);

  // One table epoch per word: no bank that a released word still reads
  // takes a write, every step reports the word's bank, epoch and L, and the
  // word leaves with its epoch. Index d holds the word released d cycles ago.
  localparam int LAST_READ = 2 * (STEPS - 1);

  step_tag_t                    released;
  step_tag_t [RELEASE_TO_OUT:0] released_by_delay;
  step_tag_t [RELEASE_TO_OUT:1] released_r;
  logic      [             1:0] bank_written;

  always_comb begin
    released.valid = window_tag.valid && rst_n_r;
    released.bank  = window_tag.bank;
    released.epoch = window_tag.epoch;
    released.mode  = window_tag.mode;
    released.l     = window_tag.l;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) released_r <= '0;
    else released_r <= released_by_delay[RELEASE_TO_OUT-1:0];
  end

  assign released_by_delay = {released_r, released};

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_written
    assign bank_written[bank] = (table_info.bank != 1'(bank))
        && (table_write.valid || table_ctrl.copy || table_ctrl.swap);
  end

  for (genvar depth = 0; depth <= LAST_READ; depth++) begin : g_read_assert
    a_bank_unwritten :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        released_by_delay[depth].valid |-> !bank_written[released_by_delay[depth].bank]);
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step_assert
    a_step_epoch :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        step_tags[step].valid |-> step_tags[step] == released_by_delay[2*step+BMU_LAT]);
  end

  a_output_epoch :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      o_dec_valid |-> released_r[RELEASE_TO_OUT].valid
      && o_dec_epoch == released_r[RELEASE_TO_OUT].epoch);

  // The word's mode and L reach the egress tap as the window stamped them.
  a_output_mode :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      o_dec_valid |-> tap.valid && tap.tag.mode == released_r[RELEASE_TO_OUT].mode
      && tap.tag.l == released_r[RELEASE_TO_OUT].l);

  a_target_mode_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
      !reconf_status.busy |-> target_mode == table_info.active_mode);
`endif

endmodule
