// =============================================================================
// eru_reconf.sv : reconfiguration sequencer and shadow write arbiter
// =============================================================================

module eru_reconf
  import eru_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // partly used
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                  i_cfg,
    input  host_req_t             i_host_req,
    input  table_info_t           i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    input  table_write_t          i_host_write,
    output logic                  o_host_write_ready,
    // trainer
    input  logic                  i_load_request,
    output logic                  o_load_grant,
    // tracker
    input  logic                  i_track_request,
    input  table_write_t          i_track_write,
    output logic                  o_track_applied,
    // banks
    input  table_t          [1:0] i_banks,
    output table_write_t          o_table_write,
    output table_ctrl_t           o_table_ctrl,
    output reconf_status_t        o_status,
    output logic                  o_serve,
    output mode_t                 o_target_mode,
    output logic                  o_mode_restart,
    // burst mode
    input  logic                  i_flag,
    input  profile_tag_t          i_burst_profile,
    // verilator lint_off UNUSEDSIGNAL
    input  profile_status_t       i_profile_status,
    // verilator lint_on UNUSEDSIGNAL
    input  level_result_t         i_level,
    input  table_write_t          i_profile_write,
    input  logic                  i_profile_done,
    output logic                  o_switch,
    output logic                  o_save,
    output logic                  o_save_valid,
    output profile_cmd_t          o_profile_cmd,
    output logic                  o_track_reload,
    output burst_events_t         o_burst_events,
    output irq_t                  o_events
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int COPY_COUNT = D_DRAIN + 1;
  // The count runs to a fit's swap, a host LOAD's end or a drain's copy,
  // and in the reduced build the copy is the farthest.
  localparam int STEP_MAX = (FIT_SWAP > PROFILE_LOAD_BOUND) ? FIT_SWAP : PROFILE_LOAD_BOUND;
  localparam int COUNT_MAX = (STEP_MAX > COPY_COUNT) ? STEP_MAX : COPY_COUNT;
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);
  localparam int BOUND_MAX = LOCK_BOUND;

  // ===========================================================================
  // State
  // ===========================================================================

  reconf_phase_t               phase_r;
  reconf_phase_t               phase_nxt;
  reconf_kind_t                kind_r;
  reconf_kind_t                kind_nxt;
  logic          [COUNT_W-1:0] count_r;
  logic          [COUNT_W-1:0] count_nxt;
  logic                        mode_restart_r;

  logic                        pend_commit_r;
  logic                        pend_commit_nxt;
  logic                        pend_l_change_r;
  logic                        pend_l_change_nxt;
  logic                        pend_track_r;
  logic                        pend_track_nxt;
  logic                        staging_r;
  logic                        staging_nxt;
  logic                        staging_lost_r;
  logic                        staging_lost_nxt;
  logic                        acquired_r;
  logic                        acquired_nxt;

  level_t                      fit_level_r;
  gain_t                       fit_gain_r;
  rep_t                        fit_mean_r;

  // L change transform
  table_t                      active_bank;
  logic                        l_change_due;
  logic                        mode_change_now;
  logic                        mode_change;
  mode_t                       mode_target;
  l_t                          l_target;
  table_write_t                transform_write;

  logic                        locked;
  logic                        writing;
  logic                        fitting;
  logic                        profiling;
  logic                        draining;
  logic                        cutting;

  assign locked    = phase_r != PHASE_IDLE;
  assign writing   = phase_r == PHASE_WRITE;
  assign fitting   = phase_r == PHASE_FIT;
  assign profiling = phase_r == PHASE_PROFILE;
  assign draining  = phase_r == PHASE_DRAIN;
  assign cutting   = phase_r == PHASE_CUT;

  // ===========================================================================
  // Burst requests
  // ===========================================================================

  burst_request_t burst_request;
  logic           flag;
  logic           switch_ready;
  logic           serve_switch;
  logic           fit_end;
  logic           want_fit;
  logic           fit_at_switch;
  logic           want_profile;

  assign flag = i_flag;
  assign fit_end = fitting && flag;
  assign switch_ready = burst_request.switch_ready;
  assign want_fit = burst_request.fit;
  assign want_profile = burst_request.profile;

  // a ready switch waits only for a drain or a host profile operation
  assign serve_switch = switch_ready && !draining && !profiling;

  // ===========================================================================
  // Other requests and service order
  // ===========================================================================

  logic request_track;
  logic want_commit;
  logic want_l_change;
  logic want_install;
  logic want_track;
  logic profile_free;
  logic may_serve;
  logic above_fit;
  logic above_install;
  logic above_profile;
  logic above_track;
  logic serve_commit;
  logic serve_l_change;
  logic serve_fit;
  logic serve_install;
  logic serve_profile;
  logic serve_track;
  logic serve;
  logic wanted;
  logic host_write_done;
  logic track_free;
  logic lose_staging;
  logic serve_mode_change;
  logic profile_load_done;
  logic swap;

  assign request_track = i_track_request && !staging_r;
  assign want_commit = pend_commit_r || i_host_req.commit;
  assign want_l_change = pend_l_change_r || i_host_req.l_change;
  assign want_track = pend_track_r || request_track;
  assign profile_free = !i_profile_status.ram_busy;

  // The trainer holds its request to the serve cycle and drops it on a
  // RETRAIN, so the live request is served and no copy of it is kept.
  assign want_install = i_load_request;

  // A ready switch takes precedence, also over a host shadow write.
  assign may_serve = !locked && !i_host_write.valid && !switch_ready;
  assign above_fit = want_l_change || want_commit;
  assign above_install = above_fit || want_fit;
  assign above_profile = above_install || want_install;
  assign above_track = above_profile || (want_profile && profile_free);
  assign serve_l_change = may_serve && want_l_change;
  assign serve_commit = may_serve && !want_l_change && want_commit;
  assign serve_fit = may_serve && !above_fit && want_fit;
  assign serve_install = may_serve && !above_install && want_install;
  assign serve_profile = may_serve && !above_profile && want_profile && profile_free;
  assign serve_track = may_serve && !above_track && want_track;

  assign serve = serve_switch || serve_l_change || serve_commit || serve_fit || serve_install
      || serve_profile || serve_track;
  assign wanted = switch_ready || above_track || want_track;

  assign host_write_done = i_host_write.valid && !locked;
  assign lose_staging = staging_r && (serve_l_change || serve_install || serve_switch || serve_fit);
  assign serve_mode_change = serve_l_change && mode_change_now;
  assign profile_load_done = profiling && i_profile_done && burst_request.profile_load;

  // pending bits, a request in its kind's serve cycle kept for another
  always_comb begin
    pend_commit_nxt = serve_commit ? pend_commit_r && i_host_req.commit : want_commit;
    if (lose_staging || serve_mode_change || serve_switch) pend_commit_nxt = 1'b0;

    pend_l_change_nxt = serve_l_change ? pend_l_change_r && i_host_req.l_change : want_l_change;
    if (serve_switch) pend_l_change_nxt = 1'b0;

    pend_track_nxt = serve_track ? pend_track_r && request_track : want_track;
    if (staging_nxt) pend_track_nxt = 1'b0;
  end

  // ===========================================================================
  // Burst switch, level fit and host profile requests
  // ===========================================================================

  burst_serve_t burst_serve;

  assign burst_serve = '{burst_switch: serve_switch, fit: serve_fit, profile: serve_profile};

  eru_reconf_burst u_burst (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_host_req      (i_host_req),
      .i_table_info    (i_table_info),
      .i_profile_status(i_profile_status),
      .i_level_valid   (i_level.valid),
      .i_flag          (i_flag),
      .i_burst_profile (i_burst_profile),
      .i_serve         (burst_serve),
      .o_request       (burst_request),
      .o_fit_at_switch (fit_at_switch),
      .o_switch        (o_switch),
      .o_save          (o_save),
      .o_profile_cmd   (o_profile_cmd),
      .o_burst_events  (o_burst_events)
  );

  // ===========================================================================
  // Staging and acquisition
  // ===========================================================================

  logic l_change_swap;
  logic fit_swap;

  always_comb begin
    staging_nxt = staging_r || host_write_done || profile_load_done;
    if (serve_commit || serve_l_change || serve_install || serve_switch || serve_fit)
      staging_nxt = 1'b0;

    staging_lost_nxt = staging_lost_r && !i_host_req.staging_clear;
    if (lose_staging) staging_lost_nxt = 1'b1;

    // An install acquires at its swap and a mode change drops it there, so
    // that no word decoded with an untrained table leaves unsquelched.
    acquired_nxt = acquired_r || serve_commit || serve_install;
    if (l_change_swap && mode_change) acquired_nxt = 1'b0;
    if (serve_switch) acquired_nxt = i_profile_status.prefetch.meta.valid;
  end

  // ===========================================================================
  // L change transform
  // ===========================================================================

  assign active_bank  = i_banks[i_table_info.bank];
  assign l_change_due = !locked && !i_host_write.valid && want_l_change;

  eru_reconf_transform u_transform (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_serve          (serve_l_change),
      .i_read_ahead     (l_change_due),
      .i_writing        (writing),
      .i_pattern        (count_r[PATTERN_W-1:0]),
      .i_last           (writing && count_r == COUNT_W'(PATTERNS)),
      .i_abandon        (serve_switch),
      .i_next_mode      (i_cfg.next_mode),
      .i_next_l         (i_cfg.next_l),
      .i_active_mode    (i_table_info.active_mode),
      .i_active_l       (i_table_info.active_l),
      .i_active_bank    (active_bank),
      .o_mode_change_now(mode_change_now),
      .o_mode_change    (mode_change),
      .o_target_mode    (mode_target),
      .o_target_l       (l_target),
      .o_write          (transform_write)
  );

  // ===========================================================================
  // Level fit
  // ===========================================================================

  table_write_t fit_write;
  gain_t        fit_gain;
  logic         fit_last;
  level_t       fit_level;

  // a fit served in its measurement's cycle takes the result directly
  assign fit_level = i_level.valid ? i_level.level : fit_level_r;

  eru_level_fit u_level_fit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (serve_fit),
      .i_abandon     (fitting && (serve_switch || flag)),
      .i_level       (fit_level),
      .i_active_level(i_table_info.active_level),
      .i_bank        (active_bank),
      .o_write       (fit_write),
      .o_gain        (fit_gain),
      .o_last        (fit_last)
  );

  // ===========================================================================
  // Operation phases
  // ===========================================================================

  logic copy;
  logic first_fit_write;

  assign l_change_swap = writing && count_r == COUNT_W'(PATTERNS) && !serve_switch;
  assign fit_swap = fitting && count_r == COUNT_W'(FIT_SWAP) && !serve_switch && !fit_end;
  assign swap = serve_commit || serve_track || serve_install || serve_switch || l_change_swap
      || fit_swap;
  assign copy = (draining && count_r == COUNT_W'(COPY_COUNT)) || (cutting && !serve_switch);
  assign first_fit_write = fitting && count_r == COUNT_W'(FIT_FIRST_WRITE);

  always_comb begin
    phase_nxt = phase_r;
    kind_nxt  = kind_r;
    count_nxt = count_r + 1'b1;

    if (serve_switch) begin
      phase_nxt = PHASE_DRAIN;
      kind_nxt  = KIND_SWITCH;
      count_nxt = COUNT_W'(1);
    end else if (serve) begin
      count_nxt = COUNT_W'(1);
      if (serve_l_change) begin
        phase_nxt = PHASE_WRITE;
        kind_nxt  = KIND_L_CHANGE;
      end else if (serve_fit) begin
        phase_nxt = PHASE_FIT;
        kind_nxt  = KIND_FIT;
      end else if (serve_profile) begin
        phase_nxt = PHASE_PROFILE;
        kind_nxt  = KIND_PROFILE;
      end else begin
        phase_nxt = PHASE_DRAIN;
        kind_nxt  = serve_commit ? KIND_COMMIT : serve_install ? KIND_INSTALL : KIND_TRACK;
      end
    end else if (fit_end) begin
      phase_nxt = PHASE_CUT;
      count_nxt = '0;
    end else if (swap) begin
      phase_nxt = PHASE_DRAIN;
      count_nxt = COUNT_W'(1);
    end else if (copy || (profiling && i_profile_done)) begin
      phase_nxt = PHASE_IDLE;
      count_nxt = '0;
    end else if (!locked) begin
      count_nxt = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= PHASE_IDLE;
      kind_r          <= KIND_COMMIT;
      count_r         <= '0;
      mode_restart_r  <= 1'b0;
      pend_commit_r   <= 1'b0;
      pend_l_change_r <= 1'b0;
      pend_track_r    <= 1'b0;
      staging_r       <= 1'b0;
      staging_lost_r  <= 1'b0;
      acquired_r      <= 1'b0;
    end else begin
      phase_r         <= phase_nxt;
      kind_r          <= kind_nxt;
      count_r         <= count_nxt;
      mode_restart_r  <= serve_mode_change;
      pend_commit_r   <= pend_commit_nxt;
      pend_l_change_r <= pend_l_change_nxt;
      pend_track_r    <= pend_track_nxt;
      staging_r       <= staging_nxt;
      staging_lost_r  <= staging_lost_nxt;
      acquired_r      <= acquired_nxt;
    end
  end

  // The fit's level is held from its measurement to its swap, because a new
  // result needs a flag and a flag ends the fit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_level_r <= '0;
    end else if (i_level.valid && !flag && !fitting) begin
      fit_level_r <= i_level.level;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_gain_r <= gain_t'(GAIN_ONE);
      fit_mean_r <= '0;
    end else if (first_fit_write) begin
      fit_gain_r <= fit_gain;
      fit_mean_r <= fit_level_r.mean;
    end
  end

  // ===========================================================================
  // Shadow port
  // ===========================================================================

  assign o_host_write_ready = !locked;
  assign o_load_grant       = serve_install;
  assign o_serve            = serve;

  // The host write valid comes late from the APB decode, so it gates the
  // tracker update last instead of through the serve decision.
  assign track_free         = i_track_write.valid && !locked && !staging_r && !wanted;
  assign o_track_applied    = track_free && !i_host_write.valid;

  // Sequencer first, then host and tracker. The tracker's offer is carried
  // whether or not it is applied, so that the flag reaches the table through
  // the valid bit alone.
  always_comb begin
    o_table_write = '0;
    if (transform_write.valid) begin
      o_table_write = transform_write;
    end else if (fit_write.valid && fitting) begin
      o_table_write = fit_write;
    end else if (i_profile_write.valid && profiling) begin
      o_table_write = i_profile_write;
    end else if (host_write_done) begin
      o_table_write = i_host_write;
    end else begin
      o_table_write       = i_track_write;
      o_table_write.valid = o_track_applied;
    end
  end

  // ===========================================================================
  // Bank control
  // ===========================================================================

  // New active bank fields by operation, and the shadow's after a LOAD. A
  // swap sets the refined bit, except that of a switch, which clears it,
  // and that of a fit, which keeps the bit of the bank it fits. The fitted
  // bit is 1 without a swap, because a 0 clears both banks' bits.
  always_comb begin
    o_table_ctrl             = '0;
    o_table_ctrl.swap        = swap;
    o_table_ctrl.prefetch    = serve_switch;
    o_table_ctrl.install     = serve_install;
    o_table_ctrl.epoch       = i_table_info.active_epoch + 1'b1;
    o_table_ctrl.copy        = copy;
    o_table_ctrl.shadow_meta = profile_load_done;
    o_table_ctrl.mode        = i_table_info.active_mode;
    o_table_ctrl.l           = i_table_info.active_l;
    o_table_ctrl.profile     = i_table_info.active_profile;
    o_table_ctrl.level       = i_table_info.active_level;
    o_table_ctrl.refined     = 1'b1;
    if (serve_switch) begin
      o_table_ctrl.mode    = i_profile_status.prefetch.meta.mode;
      o_table_ctrl.l       = i_profile_status.prefetch.meta.l;
      o_table_ctrl.profile = burst_request.switch_profile;
      o_table_ctrl.level   = i_profile_status.prefetch.meta.level;
      o_table_ctrl.refined = 1'b0;
    end else if (writing) begin
      o_table_ctrl.mode = mode_target;
      o_table_ctrl.l    = l_target;
    end else if (fitting) begin
      o_table_ctrl.level   = fit_level_r;
      o_table_ctrl.refined = i_table_info.active_refined;
    end else if (profiling) begin
      o_table_ctrl.mode    = i_profile_status.op_meta.mode;
      o_table_ctrl.l       = i_profile_status.op_meta.l;
      o_table_ctrl.profile = i_profile_status.op_profile;
      o_table_ctrl.level   = i_profile_status.op_meta.level;
    end else if (!serve_install) begin
      o_table_ctrl.mode    = i_table_info.shadow_mode;
      o_table_ctrl.l       = i_table_info.shadow_l;
      o_table_ctrl.profile = i_table_info.shadow_profile;
      o_table_ctrl.level   = i_table_info.shadow_level;
    end

    o_table_ctrl.fitted = i_table_info.active_fitted;
    if (serve_commit || serve_track) o_table_ctrl.fitted = i_table_info.shadow_fitted;
    if (fit_swap) o_table_ctrl.fitted = 1'b1;
    if (l_change_swap && mode_change) o_table_ctrl.fitted = 1'b0;
    if (!swap) o_table_ctrl.fitted = 1'b1;
    if (o_switch) o_table_ctrl.fitted = 1'b0;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // target mode ahead of the active mode until the swap
  assign o_target_mode  = writing ? mode_target : i_table_info.active_mode;
  assign o_mode_restart = mode_restart_r;

  assign o_save_valid   = acquired_r;

  // tracker reloaded at the copy of a switch, an install and an ended fit
  logic reload_kind;

  assign reload_kind            = kind_r == KIND_SWITCH || kind_r == KIND_INSTALL;
  assign o_track_reload         = copy && ((draining && reload_kind) || cutting);

  // pending from arrival to serve
  assign o_status.busy          = locked;
  assign o_status.locked        = locked;
  assign o_status.pend_commit   = want_commit;
  assign o_status.pend_l_change = want_l_change;
  assign o_status.pend_load     = want_install;
  assign o_status.pend_track    = want_track;
  assign o_status.staging       = staging_r;
  assign o_status.staging_lost  = staging_lost_r;
  assign o_status.acquired      = acquired_r;
  assign o_status.pend_switch   = burst_request.switch_pending;
  assign o_status.pend_fit      = want_fit || fit_at_switch;
  assign o_status.pend_profile  = want_profile || profiling;
  assign o_status.fit_gain      = fit_gain_r;
  assign o_status.fit_mean      = fit_mean_r;

  always_comb begin
    o_events                    = '0;
    o_events[IRQ_COMMIT_DONE]   = copy && draining && kind_r == KIND_COMMIT;
    o_events[IRQ_L_CHANGE_DONE] = copy && draining && kind_r == KIND_L_CHANGE;
    o_events[IRQ_TRAIN_DONE]    = copy && draining && kind_r == KIND_INSTALL;
    o_events[IRQ_TRACK_COMMIT]  = copy && draining && kind_r == KIND_TRACK;
    o_events[IRQ_STAGING_LOST]  = lose_staging;
    o_events[IRQ_BURST_LATE]    = o_burst_events.late;
    o_events[IRQ_CANCELLED]     = serve_switch && (writing || want_l_change);
    o_events[IRQ_PROFILE_DONE]  = profiling && i_profile_done;
    o_events[IRQ_FIT_DONE]      = copy && draining && kind_r == KIND_FIT;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  // A ready switch waits for a drain or a host profile operation, whichever
  // is longer at the build.
  localparam int SWITCH_WAIT_MAX = (COMMIT_BOUND > PROFILE_LOAD_BOUND) ? COMMIT_BOUND : PROFILE_LOAD_BOUND;

  logic [$clog2(BOUND_MAX+1)-1:0] busy_cycles_r;
  logic [$clog2(BOUND_MAX+1)-1:0] switch_wait_r;
  logic [$clog2(BOUND_MAX+1)-1:0] drain_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked) busy_cycles_r <= '0;
    else busy_cycles_r <= busy_cycles_r + 1'b1;

    if (!i_rst_n || !switch_ready || serve_switch) switch_wait_r <= '0;
    else switch_wait_r <= switch_wait_r + 1'b1;

    if (!i_rst_n || !switch_ready || serve_switch || !draining) drain_wait_r <= '0;
    else drain_wait_r <= drain_wait_r + 1'b1;
  end

  // one operation at a time
  a_one_operation :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {
        serve_switch,
        serve_l_change,
        serve_commit,
        serve_fit,
        serve_install,
        serve_profile,
        serve_track
      }
  ));

  a_serve_unlocked :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve && !serve_switch |-> !locked && !i_host_write.valid);

  a_unlock_by_copy :
  assert property (@(posedge i_clk) disable iff (in_reset)
      locked && !copy && !(profiling && i_profile_done) |=> locked);

  a_swap_copy_apart :
  assert property (@(posedge i_clk) disable iff (in_reset) !(swap && copy));

  a_busy_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) busy_cycles_r < $bits(
      busy_cycles_r
  )'(BOUND_MAX));

  a_host_wait_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_host_write.valid && locked |-> busy_cycles_r < $bits(
      busy_cycles_r
  )'(LOCK_BOUND - 1));

  // served when free and first in order
  a_serve_l_change_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      may_serve && want_l_change |-> serve_l_change);

  a_serve_commit_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      may_serve && !want_l_change && want_commit |-> serve_commit);

  a_serve_fit_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      may_serve && !want_l_change && !want_commit && want_fit |-> serve_fit);

  a_serve_install_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      may_serve && !want_l_change && !want_commit && !want_fit && want_install |-> serve_install);

  a_serve_track_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      may_serve && !want_l_change && !want_commit && !want_fit && !want_install
      && !(want_profile && profile_free) && want_track |-> serve_track);

  // operation bounds
  a_commit_unlock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_commit || serve_track |-> ##(COMMIT_BOUND - 1) locked ##1 !locked);

  a_copy_after_drain :
  assert property (@(posedge i_clk) disable iff (in_reset) swap |-> ##(D_DRAIN+1) copy);

  a_l_change_unlock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_l_change ##1 !serve_switch [* PATTERNS]
      |-> swap ##(D_DRAIN + 1) locked ##1 !locked);

  // training install: result written and swapped in the serve cycle, then
  // the drain of a commit with the tracker reloaded at the copy
  a_install_unlock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_install |-> swap && o_table_ctrl.install && o_load_grant
      ##(D_DRAIN + 1) copy && o_events[IRQ_TRAIN_DONE] && o_track_reload
      ##1 !locked);

  a_install_fields :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_install |-> o_table_ctrl.mode == i_table_info.active_mode
      && o_table_ctrl.l == i_table_info.active_l
      && o_table_ctrl.profile == i_table_info.active_profile);

  a_install_acquires :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_install |=> acquired_r);

  a_fit_unlock :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_fit ##1 (!serve_switch && !flag) [* FIT_SWAP]
      |-> swap && fit_last ##(D_DRAIN + 1) copy && o_events[IRQ_FIT_DONE] ##1 !locked);

  a_fit_first_write :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_fit ##1 (!serve_switch && !flag) [* FIT_FIRST_WRITE]
      |-> o_table_write.valid && o_table_write.src == SRC_SEQUENCER
      && o_table_write.pattern == '0);

  // A switch served in the cycle after the flag replaces the cut's copy.
  a_fit_end :
  assert property (@(posedge i_clk) disable iff (in_reset)
      fit_end && !serve_switch |-> !swap ##1 (copy || serve_switch));

  a_cut_unlock :
  assert property (@(posedge i_clk) disable iff (in_reset) cutting && copy |=> !locked);

  a_profile_load_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_profile && o_profile_cmd.op == PROFILE_LOAD
      |=> locked [* PROFILE_LOAD_BOUND - 1] ##1 !locked);

  a_profile_save_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_profile && o_profile_cmd.op == PROFILE_SAVE
      |=> locked [* PROFILE_SAVE_BOUND - 1] ##1 !locked);

  a_profile_set_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_profile && o_profile_cmd.op == PROFILE_SET
      |=> locked [* PROFILE_SET_BOUND - 1] ##1 !locked);

  // burst switch
  a_switch_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
      switch_ready && !draining && !profiling |-> serve_switch);

  a_switch_not_in_drain :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_switch |-> !draining && !profiling);

  a_switch_swaps :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_switch |-> swap && o_table_ctrl.prefetch && o_switch
      ##(D_DRAIN + 1) copy && o_track_reload ##1 !locked);

  a_switch_wait_drain :
  assert property (@(posedge i_clk) disable iff (in_reset) drain_wait_r < $bits(
      drain_wait_r
  )'(COMMIT_BOUND));

  a_switch_wait :
  assert property (@(posedge i_clk) disable iff (in_reset) switch_wait_r < $bits(
      switch_wait_r
  )'(SWITCH_WAIT_MAX + 1));

  a_save_with_swap :
  assert property (@(posedge i_clk) disable iff (in_reset) o_save |-> serve_switch && swap);

  // refined bit of the new active bank: set by a commit, an L or mode
  // change and a training load, cleared by a switch, kept by a fit
  a_refined_set :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_commit || serve_track || l_change_swap || serve_install
      |-> swap && o_table_ctrl.refined);

  a_refined_switch :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_switch |-> swap && !o_table_ctrl.refined);

  a_refined_fit :
  assert property (@(posedge i_clk) disable iff (in_reset)
      fit_swap |-> swap && o_table_ctrl.refined == i_table_info.active_refined);

  // fitted bit: set by a fit, cleared by every switch and a mode change,
  // taken from the shadow by a commit and kept by an L change or install
  a_fitted_rule :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_table_ctrl.fitted == (!o_switch && (!swap || fit_swap
      || ((serve_commit || serve_track) ? i_table_info.shadow_fitted
      : i_table_info.active_fitted && !(l_change_swap && mode_change)))));

  a_abandon :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_switch |-> !serve_install && o_events[IRQ_CANCELLED] == (writing || want_l_change));

  a_switch_cancels :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_switch |=> !pend_commit_r && !pend_l_change_r && !staging_r);

  // shadow port: one writer a cycle, carried whole
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {
        transform_write.valid,
        fit_write.valid && fitting,
        i_profile_write.valid && profiling,
        host_write_done,
        o_track_applied
      }
  ));

  a_sequencer_writes_locked :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_table_write.valid && o_table_write.src == SRC_SEQUENCER |-> locked);

  a_host_writes_unlocked :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_table_write.valid && o_table_write.src == SRC_HOST |-> !locked);

  a_track_applied_rule :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_track_applied == (i_track_write.valid && !locked && !host_write_done && !staging_r
          && !serve));

  a_port_host :
  assert property (@(posedge i_clk) disable iff (in_reset)
      host_write_done |-> o_table_write == i_host_write);

  a_port_track :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_track_applied |-> o_table_write == i_track_write);

  // host staging
  a_staging_no_track :
  assert property (@(posedge i_clk) disable iff (in_reset)
      staging_r |-> !pend_track_r && !serve_track);

  a_host_write_stages :
  assert property (@(posedge i_clk) disable iff (in_reset)
      host_write_done && !serve_switch |=> staging_r && !pend_track_r);

  a_staging_lost :
  assert property (@(posedge i_clk) disable iff (in_reset)
      lose_staging |=> staging_lost_r && !staging_r && !pend_commit_r);

  // mode change
  logic mode_unacquired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_unacquired_r <= 1'b0;
    end else if (l_change_swap && mode_change) begin
      mode_unacquired_r <= 1'b1;
    end else if (serve_commit || serve_install || serve_switch) begin
      mode_unacquired_r <= 1'b0;
    end
  end

  a_mode_change_unacquired :
  assert property (@(posedge i_clk) disable iff (in_reset) mode_unacquired_r |-> !acquired_r);

  a_mode_change_cancels_commit :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_mode_change |=> !pend_commit_r);

  a_l_change_target_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      l_change_swap |-> o_table_ctrl.mode == o_target_mode);

  a_idle_target_mode :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !locked |-> o_target_mode == i_table_info.active_mode);

  a_mode_restart :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_mode_change |=> o_mode_restart);

  a_mode_restart_only :
  assert property (@(posedge i_clk) disable iff (in_reset) o_mode_restart |-> $past(
      serve_mode_change
  ));

  a_reset_state :
  assert property (@(posedge i_clk)
      !i_rst_n |=> phase_r == PHASE_IDLE && count_r == '0 && !pend_commit_r && !pend_l_change_r
      && !pend_track_r && !staging_r && !acquired_r);
`endif

endmodule
