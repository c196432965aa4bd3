// =============================================================================
// burst_proof.sv : burst switch, level fit and profile RAM, proof harness
// =============================================================================

module burst_proof
  import eru_pkg::*;
  import top_harness_pkg::*;
  import burst_spec_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input top_inputs_t                         i_top,
    // picks the row of the data assertions
    input logic        [$clog2(SPEC_ROWS)-1:0] i_pick_row
);

  localparam int AGE_W = 8;
  localparam int ROW_W = $clog2(SPEC_ROWS);

  typedef logic [RAM_DATA_W-1:0] row_t;

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  top_harness u_harness (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_top  (i_top)
  );

  // Nets of the top read by the properties
  cfg_t                             cfg;
  host_req_t                        host_req;
  table_write_t                     host_write;
  table_write_t                     table_write;
  table_ctrl_t                      ctrl;
  table_info_t                      info;
  table_t          [           1:0] banks;
  reconf_status_t                   status;
  profile_status_t                  store;
  profile_cmd_t                     command;
  irq_t                             events;
  logic                             flag;
  profile_tag_t                     burst_profile;
  logic                             serve;
  logic                             serve_switch;
  logic                             serve_fit;
  logic                             serve_profile;
  logic                             save;
  logic                             ram_enable;
  logic                             ram_write;
  logic            [RAM_ADDR_W-1:0] ram_addr;
  row_t                             ram_wdata;

  assign cfg           = u_harness.u_top.cfg;
  assign host_req      = u_harness.u_top.host_req;
  assign host_write    = u_harness.u_top.host_write;
  assign table_write   = u_harness.u_top.table_write;
  assign ctrl          = u_harness.u_top.table_ctrl;
  assign info          = u_harness.u_top.table_info;
  assign banks         = u_harness.u_top.banks;
  assign status        = u_harness.u_top.reconf_status;
  assign store         = u_harness.u_top.profile_status;
  assign command       = u_harness.u_top.profile_cmd;
  assign events        = u_harness.u_top.events;
  assign flag          = u_harness.u_top.word_flag;
  assign burst_profile = u_harness.u_top.burst_profile;
  assign serve         = u_harness.u_top.serve;
  assign serve_switch  = u_harness.u_top.u_reconf.serve_switch;
  assign serve_fit     = u_harness.u_top.u_reconf.serve_fit;
  assign serve_profile = u_harness.u_top.u_reconf.serve_profile;
  assign save          = u_harness.u_top.save;
  assign ram_enable    = u_harness.u_top.u_profile.u_ram.i_enable;
  assign ram_write     = u_harness.u_top.u_profile.u_ram.i_write;
  assign ram_addr      = u_harness.u_top.u_profile.u_ram.i_addr;
  assign ram_wdata     = u_harness.u_top.u_profile.u_ram.i_wdata;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic             first_r = 1'b1;
  logic             rst_n;
  logic             pend_profile_r;
  logic [ROW_W-1:0] pick_row_r;

  // The units take the reset from a register of the top, one cycle after
  // the port, so the harness is reset and its checks are held off by that
  // register. It holds no value in the first cycle.
  assign rst_n = u_harness.u_top.rst_n_r && !first_r;

  always_ff @(posedge i_clk) begin
    first_r        <= 1'b0;
    pend_profile_r <= rst_n && status.pend_profile;
    pick_row_r     <= i_pick_row;
  end

  // The register file and the ingress are cut, so BURST_CTRL, every host
  // request, the flag and the level result are free in every cycle, and so
  // are the announcements at the port. The register file refuses a
  // PROFILE_CMD operation while PEND_PROFILE reads 1 and a SET or an L_NEXT
  // whose mode and L are not an allowed pair, and its shadow write names its
  // own source.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (l_allowed(cfg.next_mode, cfg.next_l));
    assume (host_write.src == SRC_HOST);
    if (host_req.profile_op != PROFILE_NONE) assume (!pend_profile_r);
    if (host_req.profile_op == PROFILE_SET) begin
      assume (l_allowed(host_req.profile_mode, host_req.profile_l));
    end
    if (!first_r) assume (i_pick_row == pick_row_r);
  end

`ifdef BURST_REACH
  // The cover tasks hold off the requests that no cover needs, which keeps
  // their search short. The proof task makes no such assumption.
  always_comb begin
    assume (!u_harness.u_top.load_request && !u_harness.u_top.track_request && !host_write.valid);
    assume (!host_req.l_change && !host_req.retrain && !host_req.staging_clear);
    assume (cfg.burst_enable && cfg.burst_level && cfg.burst_save);
    assume (host_req.profile_op != PROFILE_SET && host_req.profile_index[PROFILE_W-1:1] == '0);
    assume (i_top.burst_next_profile[PROFILE_W-1:1] == '0);
  end
`endif

  // ===========================================================================
  // Checker tracking
  // ===========================================================================

  // The tracking of the checker that the top binds in the simulators
  logic             draining;
  logic             profile_running;
  logic             pending;
  logic             ready;
  logic             switching;
  logic             fitting;
  logic             fit_end;
  logic             fit_writing;
  logic [AGE_W-1:0] switch_age;
  logic [AGE_W-1:0] fit_age;
  logic [AGE_W-1:0] wait_now;

  assign draining        = u_harness.u_top.u_burst_check.draining;
  assign profile_running = u_harness.u_top.u_burst_check.profile_running;
  assign pending         = u_harness.u_top.u_burst_check.pending;
  assign ready           = u_harness.u_top.u_burst_check.ready;
  assign switching       = u_harness.u_top.u_burst_check.switching;
  assign fitting         = u_harness.u_top.u_burst_check.fitting;
  assign fit_end         = u_harness.u_top.u_burst_check.fit_end;
  assign fit_writing     = u_harness.u_top.u_burst_check.fit_writing;
  assign switch_age      = u_harness.u_top.u_burst_check.switch_age_r;
  assign fit_age         = u_harness.u_top.u_burst_check.fit_age_r;
  assign wait_now        = u_harness.u_top.u_burst_check.wait_now;

  // ===========================================================================
  // Properties: switch
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // served only pending and ready, swapping in its prefetch bank
      if (serve_switch) begin
        a_switch_ready : assert (ready);
        a_switch_swap :
        assert (ctrl.swap && ctrl.prefetch && ctrl.profile == u_harness.u_top.u_burst_check.target);
      end
      if (u_harness.u_top.u_burst_check.same_profile) begin
        a_same_profile : assert (!serve_switch && !ctrl.prefetch);
      end

      // BUSY to s + 37, the copy with the tracker's reload in s + 37, and
      // nothing else served
      if (switching) begin
        a_switch_busy : assert (status.busy && !serve && !ctrl.swap);
        a_switch_copy : assert (ctrl.copy == (switch_age == AGE_W'(SPEC_COPY)));
        a_switch_reload :
        assert (u_harness.u_top.track_reload == (switch_age == AGE_W'(SPEC_COPY)));
      end
      if (switch_age == AGE_W'(SPEC_SWITCH)) a_switch_unlocked : assert (!status.busy);

      // a ready switch waits only for a drain or a host profile operation
      if (ready && !serve_switch) a_wait_reason : assert (draining || profile_running);
      a_wait_bound : assert (wait_now <= AGE_W'(SPEC_WAIT));
      if (u_harness.u_top.u_burst_check.pend_r) begin
        a_late_bound : assert (u_harness.u_top.u_burst_check.pend_age_r <= AGE_W'(SPEC_LATE));
      end
    end
  end

  // ===========================================================================
  // Properties: level fit
  // ===========================================================================

  logic seq_write;

  assign seq_write = table_write.valid && table_write.src == SRC_SEQUENCER;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (fitting && !fit_end) begin
        a_fit_busy : assert (status.busy && !serve);
        a_fit_write : assert (seq_write == fit_writing);
        if (fit_writing) begin
          a_fit_pattern :
          assert (table_write.pattern == pattern_t'(fit_age - AGE_W'(SPEC_FIT_FIRST)));
        end
        a_fit_swap : assert (ctrl.swap == (fit_age == AGE_W'(SPEC_FIT_SWAP)));
        a_fit_copy : assert (ctrl.copy == (fit_age == AGE_W'(SPEC_FIT_SWAP + SPEC_COPY)));
      end
      if (fit_end && !serve_switch) begin
        a_fit_end_write : assert (seq_write == (fit_age >= AGE_W'(SPEC_FIT_FIRST)) && !ctrl.swap);
      end
      a_fit_done_event :
      assert (events[IRQ_FIT_DONE] == (fitting && fit_age == AGE_W'(SPEC_FIT - 1)));
      if (fit_age == AGE_W'(SPEC_FIT)) a_fit_unlocked : assert (!status.busy);

      // an ended fit copies in the next cycle unless a switch takes the
      // shadow there, and unlocks in the cycle after
      if (u_harness.u_top.u_burst_check.cut_r) begin
        a_cut_copy : assert (status.busy && (ctrl.copy || serve_switch));
        a_cut_reload : assert (u_harness.u_top.track_reload == ctrl.copy);
      end
      if (u_harness.u_top.u_burst_check.cut_done_r) a_cut_unlocked : assert (!status.busy);

      // the level fit unit runs from the serve to the swap or the end
      a_fit_unit_busy :
      assert (u_harness.u_top.u_reconf.u_level_fit.busy_r
          == (fitting && fit_age <= AGE_W'(SPEC_FIT_SWAP)));
      a_fit_unit_writes :
      assert (u_harness.u_top.u_reconf.u_level_fit.o_write.valid == fit_writing);
    end
  end

  // ===========================================================================
  // Properties: host profile operations
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (profile_running) a_profile_busy : assert (status.busy && !serve);
      if (u_harness.u_top.u_burst_check.profile_end) a_profile_unlocked : assert (!status.busy);
    end
  end

  // ===========================================================================
  // Properties: RAM port
  // ===========================================================================

  logic save_on;
  logic host_save_on;
  logic load_on;
  logic fetching;
  logic ram_read;

  assign save_on      = u_harness.u_top.u_burst_check.save_on;
  assign host_save_on = u_harness.u_top.u_burst_check.host_save_on;
  assign load_on      = u_harness.u_top.u_burst_check.load_on;
  assign fetching     = u_harness.u_top.u_burst_check.fetching;
  assign ram_read     = ram_enable && !ram_write;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // one user at a time, and no access outside a user's cycles
      a_one_user : assert (u_harness.u_top.u_burst_check.users <= 3'd1);
      if (u_harness.u_top.u_burst_check.users == '0) a_port_idle : assert (!ram_enable);

      if (save_on) begin
        a_save_row :
        assert (ram_enable && ram_write && ram_addr == u_harness.u_top.u_burst_check.save_addr);
      end
      if (host_save_on) begin
        a_host_save_row :
        assert (ram_enable && ram_write
            && ram_addr == u_harness.u_top.u_burst_check.host_save_addr);
      end
      if (load_on && ram_enable) begin
        a_load_read :
        assert (!ram_write && !u_harness.u_top.u_burst_check.load_step[0]
            && ram_addr == u_harness.u_top.u_burst_check.load_addr);
      end
      if (fetching && ram_enable) begin
        a_fetch_read : assert (!ram_write && ram_addr == u_harness.u_top.u_burst_check.fetch_addr);
      end

      // the save ends before the copy of its switch
      if (ctrl.copy) a_save_before_copy : assert (!save_on);

      // no read of a profile while a write of it that was served earlier
      // runs, and none before its first write since reset
      if (ram_read) begin
        a_read_after_write :
        assert (!u_harness.u_top.u_burst_check.writing[u_harness.u_top.u_burst_check.read_profile]
            && u_harness.u_top.u_burst_check.written_r[u_harness.u_top.u_burst_check.read_profile]);
      end
      if (u_harness.u_top.u_profile.fetch_start) begin
        a_fetch_after_write :
        assert (!u_harness.u_top.u_burst_check.writing[u_harness.u_top.u_burst_check.fetch_index]);
      end
      if (u_harness.u_top.u_burst_check.load_serve) begin
        a_load_after_write : assert (!u_harness.u_top.u_burst_check.writing[command.index]);
      end
    end
  end

  // ===========================================================================
  // Properties: saved rows
  // ===========================================================================

  // The picked row of the outgoing bank in the serve cycle of a save, and
  // of the shadow in that of a host SAVE. Every row may be the picked one.
  row_t save_pick_r;
  row_t host_save_pick_r;

  always_ff @(posedge i_clk) begin
    if (save) save_pick_r <= banks[info.bank][2*i_pick_row+:2];
    if (u_harness.u_top.u_burst_check.host_save_serve) begin
      host_save_pick_r <= banks[!info.bank][2*i_pick_row+:2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (save_on && u_harness.u_top.u_burst_check.save_row == AGE_W'(pick_row_r)) begin
        a_save_data : assert (ram_wdata == save_pick_r);
      end
      if (host_save_on && u_harness.u_top.u_burst_check.host_save_row == AGE_W'(pick_row_r)) begin
        a_host_save_data : assert (ram_wdata == host_save_pick_r);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // A switch that waited for a host profile operation and for a drain is
  // served, each wait reaches its longest, a late switch is served at the
  // bound, a fit runs to its unlock and another is ended by a flag, a host
  // LOAD reads a row, and a profile is read back after a save.
  logic waited_host_r;
  logic waited_drain_r;
  logic saved_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || flag) begin
      waited_host_r  <= 1'b0;
      waited_drain_r <= 1'b0;
    end else if (pending) begin
      waited_host_r  <= waited_host_r || profile_running;
      waited_drain_r <= waited_drain_r || draining;
    end
    if (!rst_n) saved_r <= 1'b0;
    else if (u_harness.u_top.u_burst_check.save_age_r == AGE_W'(SPEC_SAVE)) saved_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      c_switch_after_both : cover (serve_switch && waited_host_r && waited_drain_r);
      c_wait_drain : cover (wait_now == AGE_W'(SPEC_COPY));
      c_wait_host : cover (ready && !draining && wait_now == AGE_W'(SPEC_PROFILE_LOAD - 1));
      c_late :
      cover (serve_switch && u_harness.u_top.u_burst_check.pend_r
          && u_harness.u_top.u_burst_check.pend_age_r == AGE_W'(SPEC_LATE));
      c_fit_done : cover (events[IRQ_FIT_DONE]);
      c_fit_cut : cover (u_harness.u_top.u_burst_check.cut_done_r);
      c_read_after_save :
      cover (saved_r && u_harness.u_top.u_profile.fetch_start && ram_enable
          && u_harness.u_top.u_burst_check.fetch_index
          == u_harness.u_top.u_burst_check.save_index_r);
      c_load_read : cover (load_on && ram_enable);
    end
  end

endmodule
