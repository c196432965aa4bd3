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
    input  table_write_t          i_train_write,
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
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  i_flag,
    input  profile_tag_t          i_burst_profile,
    input  profile_status_t       i_profile_status,
    input  level_result_t         i_level,
    input  table_write_t          i_profile_write,
    input  logic                  i_profile_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  o_switch,
    output logic                  o_save,
    output logic                  o_save_valid,
    output profile_cmd_t          o_profile_cmd,
    output logic                  o_load_abandon,
    output logic                  o_track_reload,
    output burst_events_t         o_burst_events,
    output irq_t                  o_events
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SPAN_MAX = L_MAX - L_MIN;
  localparam int FAN = 2 ** SPAN_MAX;  // entries of the widest collapse
  localparam int PAIRS = FAN / 2;
  localparam int PAIR_W = REP_W + 1;
  localparam int SUM_W = REP_W + SPAN_MAX + 1;
  localparam int COPY_COUNT = D_DRAIN + 1;
  localparam int WRITE_MAX = (LOAD_SWAP > PATTERNS) ? LOAD_SWAP : PATTERNS;
  localparam int COUNT_MAX = (WRITE_MAX > COPY_COUNT) ? WRITE_MAX : COPY_COUNT;
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);
  localparam int BOUND_MAX = (LOAD_BOUND > L_CHANGE_BOUND) ? LOAD_BOUND : L_CHANGE_BOUND;

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_WRITE = 2'd1;
  localparam logic [1:0] PHASE_DRAIN = 2'd2;
  localparam logic [1:0] PHASE_LOAD = 2'd3;

  localparam logic [1:0] KIND_COMMIT = 2'd0;
  localparam logic [1:0] KIND_L_CHANGE = 2'd1;
  localparam logic [1:0] KIND_LOAD = 2'd2;
  localparam logic [1:0] KIND_TRACK = 2'd3;

  // Reset tables by mode and L, zero for refused pairs
  localparam int MODES = 2;
  localparam int L_CODES = 2 ** L_W;

  function automatic table_t [MODES-1:0][L_CODES-1:0] reset_tables();
    table_t [MODES-1:0][L_CODES-1:0] tables;
    for (int mode = 0; mode < MODES; mode++) begin
      for (int l = 0; l < L_CODES; l++) begin
        tables[mode][l] = '0;
        if (l_allowed(mode_t'(mode), l_t'(l)))
          tables[mode][l] = reset_table(mode_t'(mode), l_t'(l));
      end
    end
    return tables;
  endfunction

  localparam table_t [MODES-1:0][L_CODES-1:0] RESET_TABLES = reset_tables();

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [        1:0]                        phase_r;
  logic        [        1:0]                        phase_nxt;
  logic        [        1:0]                        kind_r;
  logic        [        1:0]                        kind_nxt;
  logic        [COUNT_W-1:0]                        count_r;
  logic        [COUNT_W-1:0]                        count_nxt;
  l_t                                               l_target_r;
  l_t                                               l_target_nxt;
  mode_t                                            mode_target_r;
  mode_t                                            mode_target_nxt;
  l_t                                               width_target_r;
  l_t                                               width_target_nxt;
  logic                                             mode_change_r;
  logic                                             mode_change_nxt;
  logic                                             mode_restart_r;
  logic                                             shrink_r;
  logic                                             shrink_nxt;
  logic                                             grow_r;
  logic                                             grow_nxt;
  l_t                                               span_r;
  l_t                                               span_nxt;

  logic                                             pend_commit_r;
  logic                                             pend_commit_nxt;
  logic                                             pend_l_change_r;
  logic                                             pend_l_change_nxt;
  logic                                             pend_track_r;
  logic                                             pend_track_nxt;
  logic                                             staging_r;
  logic                                             staging_nxt;
  logic                                             staging_lost_r;
  logic                                             staging_lost_nxt;
  logic                                             acquired_r;
  logic                                             acquired_nxt;

  logic signed [ PHASES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_r;
  entry_t                                           single_r;
  logic                                             seq_valid_r;
  logic                                             seq_valid_nxt;
  pattern_t                                         seq_pattern_r;
  pattern_t                                         seq_pattern_nxt;
  entry_t                                           seq_entry_r;
  entry_t                                           seq_entry_nxt;

  logic                                             locked;
  logic                                             loading;
  logic                                             writing;

  assign locked  = phase_r != PHASE_IDLE;
  assign loading = phase_r == PHASE_LOAD;
  assign writing = phase_r == PHASE_WRITE;

  // ===========================================================================
  // Requests and service order
  // ===========================================================================

  logic request_track;
  logic want_commit;
  logic want_l_change;
  logic want_load;
  logic want_track;
  logic may_serve;
  logic serve_commit;
  logic serve_l_change;
  logic serve_load;
  logic serve_track;
  logic serve;
  logic wanted;
  logic host_write_done;
  logic track_free;
  logic lose_staging;
  logic mode_change_now;
  logic serve_mode_change;
  logic swap;

  assign request_track = i_track_request && !staging_r;
  assign want_commit = pend_commit_r || i_host_req.commit;
  assign want_l_change = pend_l_change_r || i_host_req.l_change;
  assign want_track = pend_track_r || request_track;

  // The trainer holds its request to the serve cycle and drops it on a
  // RETRAIN, so the live request is served and no copy of it is kept.
  assign want_load = i_load_request;

  assign may_serve = !locked && !i_host_write.valid;
  assign serve_l_change = may_serve && want_l_change;
  assign serve_commit = may_serve && !want_l_change && want_commit;
  assign serve_load = may_serve && !want_l_change && !want_commit && want_load;
  assign serve_track = may_serve && !want_l_change && !want_commit && !want_load && want_track;
  assign serve = serve_l_change || serve_commit || serve_load || serve_track;
  assign wanted = want_l_change || want_commit || want_load || want_track;

  assign host_write_done = i_host_write.valid && !locked;
  assign lose_staging = staging_r && (serve_l_change || serve_load);
  assign mode_change_now = i_cfg.next_mode != i_table_info.active_mode;
  assign serve_mode_change = serve_l_change && mode_change_now;

  // Pending bits, a request in its kind's serve cycle kept for another
  always_comb begin
    pend_commit_nxt = serve_commit ? pend_commit_r && i_host_req.commit : want_commit;
    if (lose_staging || serve_mode_change) pend_commit_nxt = 1'b0;

    pend_l_change_nxt = serve_l_change ? pend_l_change_r && i_host_req.l_change : want_l_change;
    pend_track_nxt = serve_track ? pend_track_r && request_track : want_track;
    if (staging_nxt) pend_track_nxt = 1'b0;
  end

  // ===========================================================================
  // Staging and acquisition
  // ===========================================================================

  always_comb begin
    staging_nxt = staging_r || host_write_done;
    if (serve_commit || serve_l_change || serve_load) staging_nxt = 1'b0;

    staging_lost_nxt = staging_lost_r && !i_host_req.staging_clear;
    if (lose_staging) staging_lost_nxt = 1'b1;

    // A load acquires at its swap and a mode change drops it there, so that
    // no word decoded with an untrained table leaves unsquelched.
    acquired_nxt = acquired_r || serve_commit || (loading && swap);
    if (writing && swap && mode_change_r) acquired_nxt = 1'b0;
  end

  // ===========================================================================
  // L change transform
  // ===========================================================================

  // Each pattern takes two stages, the operand read with pair sums and then
  // the sum and rounding, yet is written in s+1+q. The read of pattern 0
  // therefore runs in every idle cycle, which is safe because its operands
  // are entries 0 upwards at any span and the active bank is stable in the
  // cycle before a serve.
  table_t active_bank;
  l_t     l_old;
  l_t     width_old;
  l_t     width_next;
  l_t     width_new;
  logic   shrink_now;
  logic   grow_now;
  l_t     span_now;
  logic   shrink;
  logic   grow;
  l_t     span;

  // pattern widths of both sides
  assign active_bank = i_banks[i_table_info.bank];
  assign l_old       = i_table_info.active_l;
  assign width_old   = pattern_width(i_table_info.active_mode, l_old);
  assign width_next  = pattern_width(i_cfg.next_mode, i_cfg.next_l);

  assign shrink_now  = !mode_change_now && width_next < width_old;
  assign grow_now    = !mode_change_now && width_next > width_old;
  assign span_now    = shrink_now ? width_old - width_next : grow_now ? width_next - width_old : '0;

  assign width_new   = writing ? width_target_r : width_next;
  assign shrink      = writing ? shrink_r : shrink_now;
  assign grow        = writing ? grow_r : grow_now;
  assign span        = writing ? span_r : span_now;

  // read stage
  pattern_t                                        read_pattern;
  logic                                            read_in_range;
  pattern_t    [   FAN-1:0]                        source;
  logic signed [PHASES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_nxt;
  entry_t                                          single_nxt;

  assign read_pattern  = writing ? count_r[PATTERN_W-1:0] + 1'b1 : PATTERN_W'(serve_l_change);
  assign read_in_range = (read_pattern >> width_new) == '0;

  always_comb begin
    for (int i = 0; i < FAN; i++) source[i] = (read_pattern << span) | PATTERN_W'(i);
    if (read_in_range && grow) source[0] = read_pattern >> span;
    else if (!(read_in_range && shrink)) source[0] = read_pattern;
  end

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int j = 0; j < PAIRS; j++) begin
        pair_nxt[phase][j] = PAIR_W'(active_bank[source[2*j]][phase])
            + PAIR_W'(active_bank[source[2*j+1]][phase]);
      end
      single_nxt[phase] = active_bank[source[0]][phase];
    end
  end

  // rounding stage
  pattern_t                pattern;
  logic                    in_range;
  logic                    collapse;
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] half;
  rep_t                    mean;
  logic                    reset_write;
  entry_t                  reset_value;

  assign pattern = writing ? count_r[PATTERN_W-1:0] : '0;
  assign in_range = (pattern >> width_target_r) == '0;
  assign collapse = in_range && shrink;
  assign half = (span == '0) ? '0 : SUM_W'(1) <<< (span - 1'b1);

  // mode change target, from L_NEXT in the serve cycle
  assign reset_write = writing ? mode_change_r : mode_change_now;
  assign reset_value = writing ? RESET_TABLES[mode_target_r][l_target_r][pattern]
                               : RESET_TABLES[i_cfg.next_mode][i_cfg.next_l][pattern];

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      sum = '0;
      for (int j = 0; j < PAIRS; j++) begin
        if (2 * j < (1 << span)) sum = sum + SUM_W'($signed(pair_r[phase][j]));
      end
      mean = rep_t'((sum + half) >>> span);
      seq_entry_nxt[phase] = reset_write ? reset_value[phase] : collapse ? mean : single_r[phase];
    end
  end

  assign seq_pattern_nxt = pattern;

  // ===========================================================================
  // Operation phases
  // ===========================================================================

  logic copy;
  logic writes_left;

  assign writes_left = writing && count_r < COUNT_W'(PATTERNS);
  assign swap = serve_commit || serve_track
      || (writing && count_r == COUNT_W'(PATTERNS))
      || (loading && count_r == COUNT_W'(LOAD_SWAP));
  assign copy = phase_r == PHASE_DRAIN && count_r == COUNT_W'(COPY_COUNT);
  assign seq_valid_nxt = serve_l_change || writes_left;

  always_comb begin
    phase_nxt        = phase_r;
    kind_nxt         = kind_r;
    count_nxt        = count_r + 1'b1;
    l_target_nxt     = l_target_r;
    mode_target_nxt  = mode_target_r;
    width_target_nxt = width_target_r;
    mode_change_nxt  = mode_change_r;
    shrink_nxt       = shrink_r;
    grow_nxt         = grow_r;
    span_nxt         = span_r;

    if (serve) begin
      count_nxt = COUNT_W'(1);
      if (serve_l_change) begin
        phase_nxt        = PHASE_WRITE;
        kind_nxt         = KIND_L_CHANGE;
        l_target_nxt     = i_cfg.next_l;
        mode_target_nxt  = i_cfg.next_mode;
        width_target_nxt = width_next;
        mode_change_nxt  = mode_change_now;
        shrink_nxt       = shrink_now;
        grow_nxt         = grow_now;
        span_nxt         = span_now;
      end else if (serve_load) begin
        phase_nxt = PHASE_LOAD;
        kind_nxt  = KIND_LOAD;
      end else begin
        phase_nxt = PHASE_DRAIN;
        kind_nxt  = serve_commit ? KIND_COMMIT : KIND_TRACK;
      end
    end else if (swap) begin
      phase_nxt = PHASE_DRAIN;
      count_nxt = COUNT_W'(1);
    end else if (copy) begin
      phase_nxt = PHASE_IDLE;
      count_nxt = '0;
    end else if (phase_r == PHASE_IDLE) begin
      count_nxt = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= PHASE_IDLE;
      pair_r          <= '0;
      single_r        <= '0;
      kind_r          <= KIND_COMMIT;
      count_r         <= '0;
      l_target_r      <= l_t'(L_MAX);
      mode_target_r   <= MODE_NRZ;
      width_target_r  <= l_t'(L_MAX + 1);
      mode_change_r   <= 1'b0;
      mode_restart_r  <= 1'b0;
      shrink_r        <= 1'b0;
      grow_r          <= 1'b0;
      span_r          <= '0;
      pend_commit_r   <= 1'b0;
      pend_l_change_r <= 1'b0;
      pend_track_r    <= 1'b0;
      staging_r       <= 1'b0;
      staging_lost_r  <= 1'b0;
      acquired_r      <= 1'b0;
      seq_valid_r     <= 1'b0;
      seq_pattern_r   <= '0;
      seq_entry_r     <= '0;
    end else begin
      phase_r         <= phase_nxt;
      pair_r          <= pair_nxt;
      single_r        <= single_nxt;
      kind_r          <= kind_nxt;
      count_r         <= count_nxt;
      l_target_r      <= l_target_nxt;
      mode_target_r   <= mode_target_nxt;
      width_target_r  <= width_target_nxt;
      mode_change_r   <= mode_change_nxt;
      mode_restart_r  <= serve_mode_change;
      shrink_r        <= shrink_nxt;
      grow_r          <= grow_nxt;
      span_r          <= span_nxt;
      pend_commit_r   <= pend_commit_nxt;
      pend_l_change_r <= pend_l_change_nxt;
      pend_track_r    <= pend_track_nxt;
      staging_r       <= staging_nxt;
      staging_lost_r  <= staging_lost_nxt;
      acquired_r      <= acquired_nxt;
      seq_valid_r     <= seq_valid_nxt;
      seq_pattern_r   <= seq_pattern_nxt;
      seq_entry_r     <= seq_entry_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_host_write_ready = !locked;
  assign o_load_grant = serve_load;
  assign o_serve = serve;
  // The host write valid comes late from the APB decode, so it gates the
  // tracker update last instead of through the serve decision.
  assign track_free = i_track_write.valid && !locked && !staging_r && !wanted;
  assign o_track_applied = track_free && !i_host_write.valid;

  // shadow port, sequencer first
  always_comb begin
    o_table_write = '0;
    if (seq_valid_r) begin
      o_table_write.valid   = 1'b1;
      o_table_write.src     = SRC_SEQUENCER;
      o_table_write.pattern = seq_pattern_r;
      o_table_write.entry   = seq_entry_r;
    end else if (i_train_write.valid && loading) begin
      o_table_write = i_train_write;
    end else if (host_write_done) begin
      o_table_write = i_host_write;
    end else if (o_track_applied) begin
      o_table_write = i_track_write;
    end
  end

  assign o_table_ctrl.swap        = swap;
  assign o_table_ctrl.epoch       = i_table_info.active_epoch + 1'b1;
  assign o_table_ctrl.mode        = writing ? mode_target_r : i_table_info.active_mode;
  assign o_table_ctrl.l           = writing ? l_target_r : i_table_info.active_l;
  assign o_table_ctrl.copy        = copy;
  assign o_switch                 = 1'b0;
  assign o_save                   = 1'b0;
  assign o_save_valid             = 1'b0;
  assign o_profile_cmd            = '0;
  assign o_load_abandon           = 1'b0;
  assign o_track_reload           = 1'b0;
  assign o_burst_events           = '0;
  assign o_table_ctrl.prefetch    = 1'b0;
  assign o_table_ctrl.shadow_meta = 1'b0;
  assign o_table_ctrl.profile     = i_table_info.active_profile;
  assign o_table_ctrl.level       = i_table_info.active_level;

  // target mode ahead of the active mode until the swap
  assign o_target_mode            = writing ? mode_target_r : i_table_info.active_mode;
  assign o_mode_restart           = mode_restart_r;

  assign o_status.busy            = locked;
  assign o_status.locked          = locked;
  // pending from arrival to serve
  assign o_status.pend_commit     = want_commit;
  assign o_status.pend_l_change   = want_l_change;
  assign o_status.pend_load       = want_load;
  assign o_status.pend_track      = want_track;
  assign o_status.staging         = staging_r;
  assign o_status.staging_lost    = staging_lost_r;
  assign o_status.acquired        = acquired_r;
  assign o_status.pend_switch     = 1'b0;
  assign o_status.pend_fit        = 1'b0;
  assign o_status.pend_profile    = 1'b0;
  assign o_status.fit_gain        = gain_t'(GAIN_ONE);
  assign o_status.fit_mean        = '0;

  always_comb begin
    o_events                    = '0;
    o_events[IRQ_COMMIT_DONE]   = copy && kind_r == KIND_COMMIT;
    o_events[IRQ_L_CHANGE_DONE] = copy && kind_r == KIND_L_CHANGE;
    o_events[IRQ_TRAIN_DONE]    = copy && kind_r == KIND_LOAD;
    o_events[IRQ_TRACK_COMMIT]  = copy && kind_r == KIND_TRACK;
    o_events[IRQ_STAGING_LOST]  = lose_staging;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [$clog2(BOUND_MAX+1)-1:0] busy_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cycles_r <= '0;
    end else if (locked) begin
      busy_cycles_r <= busy_cycles_r + 1'b1;
    end else begin
      busy_cycles_r <= '0;
    end
  end

  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {serve_commit, serve_l_change, serve_load, serve_track}
  ) && !(serve && locked));

  a_no_serve_in_host_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve |-> !i_host_write.valid);

  a_track_applied_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_track_applied == (i_track_write.valid && !locked && !host_write_done && !staging_r
          && !serve));

  a_sequencer_writes_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_valid_r |-> locked);

  a_host_writes_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_write.valid && o_table_write.src == SRC_HOST |-> !locked);

  a_swap_copy_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(swap && copy));

  a_busy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles_r < $bits(
      busy_cycles_r
  )'(BOUND_MAX));

  a_commit_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_commit |-> ##(COMMIT_BOUND - 1) locked ##1 !locked);

  a_l_change_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve_l_change |-> ##PATTERNS swap);

  a_l_change_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_l_change |-> ##(L_CHANGE_BOUND - 1) locked ##1 !locked);

  a_unlock_by_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked && !copy |=> locked);

  a_load_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve_load |-> ##LOAD_SWAP swap);

  a_load_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_load |-> ##(LOAD_BOUND - 1) locked ##1 !locked);

  a_train_writes_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train_write.valid |-> loading);

  a_track_writes_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_write.valid && o_table_write.src == SRC_TRACK |-> !locked && !staging_r && !serve);
  a_track_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_track |-> ##(COMMIT_BOUND - 1) locked ##1 !locked);

  a_copy_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> ##(D_DRAIN+1) copy);

  // served when free and first in order
  a_serve_l_change_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      may_serve && (pend_l_change_r || i_host_req.l_change) |-> serve_l_change);

  a_serve_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      may_serve && !want_l_change && (pend_commit_r || i_host_req.commit) |-> serve_commit);

  a_serve_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      may_serve && !want_l_change && !want_commit && i_load_request |-> serve_load);

  a_serve_track_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      may_serve && !want_l_change && !want_commit && !want_load
      && (pend_track_r || (i_track_request && !staging_r)) |-> serve_track);

  a_l_change_first_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_l_change |=> seq_valid_r && seq_pattern_r == '0);

  a_l_change_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_valid_r && seq_pattern_r != pattern_t'(PATTERNS - 1)
      |=> seq_valid_r && seq_pattern_r == $past(
      seq_pattern_r
  ) + 1'b1);

  a_load_first_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_load |-> ##LOAD_FIRST_WRITE o_table_write.valid && o_table_write.src == SRC_TRAIN
      && o_table_write.pattern == '0);

  logic     train_written;
  pattern_t train_pattern_r;

  assign train_written = o_table_write.valid && o_table_write.src == SRC_TRAIN;

  always_ff @(posedge i_clk) begin
    if (train_written) train_pattern_r <= o_table_write.pattern;
  end

  a_load_next_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      train_written && o_table_write.pattern != pattern_t'(PATTERNS - 1)
      |=> !train_written [* (LOAD_SLOT - 1)]
      ##1 train_written && o_table_write.pattern == train_pattern_r + 1'b1);

  // one writer a cycle, carried whole
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {seq_valid_r, i_train_write.valid && loading, host_write_done, o_track_applied}
  ));

  a_port_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_train_write.valid && loading |-> o_table_write == i_train_write);

  a_port_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_write_done |-> o_table_write == i_host_write);

  a_port_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_track_applied |-> o_table_write == i_track_write);

  a_host_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_write.valid && locked |-> busy_cycles_r < $bits(
      busy_cycles_r
  )'(LOAD_BOUND - 1));
  // host staging
  a_staging_no_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      staging_r |-> !pend_track_r && !serve_track);

  a_host_write_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_write_done |=> staging_r && !pend_track_r);

  a_staging_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lose_staging |=> staging_lost_r && !staging_r && !pend_commit_r);

  // mode change
  logic mode_unacquired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_unacquired_r <= 1'b0;
    end else if (writing && swap && mode_change_r) begin
      mode_unacquired_r <= 1'b1;
    end else if (serve_commit || (loading && swap)) begin
      mode_unacquired_r <= 1'b0;
    end
  end

  a_mode_change_unacquired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_unacquired_r |-> !acquired_r);

  a_mode_change_cancels_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve_mode_change |=> !pend_commit_r);

  a_swap_target_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap |-> o_table_ctrl.mode == o_target_mode);

  a_idle_target_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !locked |-> o_target_mode == i_table_info.active_mode);

  a_mode_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_mode_change |=> o_mode_restart && o_target_mode != i_table_info.active_mode);

  a_mode_restart_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_restart |-> $past(
      serve_mode_change
  ));

  a_mode_change_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_mode_change |-> ##PATTERNS swap && o_table_ctrl.mode != i_table_info.active_mode);

  a_mode_change_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_mode_change |-> ##(L_CHANGE_BOUND - 1) locked ##1 !locked);

  a_mode_change_writes_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_valid_r && mode_change_r |-> seq_entry_r == {
      reset_table_entry(
      mode_target_r, l_target_r, int'(seq_pattern_r), 1
  ), reset_table_entry(
      mode_target_r, l_target_r, int'(seq_pattern_r), 0
  )});
`endif

endmodule
