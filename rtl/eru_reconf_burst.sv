// =============================================================================
// eru_reconf_burst.sv : burst switch, level fit and profile requests
// =============================================================================

module eru_reconf_burst
  import eru_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // partly used
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t            i_cfg,
    input  host_req_t       i_host_req,
    input  table_info_t     i_table_info,
    input  profile_status_t i_profile_status,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            i_level_valid,
    input  logic            i_flag,
    input  profile_tag_t    i_burst_profile,
    input  burst_serve_t    i_serve,
    output burst_request_t  o_request,
    output logic            o_fit_at_switch,
    output logic            o_switch,
    output logic            o_save,
    output profile_cmd_t    o_profile_cmd,
    output burst_events_t   o_burst_events
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic         switch_pend_r;
  logic         switch_pend_nxt;
  profile_tag_t switch_profile_r;
  profile_tag_t switch_profile_nxt;
  logic         switched_r;
  logic         switched_nxt;
  logic         level_wait_r;
  logic         level_wait_nxt;
  logic         fit_pend_r;
  logic         fit_pend_nxt;
  logic         profile_pend_r;
  logic         profile_pend_nxt;
  profile_cmd_t profile_req_r;

  logic         serve_switch;
  logic         serve_fit;
  logic         serve_profile;

  assign serve_switch  = i_serve.burst_switch;
  assign serve_fit     = i_serve.fit;
  assign serve_profile = i_serve.profile;

  // ===========================================================================
  // Burst switch request
  // ===========================================================================

  // The flag and its burst's profile come from registers of the ingress and
  // the profile store, so the switch decision stays shallow.
  logic         flag;
  logic         flag_profile;
  logic         same_profile;
  logic         want_switch;
  profile_tag_t switch_target;
  logic         prefetch_ready;
  logic         switch_ready;
  logic         save_due;

  assign flag = i_flag;
  assign flag_profile = flag && i_burst_profile.valid;
  assign same_profile = flag_profile && i_burst_profile == i_table_info.active_profile;
  assign want_switch = (flag_profile && !same_profile) || (switch_pend_r && !flag);
  assign switch_target = flag ? i_burst_profile : switch_profile_r;
  assign prefetch_ready = i_profile_status.prefetch.complete
      && i_profile_status.prefetch.target == switch_target;
  assign switch_ready = want_switch && prefetch_ready;

  // A swapping switch saves the outgoing bank only when something other
  // than a level fit has changed it since its own switch.
  assign save_due = i_cfg.burst_save && i_table_info.active_profile.valid
      && i_table_info.active_refined;

  // ===========================================================================
  // Level fit and host profile requests
  // ===========================================================================

  logic level_now;
  logic fit_arrival;
  logic fit_at_switch;
  logic want_fit;
  logic profile_arrival;
  logic want_profile;

  assign level_now = i_level_valid && i_cfg.burst_level;
  assign fit_arrival = level_now && switched_r && !flag;
  assign fit_at_switch = serve_switch && !flag && (level_wait_r || level_now);
  assign want_fit = (fit_pend_r || fit_arrival) && !flag;
  assign profile_arrival = i_host_req.profile_op != PROFILE_NONE;
  assign want_profile = profile_pend_r || profile_arrival;

  // pending switch, fit and profile operation
  always_comb begin
    switch_pend_nxt    = want_switch && !serve_switch && i_cfg.burst_enable;
    switch_profile_nxt = switch_target;

    switched_nxt       = switched_r || serve_switch;
    if (flag) switched_nxt = same_profile || serve_switch;

    level_wait_nxt = level_wait_r || (i_level_valid && i_cfg.burst_level && want_switch);
    if (flag || serve_switch) level_wait_nxt = 1'b0;

    fit_pend_nxt = (want_fit && !serve_fit) || fit_at_switch;
    if (flag) fit_pend_nxt = 1'b0;

    profile_pend_nxt = want_profile && !serve_profile;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_pend_r    <= 1'b0;
      switch_profile_r <= '0;
      switched_r       <= 1'b0;
      level_wait_r     <= 1'b0;
      fit_pend_r       <= 1'b0;
      profile_pend_r   <= 1'b0;
    end else begin
      switch_pend_r    <= switch_pend_nxt;
      switch_profile_r <= switch_profile_nxt;
      switched_r       <= switched_nxt;
      level_wait_r     <= level_wait_nxt;
      fit_pend_r       <= fit_pend_nxt;
      profile_pend_r   <= profile_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_req_r <= '0;
    end else if (profile_arrival && !profile_pend_r) begin
      profile_req_r.op    <= i_host_req.profile_op;
      profile_req_r.index <= i_host_req.profile_index;
      profile_req_r.mode  <= i_host_req.profile_mode;
      profile_req_r.l     <= i_host_req.profile_l;
      profile_req_r.level <= '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_request.switch_ready   = switch_ready;
  assign o_request.switch_pending = flag_profile || (switch_pend_r && !flag);
  assign o_request.switch_profile = switch_target;
  assign o_request.fit            = want_fit;
  assign o_request.profile        = want_profile;
  assign o_request.profile_load   = profile_req_r.op == PROFILE_LOAD;
  assign o_fit_at_switch          = fit_at_switch;

  assign o_switch                 = serve_switch || same_profile;
  assign o_save                   = serve_switch && save_due;

  always_comb begin
    o_profile_cmd    = '0;
    o_profile_cmd.op = PROFILE_NONE;
    if (serve_profile) begin
      o_profile_cmd = profile_req_r;
      if (!profile_pend_r) begin
        o_profile_cmd.op    = i_host_req.profile_op;
        o_profile_cmd.index = i_host_req.profile_index;
        o_profile_cmd.mode  = i_host_req.profile_mode;
        o_profile_cmd.l     = i_host_req.profile_l;
      end
      o_profile_cmd.level = i_cfg.profile_level;
    end
  end

  assign o_burst_events.burst = flag;
  assign o_burst_events.late  = flag && !same_profile && !serve_switch;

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

  // a switch whose prefetch is complete is ready in its flag's cycle
  a_switch_ready_at_flag :
  assert property (@(posedge i_clk) disable iff (in_reset)
      flag_profile && !same_profile && prefetch_ready |-> switch_ready);

  a_same_profile :
  assert property (@(posedge i_clk) disable iff (in_reset)
      same_profile |-> o_switch && !switch_ready && !serve_switch);

  a_serve_ready :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_switch |-> switch_ready);

  // save only of a refined bank that holds a profile, with SAVE set
  a_save_rule :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_save == (serve_switch && i_cfg.burst_save && i_table_info.active_profile.valid
      && i_table_info.active_refined));

  a_switch_keeps_fit :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_switch |=> fit_pend_r == $past(
      fit_at_switch
  ));

  // a fit waits for its burst's switch
  a_fit_after_switch :
  assert property (@(posedge i_clk) disable iff (in_reset) fit_pend_r |-> switched_r);

  a_fit_served_wanted :
  assert property (@(posedge i_clk) disable iff (in_reset) serve_fit |-> want_fit);

  // a served host profile operation carries the op of its request
  a_profile_cmd_served :
  assert property (@(posedge i_clk) disable iff (in_reset)
      serve_profile |-> want_profile && o_profile_cmd.op != PROFILE_NONE);

  a_reset_state :
  assert property (@(posedge i_clk)
      !i_rst_n |=> !switch_pend_r && !switched_r && !level_wait_r && !fit_pend_r && !profile_pend_r);
`endif

endmodule
