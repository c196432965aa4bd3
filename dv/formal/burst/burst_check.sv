// =============================================================================
// burst_check.sv : burst switch, level fit and profile RAM checks
// =============================================================================

// Bound into the top level for the simulators. The proof harness
// instantiates it beside the top for its tracking, and states the same
// properties in the proof front end's form.
module burst_check
  import eru_pkg::*;
  import burst_spec_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_burst_enable,
    input logic                          i_flag,
    input profile_tag_t                  i_burst_profile,
    input table_info_t                   i_info,
    input table_t       [           1:0] i_banks,
    input table_ctrl_t                   i_ctrl,
    input table_write_t                  i_table_write,
    input logic                          i_busy,
    input logic                          i_prefetch_complete,
    input profile_tag_t                  i_prefetch_target,
    input profile_cmd_t                  i_command,
    input logic                          i_fit_done,
    input logic                          i_serve,
    input logic                          i_serve_switch,
    input logic                          i_serve_fit,
    input logic                          i_serve_profile,
    input logic                          i_save,
    input logic                          i_track_reload,
    input logic                          i_fit_busy,
    input logic                          i_fit_write,
    input logic                          i_fetch_start,
    input logic                          i_fetch_running,
    input profile_t                      i_fetch_start_index,
    input logic                          i_ram_enable,
    input logic                          i_ram_write,
    input logic         [RAM_ADDR_W-1:0] i_ram_addr,
    input logic         [RAM_DATA_W-1:0] i_ram_wdata
);

  localparam int AGE_W = 8;
  localparam int ROW_BITS = $clog2(SPEC_ROWS);

  typedef logic [RAM_DATA_W-1:0] row_t;

  function automatic row_t table_row(input table_t entries, input logic [AGE_W-1:0] row);
    return entries[2*row+:2];
  endfunction

  // ===========================================================================
  // Drain and host profile operation
  // ===========================================================================

  // A drain runs from the cycle after a swap to its copy cycle.
  logic [AGE_W-1:0] drain_r;
  logic             draining;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drain_r <= '0;
    else if (i_ctrl.swap) drain_r <= AGE_W'(1);
    else if (drain_r != '0 && drain_r < AGE_W'(SPEC_COPY)) drain_r <= drain_r + 1'b1;
    else drain_r <= '0;
  end

  assign draining = drain_r != '0;

  // A host profile operation served in h runs from h + 1 to its last busy
  // cycle.
  logic        [AGE_W-1:0] profile_age_r;
  profile_op_t             profile_op_r;
  logic        [AGE_W-1:0] profile_bound;
  logic                    profile_running;
  logic                    profile_end;

  always_comb begin
    case (profile_op_r)
      PROFILE_LOAD: profile_bound = AGE_W'(SPEC_PROFILE_LOAD);
      PROFILE_SAVE: profile_bound = AGE_W'(SPEC_PROFILE_SAVE);
      default:      profile_bound = AGE_W'(SPEC_PROFILE_SET);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_age_r <= '0;
      profile_op_r  <= PROFILE_NONE;
    end else if (i_serve_profile) begin
      profile_age_r <= AGE_W'(1);
      profile_op_r  <= i_command.op;
    end else if (profile_age_r != '0 && profile_age_r < profile_bound) begin
      profile_age_r <= profile_age_r + 1'b1;
    end else begin
      profile_age_r <= '0;
    end
  end

  assign profile_running = profile_age_r != '0 && profile_age_r < profile_bound;
  assign profile_end     = profile_age_r != '0 && profile_age_r == profile_bound;

  // ===========================================================================
  // Pending switch
  // ===========================================================================

  // A flag whose burst has a profile other than the active bank's makes a
  // switch pending until it is served, a later flag replaces it, or a cycle
  // with burst mode off drops it. It is ready once the prefetch bank is
  // complete with its profile.
  logic                     pend_r;
  profile_tag_t             pend_profile_r;
  logic         [AGE_W-1:0] pend_age_r;
  logic                     pending;
  profile_tag_t             target;
  logic                     ready;
  logic                     same_profile;

  assign same_profile = i_flag && i_burst_profile.valid && i_burst_profile == i_info.active_profile;
  assign pending = (i_flag && i_burst_profile.valid && !same_profile) || (pend_r && !i_flag);
  assign target = i_flag ? i_burst_profile : pend_profile_r;
  assign ready = pending && i_prefetch_complete && i_prefetch_target == target;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r         <= 1'b0;
      pend_profile_r <= '0;
      pend_age_r     <= '0;
    end else begin
      pend_r         <= pending && !i_serve_switch && i_burst_enable;
      pend_profile_r <= target;
      if (i_flag) pend_age_r <= AGE_W'(1);
      else if (pend_r && pend_age_r != '1) pend_age_r <= pend_age_r + 1'b1;
    end
  end

  // Cycles a ready switch has waited, this one included
  logic [AGE_W-1:0] wait_r;
  logic [AGE_W-1:0] wait_now;

  assign wait_now = (ready && !i_serve_switch) ? wait_r + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else if (wait_now != '1) wait_r <= wait_now;
  end

  // ===========================================================================
  // Switch and level fit in progress
  // ===========================================================================

  // Age 1 is the cycle after the serve.
  logic [AGE_W-1:0] switch_age_r;
  logic             switching;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) switch_age_r <= '0;
    else if (i_serve_switch) switch_age_r <= AGE_W'(1);
    else if (switch_age_r != '0 && switch_age_r < AGE_W'(SPEC_SWITCH))
      switch_age_r <= switch_age_r + 1'b1;
    else switch_age_r <= '0;
  end

  assign switching = switch_age_r != '0 && switch_age_r < AGE_W'(SPEC_SWITCH);

  // A flag or a switch before the fit has passed its swap cycle ends it.
  // Unless a switch is served in that cycle, the copy follows in the next.
  logic [AGE_W-1:0] fit_age_r;
  logic             fitting;
  logic             fit_end;
  logic             fit_writing;
  logic             cut_r;
  logic             cut_done_r;

  assign fitting = fit_age_r != '0 && fit_age_r < AGE_W'(SPEC_FIT);
  assign fit_end = fitting && fit_age_r <= AGE_W'(SPEC_FIT_SWAP) && (i_flag || i_serve_switch);
  assign fit_writing = fitting && fit_age_r >= AGE_W'(SPEC_FIT_FIRST)
      && fit_age_r <= AGE_W'(SPEC_FIT_SWAP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_age_r  <= '0;
      cut_r      <= 1'b0;
      cut_done_r <= 1'b0;
    end else begin
      cut_r      <= fit_end && !i_serve_switch;
      cut_done_r <= cut_r && !i_serve_switch;
      if (i_serve_fit) fit_age_r <= AGE_W'(1);
      else if (fitting && !fit_end) fit_age_r <= fit_age_r + 1'b1;
      else fit_age_r <= '0;
    end
  end

  // ===========================================================================
  // RAM port users
  // ===========================================================================

  // Save of a swapping switch: rows in s + 1 to s + ROWS, from the outgoing
  // bank as it was in s. Host SAVE: rows in h + 1 to h + ROWS from the
  // shadow as it was in h. Host LOAD: row i read in h + 1 + 2i. Prefetch:
  // row i read in p + i from the cycle p in which the store starts it.
  logic     [AGE_W-1:0] save_age_r;
  profile_t             save_index_r;
  table_t               save_bank_r;
  logic     [AGE_W-1:0] host_save_age_r;
  profile_t             host_save_index_r;
  table_t               host_save_bank_r;
  logic     [AGE_W-1:0] load_age_r;
  profile_t             load_index_r;
  logic                 host_save_serve;
  logic                 load_serve;

  assign host_save_serve = i_serve_profile && i_command.op == PROFILE_SAVE;
  assign load_serve      = i_serve_profile && i_command.op == PROFILE_LOAD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_age_r      <= '0;
      host_save_age_r <= '0;
      load_age_r      <= '0;
    end else begin
      if (i_save) save_age_r <= AGE_W'(1);
      else if (save_age_r != '0 && save_age_r < AGE_W'(SPEC_SAVE)) save_age_r <= save_age_r + 1'b1;
      else save_age_r <= '0;

      if (host_save_serve) host_save_age_r <= AGE_W'(1);
      else if (host_save_age_r != '0 && host_save_age_r < AGE_W'(SPEC_ROWS))
        host_save_age_r <= host_save_age_r + 1'b1;
      else host_save_age_r <= '0;

      if (load_serve) load_age_r <= AGE_W'(1);
      else if (load_age_r != '0 && load_age_r < AGE_W'(SPEC_LOAD_PORT))
        load_age_r <= load_age_r + 1'b1;
      else load_age_r <= '0;
    end
    if (i_save) begin
      save_index_r <= i_info.active_profile.index;
      save_bank_r  <= i_banks[i_info.bank];
    end
    if (host_save_serve) begin
      host_save_index_r <= i_command.index;
      host_save_bank_r  <= i_banks[!i_info.bank];
    end
    if (load_serve) load_index_r <= i_command.index;
  end

  logic                 fetching;
  logic     [AGE_W-1:0] fetch_row_r;
  profile_t             fetch_index_r;
  logic     [AGE_W-1:0] fetch_row;
  profile_t             fetch_index;

  assign fetching    = i_fetch_start || i_fetch_running;
  assign fetch_row   = i_fetch_start ? '0 : fetch_row_r;
  assign fetch_index = i_fetch_start ? i_fetch_start_index : fetch_index_r;

  always_ff @(posedge i_clk) begin
    fetch_row_r   <= fetch_row + 1'b1;
    fetch_index_r <= fetch_index;
  end

  logic                 save_on;
  logic                 host_save_on;
  logic                 load_on;
  logic     [      2:0] users;
  logic     [AGE_W-1:0] save_row;
  logic     [AGE_W-1:0] host_save_row;
  logic     [AGE_W-1:0] load_step;
  profile_t             read_profile;
  logic                 ram_read;

  assign save_on       = save_age_r != '0;
  assign host_save_on  = host_save_age_r != '0;
  assign load_on       = load_age_r != '0;
  assign users         = 3'(save_on) + 3'(host_save_on) + 3'(load_on) + 3'(fetching);
  assign save_row      = save_age_r - 1'b1;
  assign host_save_row = host_save_age_r - 1'b1;
  assign load_step     = load_age_r - 1'b1;
  assign read_profile  = profile_t'(i_ram_addr >> ROW_BITS);
  assign ram_read      = i_ram_enable && !i_ram_write;

  // Profiles whose write has been served and has not ended, and profiles
  // written since reset
  logic [PROFILES-1:0] writing;
  logic [PROFILES-1:0] written_r;

  always_comb begin
    writing = '0;
    if (i_save) writing[i_info.active_profile.index] = 1'b1;
    if (save_on) writing[save_index_r] = 1'b1;
    if (host_save_serve) writing[i_command.index] = 1'b1;
    if (host_save_on) writing[host_save_index_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (save_age_r == AGE_W'(SPEC_SAVE)) written_r[save_index_r] <= 1'b1;
      if (host_save_age_r == AGE_W'(SPEC_ROWS)) written_r[host_save_index_r] <= 1'b1;
    end
  end

  // Row addresses and data expected by the users
  logic [RAM_ADDR_W-1:0] save_addr;
  logic [RAM_ADDR_W-1:0] host_save_addr;
  logic [RAM_ADDR_W-1:0] load_addr;
  logic [RAM_ADDR_W-1:0] fetch_addr;
  row_t                  save_data;
  row_t                  host_save_data;

  assign save_addr      = RAM_ADDR_W'({save_index_r, save_row[ROW_BITS-1:0]});
  assign host_save_addr = RAM_ADDR_W'({host_save_index_r, host_save_row[ROW_BITS-1:0]});
  assign load_addr      = RAM_ADDR_W'({load_index_r, load_step[ROW_BITS:1]});
  assign fetch_addr     = RAM_ADDR_W'({fetch_index, fetch_row[ROW_BITS-1:0]});
  assign save_data      = table_row(save_bank_r, save_row);
  assign host_save_data = table_row(host_save_bank_r, host_save_row);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef FORMAL

  default clocking @(posedge i_clk);
  endclocking

  // Switch
  a_switch_ready :
  assert property (disable iff (!i_rst_n) i_serve_switch |-> ready);

  a_switch_swap :
  assert property (disable iff (!i_rst_n)
      i_serve_switch |-> i_ctrl.swap && i_ctrl.prefetch && i_ctrl.profile == target);

  a_same_profile :
  assert property (disable iff (!i_rst_n) same_profile |-> !i_serve_switch && !i_ctrl.prefetch);

  a_switch_bound :
  assert property (disable iff (!i_rst_n)
      i_serve_switch |=> (i_busy && !i_serve && !i_ctrl.swap && !i_ctrl.copy && !i_track_reload)
      [* SPEC_COPY - 1] ##1 (i_busy && !i_serve && i_ctrl.copy && i_track_reload) ##1 !i_busy);

  a_wait_reason :
  assert property (disable iff (!i_rst_n) ready && !i_serve_switch |-> draining || profile_running);

  a_wait_bound :
  assert property (disable iff (!i_rst_n) wait_now <= AGE_W'(SPEC_WAIT));

  a_late_bound :
  assert property (disable iff (!i_rst_n) pend_r |-> pend_age_r <= AGE_W'(SPEC_LATE));

  // Level fit
  a_fit_bound :
  assert property (disable iff (!i_rst_n)
      i_serve_fit ##1 !(i_flag || i_serve_switch) [* SPEC_FIT_SWAP] |-> i_ctrl.swap ##SPEC_COPY
      i_ctrl.copy && i_fit_done ##1 !i_busy);

  a_fit_busy :
  assert property (disable iff (!i_rst_n) fitting && !fit_end |-> i_busy && !i_serve);

  a_fit_write :
  assert property (disable iff (!i_rst_n)
      fitting && !fit_end |-> (i_table_write.valid && i_table_write.src == SRC_SEQUENCER) == fit_writing
      && (!fit_writing || i_table_write.pattern == pattern_t'(fit_age_r - AGE_W'(SPEC_FIT_FIRST))));

  a_fit_swap_copy :
  assert property (disable iff (!i_rst_n)
      fitting && !fit_end |-> i_ctrl.swap == (fit_age_r == AGE_W'(SPEC_FIT_SWAP))
      && i_ctrl.copy == (fit_age_r == AGE_W'(SPEC_FIT_SWAP + SPEC_COPY)));

  a_fit_end_write :
  assert property (disable iff (!i_rst_n)
      fit_end && !i_serve_switch |-> !i_ctrl.swap
      && (i_table_write.valid && i_table_write.src == SRC_SEQUENCER) == (fit_age_r >= AGE_W'(SPEC_FIT_FIRST)));

  a_fit_done_event :
  assert property (disable iff (!i_rst_n)
      i_fit_done == (fitting && fit_age_r == AGE_W'(SPEC_FIT - 1)));

  a_fit_cut :
  assert property (disable iff (!i_rst_n)
      fit_end && !i_serve_switch |=> i_busy && (i_ctrl.copy || i_serve_switch)
      && i_track_reload == i_ctrl.copy ##1 (!i_busy || $past(
      i_serve_switch
  )));

  a_fit_unit :
  assert property (disable iff (!i_rst_n)
      i_fit_busy == (fitting && fit_age_r <= AGE_W'(SPEC_FIT_SWAP)) && i_fit_write == fit_writing);

  // Host profile operations
  a_profile_busy :
  assert property (disable iff (!i_rst_n) profile_running |-> i_busy && !i_serve);

  a_profile_unlocked :
  assert property (disable iff (!i_rst_n) profile_end |-> !i_busy);

  // RAM port
  a_one_user :
  assert property (disable iff (!i_rst_n) users <= 3'd1);

  a_port_idle :
  assert property (disable iff (!i_rst_n) users == '0 |-> !i_ram_enable);

  a_save_row :
  assert property (disable iff (!i_rst_n)
      save_on |-> i_ram_enable && i_ram_write && i_ram_addr == save_addr && i_ram_wdata == save_data);

  a_host_save_row :
  assert property (disable iff (!i_rst_n)
      host_save_on |-> i_ram_enable && i_ram_write && i_ram_addr == host_save_addr
      && i_ram_wdata == host_save_data);

  a_load_read :
  assert property (disable iff (!i_rst_n)
      load_on && i_ram_enable |-> !i_ram_write && !load_step[0] && i_ram_addr == load_addr);

  a_fetch_read :
  assert property (disable iff (!i_rst_n)
      fetching && i_ram_enable |-> !i_ram_write && i_ram_addr == fetch_addr);

  a_save_before_copy :
  assert property (disable iff (!i_rst_n) i_save |-> ##SPEC_SAVE save_on ##1 !save_on [* SPEC_COPY - SPEC_SAVE - 1] ##1 i_ctrl.copy);

  a_read_after_write :
  assert property (disable iff (!i_rst_n)
      ram_read |-> !writing[read_profile] && written_r[read_profile]);

  a_fetch_after_write :
  assert property (disable iff (!i_rst_n) i_fetch_start |-> !writing[fetch_index]);

  a_load_after_write :
  assert property (disable iff (!i_rst_n) load_serve |-> !writing[i_command.index]);

  // Reach
  logic waited_host_r;
  logic waited_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flag) begin
      waited_host_r  <= 1'b0;
      waited_drain_r <= 1'b0;
    end else if (pending) begin
      waited_host_r  <= waited_host_r || profile_running;
      waited_drain_r <= waited_drain_r || draining;
    end
  end

  c_switch_served :
  cover property (disable iff (!i_rst_n) i_serve_switch);

  c_switch_waited :
  cover property (disable iff (!i_rst_n) i_serve_switch && (waited_host_r || waited_drain_r));

  c_fit_done :
  cover property (disable iff (!i_rst_n) i_fit_done);

  c_save :
  cover property (disable iff (!i_rst_n) save_on);

`endif

endmodule

bind eru_top burst_check u_burst_check (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n_r),
    .i_burst_enable     (cfg.burst_enable),
    .i_flag             (word_flag),
    .i_burst_profile    (burst_profile),
    .i_info             (table_info),
    .i_banks            (banks),
    .i_ctrl             (table_ctrl),
    .i_table_write      (table_write),
    .i_busy             (reconf_status.busy),
    .i_prefetch_complete(profile_status.prefetch.complete),
    .i_prefetch_target  (profile_status.prefetch.target),
    .i_command          (profile_cmd),
    .i_fit_done         (events[IRQ_FIT_DONE]),
    .i_serve            (serve),
    .i_serve_switch     (u_reconf.serve_switch),
    .i_serve_fit        (u_reconf.serve_fit),
    .i_serve_profile    (u_reconf.serve_profile),
    .i_save             (save),
    .i_track_reload     (track_reload),
    .i_fit_busy         (u_reconf.u_level_fit.busy_r),
    .i_fit_write        (u_reconf.u_level_fit.o_write.valid),
    .i_fetch_start      (u_profile.fetch_start),
    .i_fetch_running    (u_profile.fetch_r),
    .i_fetch_start_index(u_profile.fetch_start_index),
    .i_ram_enable       (u_profile.u_ram.i_enable),
    .i_ram_write        (u_profile.u_ram.i_write),
    .i_ram_addr         (u_profile.u_ram.i_addr),
    .i_ram_wdata        (u_profile.u_ram.i_wdata)
);
