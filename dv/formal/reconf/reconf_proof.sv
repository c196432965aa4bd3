// =============================================================================
// reconf_proof.sv : reconfiguration bounds and install handshake, proof harness
// =============================================================================

module reconf_proof
  import eru_pkg::*;
  import top_harness_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input top_inputs_t i_top
);

  // ===========================================================================
  // Bounds of the specification
  // ===========================================================================

`ifdef ERU_REDUCED
  localparam int SPEC_COMMIT = 38;
  localparam int SPEC_L_CHANGE = 54;
  localparam int SPEC_INSTALL = 38;
  localparam int SPEC_DRAIN = 36;
`else
  localparam int SPEC_COMMIT = 42;
  localparam int SPEC_L_CHANGE = 106;
  localparam int SPEC_INSTALL = 42;
  localparam int SPEC_DRAIN = 40;
`endif

  // swap cycles counted from the serve cycle, the longest bound with burst
  // mode off
  localparam int SWAP_L_CHANGE = PATTERNS;
  localparam int AGE_W = $clog2(SPEC_L_CHANGE + 2);

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  top_harness #(
      .BURST_PORTS(1'b0)
  ) u_harness (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_top  (i_top)
  );

  // Nets of the top read by the properties
  host_req_t      host_req;
  table_write_t   host_write;
  table_write_t   table_write;
  table_ctrl_t    table_ctrl;
  reconf_status_t status;
  logic           serve;
  irq_t           events;
  logic           load_request;
  logic           load_grant;
  train_result_t  train_result;
  train_status_t  train_status;
  logic           track_request;

  assign host_req      = u_harness.u_top.host_req;
  assign host_write    = u_harness.u_top.host_write;
  assign table_write   = u_harness.u_top.table_write;
  assign table_ctrl    = u_harness.u_top.table_ctrl;
  assign status        = u_harness.u_top.reconf_status;
  assign serve         = u_harness.u_top.serve;
  assign events        = u_harness.u_top.events;
  assign load_request  = u_harness.u_top.load_request;
  assign load_grant    = u_harness.u_top.load_grant;
  assign train_result  = u_harness.u_top.train_result;
  assign train_status  = u_harness.u_top.train_status;
  assign track_request = u_harness.u_top.track_request;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // The register file's outputs are cut to free values. It accepts only an
  // allowed mode and L pair in L_NEXT, and its host shadow write names its
  // own source. Burst mode and host profile operations stay off.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (l_allowed(u_harness.u_top.cfg.next_mode, u_harness.u_top.cfg.next_l));
    assume (host_write.src == SRC_HOST);
    assume (!u_harness.u_top.cfg.burst_enable && !u_harness.u_top.word_flag);
    assume (host_req.profile_op == PROFILE_NONE);
  end

  // ===========================================================================
  // Operation in progress
  // ===========================================================================

  logic [3:0] served;
  reconf_kind_t serve_kind;

  assign served = {
    u_harness.u_top.u_reconf.serve_track,
    u_harness.u_top.u_reconf.serve_install,
    u_harness.u_top.u_reconf.serve_commit,
    u_harness.u_top.u_reconf.serve_l_change
  };
  logic                     operating_r;
  reconf_kind_t             kind_r;
  logic         [AGE_W-1:0] age_r;
  logic                     retrain_seen_r;
  logic         [AGE_W-1:0] bound;
  logic         [AGE_W-1:0] swap_age;

  always_comb begin
    serve_kind = KIND_COMMIT;
    if (u_harness.u_top.u_reconf.serve_l_change) serve_kind = KIND_L_CHANGE;
    if (u_harness.u_top.u_reconf.serve_install) serve_kind = KIND_INSTALL;
    if (u_harness.u_top.u_reconf.serve_track) serve_kind = KIND_TRACK;
  end

  always_comb begin
    case (kind_r)
      KIND_L_CHANGE: begin
        bound    = AGE_W'(SPEC_L_CHANGE);
        swap_age = AGE_W'(SWAP_L_CHANGE);
      end
      KIND_INSTALL: begin
        bound    = AGE_W'(SPEC_INSTALL);
        swap_age = '0;
      end
      default: begin
        bound    = AGE_W'(SPEC_COMMIT);
        swap_age = '0;
      end
    endcase
  end

  // Age 0 is the serve cycle. A RETRAIN that reaches the trainer from the
  // serve cycle of an install on is kept until the install's last busy
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operating_r    <= 1'b0;
      kind_r         <= KIND_COMMIT;
      age_r          <= '0;
      retrain_seen_r <= 1'b0;
    end else if (serve) begin
      operating_r    <= 1'b1;
      kind_r         <= serve_kind;
      age_r          <= AGE_W'(1);
      retrain_seen_r <= host_req.retrain;
    end else if (operating_r) begin
      age_r          <= age_r + 1'b1;
      retrain_seen_r <= retrain_seen_r || (host_req.retrain && age_r < bound);
      if (age_r == bound) operating_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties: one operation and its bound
  // ===========================================================================

  logic busy_end;

  assign busy_end = operating_r && age_r == bound;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      // no serve while an operation runs, one kind at a time
      a_serve_idle : assert (!(serve && operating_r && !busy_end));
      a_serve_one : assert ((served & (served - 1'b1)) == '0);
      a_serve_unlocked : assert (!(serve && status.busy));

      // BUSY from the end of the serve cycle to the bound, and no longer
      if (operating_r && age_r < bound) a_busy : assert (status.busy);
      if (busy_end) a_unlocked : assert (!status.busy);
      if (!operating_r) a_idle : assert (!status.busy);

      // swap, copy and the done event in their cycles
      // an install writes the result buffer and swaps in its serve cycle
      if (serve) begin
        a_serve_swap :
        assert (table_ctrl.swap == (serve_kind == KIND_COMMIT || serve_kind == KIND_TRACK
            || serve_kind == KIND_INSTALL));
        a_serve_install :
        assert (table_ctrl.install == (serve_kind == KIND_INSTALL) && load_grant == table_ctrl.install);
      end else begin
        a_install_at_serve : assert (!table_ctrl.install && !load_grant);
      end
      if (load_grant)
        a_install_result :
        assert (train_result.valid && train_result.mode == u_harness.u_top.table_info.active_mode
            && train_result.l == u_harness.u_top.table_info.active_l);
      if (operating_r && age_r < bound) begin
        a_swap : assert (table_ctrl.swap == (age_r == swap_age));
        a_copy : assert (table_ctrl.copy == (age_r == swap_age + AGE_W'(SPEC_DRAIN + 1)));
        a_done_event :
        assert (
            events[IRQ_COMMIT_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_COMMIT)
            && events[IRQ_L_CHANGE_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_L_CHANGE)
            && events[IRQ_TRAIN_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_INSTALL)
            && events[IRQ_TRACK_COMMIT] == (age_r == bound - 1'b1 && kind_r == KIND_TRACK));
      end
      if (!operating_r && !serve) begin
        a_idle_swap : assert (!table_ctrl.swap && !table_ctrl.copy);
      end
    end
  end

  // L change writes in s+1 .. s+PATTERNS in ascending order, and no other
  // operation of the continuous mode writes the port.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r && operating_r && age_r < bound) begin
      if (kind_r == KIND_L_CHANGE) begin
        a_l_change_write :
        assert ((table_write.valid && table_write.src == SRC_SEQUENCER)
            == (age_r <= AGE_W'(PATTERNS)));
        if (age_r <= AGE_W'(PATTERNS))
          a_l_change_pattern : assert (table_write.pattern == pattern_t'(age_r - 1'b1));
      end else begin
        a_sequencer_quiet : assert (!(table_write.valid && table_write.src == SRC_SEQUENCER));
      end
      a_train_quiet : assert (!(table_write.valid && table_write.src == SRC_TRAIN));
    end
  end

  // ===========================================================================
  // Properties: mode change
  // ===========================================================================

  // Every L change swaps in the mode and L that L_NEXT held in its serve
  // cycle. A mode change cancels the host commit pending at the end of its
  // serve cycle, leads the target mode from s + 1 to its swap, restarts
  // training in s + 1, swaps in the target mode and leaves ACQUIRED clear to
  // its unlock.
  logic  mode_change_r;
  mode_t mode_target_r;
  l_t    l_target_r;
  logic  commit_cut_r;
  logic  mode_operation;
  logic  restart_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_change_r <= 1'b0;
      mode_target_r <= MODE_NRZ;
      l_target_r    <= '0;
      commit_cut_r  <= 1'b0;
    end else if (serve) begin
      commit_cut_r <= status.pend_commit || host_req.commit;
      mode_change_r <= serve_kind == KIND_L_CHANGE
          && u_harness.u_top.cfg.next_mode != u_harness.u_top.table_info.active_mode;
      mode_target_r <= u_harness.u_top.cfg.next_mode;
      l_target_r <= u_harness.u_top.cfg.next_l;
    end
  end

  assign mode_operation = operating_r && age_r < bound && kind_r == KIND_L_CHANGE && mode_change_r;
  assign restart_due    = mode_operation && age_r == AGE_W'(1);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      a_mode_restart : assert (u_harness.u_top.mode_restart == restart_due);
      if (operating_r && kind_r == KIND_L_CHANGE && age_r == swap_age) begin
        a_l_change_target : assert (table_ctrl.mode == mode_target_r && table_ctrl.l == l_target_r);
      end
      if (!status.busy)
        a_target_idle :
        assert (u_harness.u_top.target_mode == u_harness.u_top.table_info.active_mode);
      if (mode_operation) begin
        if (age_r == AGE_W'(1))
          a_mode_commit_cancelled : assert (!status.pend_commit || host_req.commit);
        if (age_r <= swap_age)
          a_mode_target : assert (u_harness.u_top.target_mode == mode_target_r);
        if (age_r == swap_age)
          a_mode_swap : assert (table_ctrl.swap && table_ctrl.mode == mode_target_r);
        if (age_r > swap_age) a_mode_unacquired : assert (!status.acquired);
      end
    end
  end

  // ===========================================================================
  // Properties: pending requests
  // ===========================================================================

  // A request counts as pending from its arrival, and a host shadow write in
  // its access phase holds off every serve.
  logic want_l_change;
  logic want_commit;
  logic want_load;
  logic want_track;
  logic free;

  assign want_l_change = status.pend_l_change || host_req.l_change;
  assign want_commit   = status.pend_commit || host_req.commit;
  assign want_load     = load_request;
  assign want_track    = status.pend_track || (track_request && !status.staging);
  assign free          = !status.busy && !host_write.valid;

  logic [3:0] waiting;
  logic [3:0][AGE_W-1:0] wait_r;

  assign waiting[0] = want_l_change;
  assign waiting[1] = want_commit && !want_l_change;
  assign waiting[2] = want_load && !want_l_change && !want_commit;
  assign waiting[3] = want_track && !want_l_change && !want_commit && !want_load;

  always_ff @(posedge i_clk) begin
    for (int kind = 0; kind < 4; kind++) begin
      if (!i_rst_n || !waiting[kind] || served[kind] || host_write.valid) wait_r[kind] <= '0;
      else wait_r[kind] <= wait_r[kind] + 1'b1;
    end
  end

  // Served at once when unlocked, and never later than the longest bound.
  for (genvar kind = 0; kind < 4; kind++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r) begin
        if (waiting[kind] && free) a_served_when_free : assert (served[kind]);
        a_wait_bound : assert (wait_r[kind] <= AGE_W'(SPEC_L_CHANGE));
        h_wait : assert (wait_r[kind] <= (operating_r ? age_r : '0));
      end
    end
  end

  // A pending bit reads 1 from the cycle its request reaches the sequencer
  // to its serve cycle, both included. PEND_LOAD follows the live request,
  // so it reads 0 from the cycle after a RETRAIN withdraws it.
  logic load_waiting_r;

  always_ff @(posedge i_clk) load_waiting_r <= i_rst_n && load_request && !load_grant;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      a_grant_on_request : assert (!load_grant || load_request);
      a_pend_load : assert (status.pend_load == load_request);
      if (load_waiting_r && !load_request) a_pend_load_withdrawn : assert (!status.pend_load);
      if (host_req.commit) a_pend_commit_arrival : assert (status.pend_commit);
      if (host_req.l_change) a_pend_l_change_arrival : assert (status.pend_l_change);
      if (track_request && !status.staging) a_pend_track_arrival : assert (status.pend_track);
      if (served[0]) a_pend_l_change_served : assert (status.pend_l_change);
      if (served[1]) a_pend_commit_served : assert (status.pend_commit);
      if (served[2]) a_pend_load_served : assert (status.pend_load);
      if (served[3]) a_pend_track_served : assert (status.pend_track);
    end
  end

  // ===========================================================================
  // Properties: trainer handshake and RETRAIN
  // ===========================================================================

  logic retrain_waiting;
  logic retrain_waiting_r;

  assign retrain_waiting = host_req.retrain && load_request && !load_grant;

  always_ff @(posedge i_clk) retrain_waiting_r <= i_rst_n && retrain_waiting;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      // a RETRAIN while the request waits withdraws it at once
      if (retrain_waiting_r) begin
        a_retrain_withdraws : assert (!load_request && train_status.state == TRAIN_LOCK);
      end

      // the install runs to its end whatever RETRAIN does
      if (operating_r && kind_r == KIND_INSTALL && age_r < bound) begin
        a_load_holds : assert (train_status.state == TRAIN_LOAD && !load_request);
      end

      // after the install the trainer is idle and done, or restarted by a
      // RETRAIN
      if (busy_end && kind_r == KIND_INSTALL) begin
        if (retrain_seen_r)
          a_load_restart :
          assert (train_status.state == TRAIN_LOCK && !train_status.done);
          else a_load_finish : assert (train_status.state == TRAIN_IDLE && train_status.done);
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // These tie the sequencer's and the trainer's counters to the harness's
  // age, so that induction closes in a few steps. They are proved with the
  // rest and assumed by nothing.
  logic in_operation;
  logic in_install;
  logic before_swap;

  assign in_operation = operating_r && age_r < bound;
  assign in_install   = in_operation && kind_r == KIND_INSTALL;
  assign before_swap  = age_r <= swap_age;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      // burst mode stays off
      h_burst_off :
      assert (!u_harness.u_top.u_reconf.u_burst.switch_pend_r
          && !u_harness.u_top.u_reconf.u_burst.switched_r
          && !u_harness.u_top.u_reconf.u_burst.level_wait_r
          && !u_harness.u_top.u_reconf.u_burst.fit_pend_r
          && !u_harness.u_top.u_reconf.u_burst.profile_pend_r
          && u_harness.u_top.u_reconf.phase_r <= PHASE_DRAIN);
      h_age : assert (!operating_r || (age_r != '0 && age_r <= bound));
      if (in_operation) begin
        h_kind : assert (u_harness.u_top.u_reconf.kind_r == kind_r);
        if (kind_r == KIND_L_CHANGE && before_swap) begin
          h_write_phase :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_WRITE
              && u_harness.u_top.u_reconf.count_r == age_r);
        end else begin
          h_drain_phase :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_DRAIN
              && u_harness.u_top.u_reconf.count_r == age_r - swap_age);
        end
        if (kind_r == KIND_L_CHANGE) begin
          h_mode_change :
          assert (u_harness.u_top.u_reconf.u_transform.mode_change_r == mode_change_r
              && u_harness.u_top.u_reconf.u_transform.mode_target_r == mode_target_r
              && u_harness.u_top.u_reconf.u_transform.l_target_r == l_target_r);
        end
        h_sequencer_write :
        assert (u_harness.u_top.u_reconf.u_transform.seq_valid_r
            == (kind_r == KIND_L_CHANGE && age_r <= AGE_W'(PATTERNS)));
      end else begin
        h_idle_phase :
        assert (u_harness.u_top.u_reconf.phase_r == PHASE_IDLE
            && u_harness.u_top.u_reconf.count_r == '0
            && !u_harness.u_top.u_reconf.u_transform.seq_valid_r);
      end

      if (in_install) begin
        h_train_served :
        assert (u_harness.u_top.u_train.served_r
            && u_harness.u_top.u_train.retrain_pending_r == retrain_seen_r);
      end else begin
        h_train_rest :
        assert (!u_harness.u_top.u_train.served_r && !u_harness.u_top.u_train.retrain_pending_r);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // Every kind runs to its unlock, an install also with a RETRAIN during it, a
  // RETRAIN withdraws a waiting request, and a mode change with a host commit
  // pending at its serve runs to its unlock.
  for (genvar kind = 0; kind < 4; kind++) begin : g_reach
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !first_r) c_unlock : cover (busy_end && kind_r == 2'(kind));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      c_install_retrain : cover (busy_end && kind_r == KIND_INSTALL && retrain_seen_r);
      c_withdraw : cover (retrain_waiting_r);
      c_mode_change : cover (busy_end && kind_r == KIND_L_CHANGE && mode_change_r && commit_cut_r);
    end
  end

endmodule
