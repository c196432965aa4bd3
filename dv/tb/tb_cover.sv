// =============================================================================
// tb_cover.sv : cover points of the test plan
// =============================================================================

module tb_cover
  import eru_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_psel,
    input logic                      i_penable,
    input logic                      i_pwrite,
    input logic     [APB_ADDR_W-1:0] i_paddr,
    input logic     [APB_DATA_W-1:0] i_pwdata,
    input logic                      i_pready,
    input logic     [APB_DATA_W-1:0] i_prdata,
    input logic                      i_pslverr,
    input logic                      i_adc_valid,
    input logic                      i_adc_burst,
    input logic                      i_burst_next_valid,
    input profile_t                  i_burst_next_profile
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_WRITE = 2'd1;
  localparam logic [1:0] PHASE_DRAIN = 2'd2;

  // ===========================================================================
  // Reset history
  // ===========================================================================

  // Every flop starts random, so nothing counts before the first reset. A
  // reset then hits a phase or state when its first cycle finds the design
  // running.
  logic armed_r;
  logic running_r;
  logic live;
  logic reset_entry;
  logic after_reset;

  initial begin
    armed_r   = 1'b0;
    running_r = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) armed_r <= 1'b1;
    running_r <= armed_r && i_rst_n;
  end

  // The units take the reset from a register one cycle after the port, so
  // design events count only while that register is high as well
  assign live        = armed_r && i_rst_n && tb_top.u_dut.rst_n_r;
  assign reset_entry = running_r && !i_rst_n;
  assign after_reset = armed_r && !running_r && i_rst_n;

  // ===========================================================================
  // Design signals
  // ===========================================================================

  logic          tap_valid;
  squelch_t      squelch;
  l_t            tap_l;
  reconf_phase_t phase;
  logic          serve_commit;
  logic          serve_l_change;
  logic          serve_install;
  logic          serve_track;
  l_t            l_old;
  l_t            l_next;
  train_state_t  train_state;
  logic          retrain;
  logic          restart;
  logic          retrain_kept;
  mode_t         tap_mode;
  logic          tap_near_start;
  mode_t         mode_old;
  mode_t         mode_next;
  logic          mode_change;
  logic          mode_restart;

  assign tap_valid      = tb_top.u_dut.u_egress.o_tap.valid;
  assign squelch        = tb_top.u_dut.u_egress.o_tap.tag.squelch;
  assign tap_l          = tb_top.u_dut.u_egress.o_tap.tag.l;
  assign phase          = tb_top.u_dut.u_reconf.phase_r;
  assign serve_commit   = tb_top.u_dut.u_reconf.serve_commit;
  assign serve_l_change = tb_top.u_dut.u_reconf.serve_l_change;
  assign serve_install  = tb_top.u_dut.u_reconf.serve_install;
  assign serve_track    = tb_top.u_dut.u_reconf.serve_track;
  assign l_old          = tb_top.u_dut.u_reconf.i_table_info.active_l;
  assign l_next         = tb_top.u_dut.u_reconf.i_cfg.next_l;
  assign train_state    = tb_top.u_dut.u_train.state_r;
  assign retrain        = tb_top.u_dut.u_train.i_retrain;
  assign restart        = tb_top.u_dut.u_train.restart;
  assign retrain_kept   = tb_top.u_dut.u_train.retrain_kept;
  assign tap_mode       = tb_top.u_dut.u_egress.o_tap.tag.mode;
  assign tap_near_start = tb_top.u_dut.u_egress.o_tap.tag.tap_pos < SYMBOL_W'(L_MAX);
  assign mode_old       = tb_top.u_dut.u_reconf.i_table_info.active_mode;
  assign mode_next      = tb_top.u_dut.u_reconf.i_cfg.next_mode;
  assign mode_change    = serve_l_change && mode_next != mode_old;
  assign mode_restart   = tb_top.u_dut.u_train.i_mode_restart;

  // ===========================================================================
  // Squelch causes
  // ===========================================================================

  c_squelch_absent :
  cover property (@(posedge i_clk) live && tap_valid && squelch.absent);
  c_squelch_los :
  cover property (@(posedge i_clk) live && tap_valid && squelch.los);
  c_squelch_stuck :
  cover property (@(posedge i_clk) live && tap_valid && squelch.stuck);
  c_squelch_holdoff :
  cover property (@(posedge i_clk) live && tap_valid && squelch.holdoff);
  c_squelch_acquire :
  cover property (@(posedge i_clk) live && tap_valid && squelch.acquire);


  // ===========================================================================
  // Sequencer
  // ===========================================================================

  c_serve_commit :
  cover property (@(posedge i_clk) live && serve_commit);
  c_serve_l_change :
  cover property (@(posedge i_clk) live && serve_l_change);
  c_serve_install :
  cover property (@(posedge i_clk) live && serve_install);
  c_serve_track :
  cover property (@(posedge i_clk) live && serve_track);

  // requests that meet in one cycle
  c_meet_commit_l_change :
  cover property (@(posedge i_clk) live && serve_l_change && tb_top.u_dut.u_reconf.want_commit);
  c_meet_commit_retrain :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_reconf.i_host_req.commit && retrain);
  c_meet_install_staging :
  cover property (@(posedge i_clk) live && serve_install && tb_top.u_dut.u_reconf.staging_r);
  c_meet_track_first_write :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_reconf.i_track_request
      && tb_top.u_dut.u_reconf.host_write_done && !tb_top.u_dut.u_reconf.staging_r);

  // ===========================================================================
  // Memory length
  // ===========================================================================

  c_l_2 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_NRZ && tap_l == 3'd2);
  c_l_3 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_NRZ && tap_l == 3'd3);
  c_l_4 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_NRZ && tap_l == 3'd4);
  c_l_5 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_NRZ && tap_l == 3'd5);

  c_l_change_3_4 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd3 && l_next == 3'd4);
  c_l_change_3_5 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd3 && l_next == 3'd5);
  c_l_change_4_3 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd4 && l_next == 3'd3);
  c_l_change_4_5 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd4 && l_next == 3'd5);
  c_l_change_5_3 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd5 && l_next == 3'd3);
  c_l_change_5_4 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_NRZ
      && l_old == 3'd5 && l_next == 3'd4);

  // ===========================================================================
  // PAM4 mode
  // ===========================================================================

  c_pam4_l_1 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_PAM4 && tap_l == 3'd1);
  c_pam4_l_2 :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_PAM4 && tap_l == 3'd2);

  c_mode_change_nrz_pam4 :
  cover property (@(posedge i_clk) live && mode_change && mode_next == MODE_PAM4);
  c_mode_change_pam4_nrz :
  cover property (@(posedge i_clk) live && mode_change && mode_next == MODE_NRZ);
  c_pam4_l_change_2_1 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_PAM4
      && l_old == 3'd2 && l_next == 3'd1);
  c_pam4_l_change_1_2 :
  cover property (@(posedge i_clk) live && serve_l_change && !mode_change && mode_old == MODE_PAM4
      && l_old == 3'd1 && l_next == 3'd2);

  // a PAM4 tap whose pattern reaches into the word before
  c_pam4_tap_near_start :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_PAM4 && tap_near_start);
  c_pam4_tap_unused :
  cover property (@(posedge i_clk) live && tap_valid && tap_mode == MODE_PAM4
      && tb_top.u_dut.u_egress.o_tap.tag.tap_unused);

  c_meet_mode_change_commit :
  cover property (@(posedge i_clk) live && mode_change && tb_top.u_dut.u_reconf.want_commit);
  c_meet_mode_change_staging :
  cover property (@(posedge i_clk) live && mode_change && tb_top.u_dut.u_reconf.staging_r);

  c_mode_restart_lock :
  cover property (@(posedge i_clk) live && mode_restart && train_state == TRAIN_LOCK);
  c_mode_restart_accumulate :
  cover property (@(posedge i_clk) live && mode_restart && train_state == TRAIN_ACCUMULATE);
  c_mode_restart_load :
  cover property (@(posedge i_clk) live && mode_restart && train_state == TRAIN_LOAD);

  // ===========================================================================
  // Trainer
  // ===========================================================================

  c_train_lock :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.check.lock && !restart);
  c_train_timeout :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.check.timeout && !restart);
  c_train_unusable_word :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.drop
      && !tb_top.u_dut.u_train.word_usable_r && !restart);
  c_train_failed_group :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.check.group_failed && !restart);
  c_train_count_full :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.count_full && !restart);
  c_train_load_done :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_train.finish);

  c_retrain_idle :
  cover property (@(posedge i_clk) live && retrain && train_state == TRAIN_IDLE);
  c_retrain_lock :
  cover property (@(posedge i_clk) live && retrain && train_state == TRAIN_LOCK);
  c_retrain_accumulate :
  cover property (@(posedge i_clk) live && retrain && train_state == TRAIN_ACCUMULATE);
  c_retrain_load :
  cover property (@(posedge i_clk) live && retrain && train_state == TRAIN_LOAD && !retrain_kept);
  c_retrain_load_served :
  cover property (@(posedge i_clk) live && retrain_kept);

  // ===========================================================================
  // Window release
  // ===========================================================================

  c_release_hold_limit :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_window.release_limit);
  c_release_flush :
  cover property (@(posedge i_clk) live && tb_top.u_dut.u_window.release_flush);

  // ===========================================================================
  // Reset
  // ===========================================================================

  c_reset_phase_idle :
  cover property (@(posedge i_clk) reset_entry && phase == PHASE_IDLE);
  c_reset_phase_write :
  cover property (@(posedge i_clk) reset_entry && phase == PHASE_WRITE);
  c_reset_phase_drain :
  cover property (@(posedge i_clk) reset_entry && phase == PHASE_DRAIN);

  c_reset_train_idle :
  cover property (@(posedge i_clk) reset_entry && train_state == TRAIN_IDLE);
  c_reset_train_lock :
  cover property (@(posedge i_clk) reset_entry && train_state == TRAIN_LOCK);
  c_reset_train_accumulate :
  cover property (@(posedge i_clk) reset_entry && train_state == TRAIN_ACCUMULATE);
  c_reset_train_load :
  cover property (@(posedge i_clk) reset_entry && train_state == TRAIN_LOAD);

  // APB setup in the first cycle after reset
  c_apb_read_after_reset :
  cover property (@(posedge i_clk) after_reset && i_psel && !i_penable && !i_pwrite);
  c_apb_write_after_reset :
  cover property (@(posedge i_clk) after_reset && i_psel && !i_penable && i_pwrite);

  // ===========================================================================
  // Burst mode
  // ===========================================================================

  localparam int KIND_COMMIT = 0;
  localparam int KIND_L_CHANGE = 1;
  localparam int KIND_MODE_CHANGE = 2;
  localparam int KIND_INSTALL = 3;
  localparam int KIND_SWITCH = 4;
  localparam int KIND_PROFILE = 5;
  localparam int KIND_FIT = 6;

  logic            flag_arrival;
  profile_tag_t    flag_profile;
  logic            serve_switch;
  logic            save;
  profile_status_t profile_status;
  profile_op_t     profile_op;
  logic            sequencer_busy;
  logic            apb_done;
  logic            apb_write_done;
  logic            apb_read_done;
  logic            announce;
  logic            flag_accept;
  int              kind_r;
  int              since_announce_r;
  profile_t        announced_r;

  assign flag_arrival   = tb_top.u_dut.u_profile.i_flag;
  assign flag_profile   = tb_top.u_dut.u_profile.o_burst_profile;
  assign serve_switch   = tb_top.u_dut.u_profile.i_switch;
  assign save           = tb_top.u_dut.u_profile.i_save;
  assign profile_status = tb_top.u_dut.u_profile.o_status;
  assign profile_op     = tb_top.u_dut.u_profile.i_cmd.op;
  assign sequencer_busy = tb_top.u_dut.u_reconf.o_status.busy;

  assign apb_done       = live && i_psel && i_penable && i_pready && !i_pslverr;
  assign apb_write_done = apb_done && i_pwrite;
  assign apb_read_done  = apb_done && !i_pwrite;
  assign announce       = live && i_burst_next_valid;
  assign flag_accept    = live && i_adc_valid && i_adc_burst;

  // Kind of the operation that the sequencer runs, taken in its serve
  // cycle. The level fit has no serve signal here, so an operation that no
  // other serve explains is taken for a fit.
  always @(posedge i_clk) begin
    if (!i_rst_n) kind_r <= KIND_COMMIT;
    else if (serve_switch) kind_r <= KIND_SWITCH;
    else if (phase == PHASE_IDLE) begin
      if (serve_l_change) kind_r <= mode_change ? KIND_MODE_CHANGE : KIND_L_CHANGE;
      else if (serve_install) kind_r <= KIND_INSTALL;
      else if (serve_commit || serve_track) kind_r <= KIND_COMMIT;
      else if (profile_op != PROFILE_NONE) kind_r <= KIND_PROFILE;
      else kind_r <= KIND_FIT;
    end
  end

  // Announcements taken at the ports since the last flagged word
  always @(posedge i_clk) begin
    if (!i_rst_n || flag_accept) since_announce_r <= -1;
    else if (announce) since_announce_r <= 0;
    else if (since_announce_r >= 0) since_announce_r <= since_announce_r + 1;
    if (announce) announced_r <= i_burst_next_profile;
  end

  // switches
  c_burst_switch_in_time :
  cover property (@(posedge i_clk) live && serve_switch && flag_arrival);
  c_burst_switch_late :
  cover property (@(posedge i_clk) live && serve_switch && !flag_arrival);
  c_burst_no_profile :
  cover property (@(posedge i_clk) live && flag_arrival && !flag_profile.valid);
  c_burst_flag_in_drain :
  cover property (@(posedge i_clk) live && flag_arrival && flag_profile.valid
      && phase == PHASE_DRAIN);
  c_burst_save :
  cover property (@(posedge i_clk) live && serve_switch && save);

  // a switch that abandons an operation before its swap
  c_burst_abandon_l_change :
  cover property (@(posedge i_clk) live && serve_switch && phase != PHASE_IDLE
      && phase != PHASE_DRAIN && kind_r == KIND_L_CHANGE);
  c_burst_abandon_mode_change :
  cover property (@(posedge i_clk) live && serve_switch && phase != PHASE_IDLE
      && phase != PHASE_DRAIN && kind_r == KIND_MODE_CHANGE);
  // a switch that outranks a waiting install request
  c_burst_switch_over_install :
  cover property (@(posedge i_clk) live && serve_switch && tb_top.u_dut.u_reconf.want_install);
  c_burst_abandon_fit :
  cover property (@(posedge i_clk) live && flag_arrival && sequencer_busy
      && phase != PHASE_DRAIN && kind_r == KIND_FIT);

  // announcements and prefetch
  c_prefetch_restart :
  cover property (@(posedge i_clk) announce && since_announce_r >= 0
      && since_announce_r < PREFETCH_LAT && i_burst_next_profile != announced_r);
  c_announce_queued :
  cover property (@(posedge i_clk) live && profile_status.queued);
  c_announce_with_flag :
  cover property (@(posedge i_clk) announce && flag_accept);

  // level fit gain at each end of its range, read from BURST_FIT
  c_fit_gain_min :
  cover property (@(posedge i_clk) apb_read_done && i_paddr == ADDR_BURST_FIT
      && i_prdata[BURST_FIT_GAIN_LSB+:GAIN_W] == GAIN_W'(GAIN_MIN));
  c_fit_gain_max :
  cover property (@(posedge i_clk) apb_read_done && i_paddr == ADDR_BURST_FIT
      && i_prdata[BURST_FIT_GAIN_LSB+:GAIN_W] == GAIN_W'(GAIN_MAX));

  // host profile operations taken at the bus
  c_profile_load :
  cover property (@(posedge i_clk) apb_write_done && i_paddr == ADDR_PROFILE_CMD
      && i_pwdata[PROFILE_CMD_OP_LSB+:2] == 2'(PROFILE_LOAD));
  c_profile_save :
  cover property (@(posedge i_clk) apb_write_done && i_paddr == ADDR_PROFILE_CMD
      && i_pwdata[PROFILE_CMD_OP_LSB+:2] == 2'(PROFILE_SAVE));
  c_profile_set :
  cover property (@(posedge i_clk) apb_write_done && i_paddr == ADDR_PROFILE_CMD
      && i_pwdata[PROFILE_CMD_OP_LSB+:2] == 2'(PROFILE_SET));

endmodule
