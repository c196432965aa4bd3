// =============================================================================
// reconf_proof.sv : reconfiguration bounds and install handshake, proof harness
// =============================================================================

module reconf_proof
  import eru_pkg::*;
  import top_harness_pkg::*;
  import burst_spec_pkg::*;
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
`else
  localparam int SPEC_COMMIT = 42;
  localparam int SPEC_L_CHANGE = 106;
  localparam int SPEC_INSTALL = 42;
`endif

  // The level fit is the longest operation. Ages that no operation reaches
  // stand for a swap or copy that does not come.
  localparam int AGE_W = $clog2(SPEC_FIT + 2);
  localparam logic [AGE_W-1:0] NEVER = '1;

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  top_harness u_harness (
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
  logic           flag;
  logic           switch_ready;
  logic           profile_free;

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
  assign flag          = u_harness.u_top.word_flag;
  assign switch_ready  = u_harness.u_top.u_reconf.switch_ready;
  assign profile_free  = !u_harness.u_top.profile_status.ram_busy;

  // The units take the reset from a register of the top, one cycle after
  // the port, so the harness is reset and its checks are held off by that
  // register. It holds no value in the first cycle.
  logic first_r = 1'b1;
  logic rst_n;

  assign rst_n = u_harness.u_top.rst_n_r && !first_r;

  // ===========================================================================
  // Operation in progress
  // ===========================================================================

  logic         [6:0] served;
  logic               serve_switch;
  reconf_kind_t       serve_kind;

  assign served = {
    u_harness.u_top.u_reconf.serve_profile,
    u_harness.u_top.u_reconf.serve_fit,
    u_harness.u_top.u_reconf.serve_switch,
    u_harness.u_top.u_reconf.serve_track,
    u_harness.u_top.u_reconf.serve_install,
    u_harness.u_top.u_reconf.serve_commit,
    u_harness.u_top.u_reconf.serve_l_change
  };
  assign serve_switch = u_harness.u_top.u_reconf.serve_switch;

  always_comb begin
    serve_kind = KIND_COMMIT;
    if (served[0]) serve_kind = KIND_L_CHANGE;
    if (served[2]) serve_kind = KIND_INSTALL;
    if (served[3]) serve_kind = KIND_TRACK;
    if (served[4]) serve_kind = KIND_SWITCH;
    if (served[5]) serve_kind = KIND_FIT;
    if (served[6]) serve_kind = KIND_PROFILE;
  end

  logic                     operating_r;
  reconf_kind_t             kind_r;
  logic         [AGE_W-1:0] age_r;
  logic                     retrain_seen_r;
  profile_op_t              profile_op_r;
  logic                     cut_r;
  logic         [AGE_W-1:0] cut_age_r;
  logic                     abandoned_r;
  logic         [AGE_W-1:0] bound;
  logic         [AGE_W-1:0] swap_age;
  logic         [AGE_W-1:0] copy_age;

  // Bound, swap and copy age of the running kind. A level fit ended by a
  // flag copies in the next cycle and unlocks in the one after.
  always_comb begin
    swap_age = '0;
    copy_age = AGE_W'(SPEC_COPY);
    case (kind_r)
      KIND_L_CHANGE: begin
        bound    = AGE_W'(SPEC_L_CHANGE);
        swap_age = AGE_W'(SPEC_PATTERNS);
        copy_age = AGE_W'(SPEC_PATTERNS + SPEC_COPY);
      end
      KIND_INSTALL: bound = AGE_W'(SPEC_INSTALL);
      KIND_SWITCH:  bound = AGE_W'(SPEC_SWITCH);
      KIND_FIT: begin
        bound    = AGE_W'(SPEC_FIT);
        swap_age = AGE_W'(SPEC_FIT_SWAP);
        copy_age = AGE_W'(SPEC_FIT_SWAP + SPEC_COPY);
      end
      KIND_PROFILE: begin
        swap_age = NEVER;
        copy_age = NEVER;
        case (profile_op_r)
          PROFILE_LOAD: bound = AGE_W'(SPEC_PROFILE_LOAD);
          PROFILE_SAVE: bound = AGE_W'(SPEC_PROFILE_SAVE);
          default:      bound = AGE_W'(SPEC_PROFILE_SET);
        endcase
      end
      default:      bound = AGE_W'(SPEC_COMMIT);
    endcase
    if (cut_r) begin
      bound    = cut_age_r + AGE_W'(2);
      swap_age = NEVER;
      copy_age = cut_age_r + AGE_W'(1);
    end
  end

  logic in_operation;
  logic busy_end;
  logic abandon;
  logic fit_cut;

  assign in_operation = operating_r && age_r < bound;
  assign busy_end = operating_r && age_r == bound;

  // A switch abandons an L change or a level fit that has not passed its
  // swap cycle, and a fit that a flag has ended. A flag ends a fit up to
  // its swap cycle.
  assign abandon = serve_switch && in_operation
      && (cut_r || ((kind_r == KIND_L_CHANGE || kind_r == KIND_FIT) && age_r <= swap_age));
  assign fit_cut = in_operation && kind_r == KIND_FIT && !cut_r && age_r <= swap_age && flag
      && !serve_switch;

  // Age 0 is the serve cycle. A RETRAIN that reaches the trainer from the
  // serve cycle of an install on is kept until the install's last busy
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      operating_r    <= 1'b0;
      kind_r         <= KIND_COMMIT;
      age_r          <= '0;
      retrain_seen_r <= 1'b0;
      profile_op_r   <= PROFILE_NONE;
      cut_r          <= 1'b0;
      cut_age_r      <= '0;
    end else if (serve) begin
      operating_r    <= 1'b1;
      kind_r         <= serve_kind;
      age_r          <= AGE_W'(1);
      retrain_seen_r <= host_req.retrain;
      profile_op_r   <= u_harness.u_top.profile_cmd.op;
      cut_r          <= 1'b0;
    end else if (operating_r) begin
      age_r          <= age_r + 1'b1;
      retrain_seen_r <= retrain_seen_r || (host_req.retrain && age_r < bound);
      if (age_r == bound) begin
        operating_r <= 1'b0;
        cut_r       <= 1'b0;
      end
      if (fit_cut) begin
        cut_r     <= 1'b1;
        cut_age_r <= age_r;
      end
    end
  end

  always_ff @(posedge i_clk) abandoned_r <= rst_n && abandon;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic pend_profile_r;

  always_ff @(posedge i_clk) begin
    first_r        <= 1'b0;
    pend_profile_r <= rst_n && status.pend_profile;
  end

  // The register file's outputs are cut to free values, BURST_CTRL among
  // them. It accepts only an allowed mode and L pair in L_NEXT and in a SET,
  // refuses a PROFILE_CMD operation while PEND_PROFILE reads 1, and its host
  // shadow write names its own source. The profile store is a black box,
  // and its done comes in the last busy cycle of a host profile operation,
  // as the burst proof shows of the real store.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (l_allowed(u_harness.u_top.cfg.next_mode, u_harness.u_top.cfg.next_l));
    assume (host_write.src == SRC_HOST);
    if (host_req.profile_op != PROFILE_NONE) assume (!pend_profile_r);
    if (host_req.profile_op == PROFILE_SET) begin
      assume (l_allowed(host_req.profile_mode, host_req.profile_l));
    end
    assume (u_harness.u_top.profile_done
        == (in_operation && kind_r == KIND_PROFILE && age_r == bound - 1'b1));
  end

  // ===========================================================================
  // Properties: one operation and its bound
  // ===========================================================================

  logic seq_write;

  assign seq_write = table_write.valid && table_write.src == SRC_SEQUENCER;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // no serve while an operation runs, except a switch that abandons it
      if (serve && in_operation) a_serve_idle : assert (abandon);
      a_serve_one : assert ((served & (served - 1'b1)) == '0);
      if (serve && status.busy) a_serve_unlocked : assert (serve_switch);
      if (in_operation && kind_r == KIND_INSTALL) a_install_kept : assert (!serve_switch);

      // BUSY from the end of the serve cycle to the bound, and no longer
      if (in_operation) a_busy : assert (status.busy);
      if (busy_end) a_unlocked : assert (!status.busy);
      if (!operating_r) a_idle : assert (!status.busy);

      // swap, copy and the done event in their cycles
      // an install writes the result buffer and swaps in its serve cycle
      if (serve) begin
        a_serve_swap :
        assert (table_ctrl.swap == (serve_kind == KIND_COMMIT || serve_kind == KIND_TRACK
            || serve_kind == KIND_INSTALL || serve_kind == KIND_SWITCH));
        a_serve_install :
        assert (table_ctrl.install == (serve_kind == KIND_INSTALL) && load_grant == table_ctrl.install);
      end else begin
        a_install_at_serve : assert (!table_ctrl.install && !load_grant);
      end
      if (load_grant)
        a_install_result :
        assert (train_result.valid && train_result.mode == u_harness.u_top.table_info.active_mode
            && train_result.l == u_harness.u_top.table_info.active_l);
      if (in_operation && !serve_switch) begin
        a_swap : assert (table_ctrl.swap == (age_r == swap_age && !fit_cut));
        a_copy : assert (table_ctrl.copy == (age_r == copy_age));
      end
      if (in_operation) begin
        a_done_event :
        assert (
            events[IRQ_COMMIT_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_COMMIT)
            && events[IRQ_L_CHANGE_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_L_CHANGE)
            && events[IRQ_TRAIN_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_INSTALL)
            && events[IRQ_TRACK_COMMIT] == (age_r == bound - 1'b1 && kind_r == KIND_TRACK)
            && events[IRQ_FIT_DONE] == (age_r == bound - 1'b1 && kind_r == KIND_FIT && !cut_r));
      end else begin
        a_idle_done :
        assert (!events[IRQ_COMMIT_DONE] && !events[IRQ_L_CHANGE_DONE] && !events[IRQ_TRAIN_DONE]
            && !events[IRQ_TRACK_COMMIT] && !events[IRQ_FIT_DONE]);
      end
      if (!operating_r && !serve) begin
        a_idle_swap : assert (!table_ctrl.swap && !table_ctrl.copy);
      end
    end
  end

  // L change writes in s+1 .. s+PATTERNS in ascending order, and no other
  // operation of the sequencer's own writes the port. The level fit and the
  // host profile operations write from units that this proof cuts.
  always_ff @(posedge i_clk) begin
    if (rst_n && in_operation) begin
      if (kind_r == KIND_L_CHANGE) begin
        a_l_change_write : assert (seq_write == (age_r <= AGE_W'(SPEC_PATTERNS)));
        if (age_r <= AGE_W'(SPEC_PATTERNS))
          a_l_change_pattern : assert (table_write.pattern == pattern_t'(age_r - 1'b1));
      end else if (kind_r != KIND_FIT && kind_r != KIND_PROFILE) begin
        a_sequencer_quiet : assert (!seq_write);
      end
      if (kind_r != KIND_FIT && kind_r != KIND_PROFILE) begin
        a_train_quiet : assert (!(table_write.valid && table_write.src == SRC_TRAIN));
      end
    end
  end

  // ===========================================================================
  // Properties: abandoned operation
  // ===========================================================================

  // The switch ends the operation in its serve cycle s: the swap of s is
  // the switch's, with the prefetch bank, nothing is copied and no done
  // event is raised, and an L change raises CANCELLED. From s + 1 the
  // sequencer writes nothing, leads no target mode and runs the switch's
  // drain.
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (abandon) begin
        a_abandon :
        assert (table_ctrl.swap && table_ctrl.prefetch && !table_ctrl.copy
            && !events[IRQ_L_CHANGE_DONE] && !events[IRQ_FIT_DONE]
            && (events[IRQ_CANCELLED] || kind_r != KIND_L_CHANGE));
      end
      if (abandoned_r) begin
        a_abandon_end :
        assert (!seq_write && !table_ctrl.swap && !table_ctrl.copy && status.busy
            && u_harness.u_top.u_reconf.kind_r == KIND_SWITCH
            && u_harness.u_top.target_mode == u_harness.u_top.table_info.active_mode
            && !u_harness.u_top.mode_restart);
      end
    end
  end

  // ===========================================================================
  // Properties: mode change
  // ===========================================================================

  // Every L change that is not abandoned swaps in the mode and L that
  // L_NEXT held in its serve cycle. A mode change cancels the host commit
  // pending at the end of its serve cycle, leads the target mode from s + 1
  // to its swap, restarts training in s + 1, swaps in the target mode and
  // leaves ACQUIRED clear to its unlock.
  logic  mode_change_r;
  mode_t mode_target_r;
  l_t    l_target_r;
  logic  commit_cut_r;
  logic  mode_operation;
  logic  restart_due;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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

  assign mode_operation = in_operation && kind_r == KIND_L_CHANGE && mode_change_r;
  assign restart_due    = mode_operation && age_r == AGE_W'(1);

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_mode_restart : assert (u_harness.u_top.mode_restart == restart_due);
      if (in_operation && kind_r == KIND_L_CHANGE && age_r == swap_age && !serve_switch) begin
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
        if (age_r == swap_age && !serve_switch)
          a_mode_swap : assert (table_ctrl.swap && table_ctrl.mode == mode_target_r);
        if (age_r > swap_age) a_mode_unacquired : assert (!status.acquired);
      end
    end
  end

  // ===========================================================================
  // Properties: pending requests
  // ===========================================================================

  // A request counts as pending from its arrival. It is first in order when
  // no ready switch and no request of higher rank waits, and a host shadow
  // write in its access phase holds off every serve but a switch's.
  logic want_l_change;
  logic want_commit;
  logic want_fit;
  logic want_load;
  logic want_profile;
  logic want_track;
  logic free;
  logic profile_running;

  assign profile_running = in_operation && kind_r == KIND_PROFILE;

  assign want_l_change   = status.pend_l_change || host_req.l_change;
  assign want_commit     = status.pend_commit || host_req.commit;
  assign want_fit        = status.pend_fit;
  assign want_load       = load_request;
  assign want_profile    = status.pend_profile && profile_free && !profile_running;
  assign want_track      = status.pend_track || (track_request && !status.staging);
  assign free            = !status.busy && !host_write.valid;

  // Ranks, highest first, and the served bit of each
  localparam int RANKS = 6;

  logic [RANKS-1:0] wanted;
  logic [RANKS-1:0] waiting;
  logic [RANKS-1:0] served_rank;
  logic [RANKS-1:0][AGE_W-1:0] wait_r;

  assign wanted = {want_track, want_profile, want_load, want_fit, want_commit, want_l_change};
  assign served_rank = {served[3], served[6], served[2], served[5], served[1], served[0]};

  always_comb begin
    for (int rank = 0; rank < RANKS; rank++) begin
      waiting[rank] = wanted[rank] && !switch_ready;
      for (int above = 0; above < rank; above++) begin
        if (wanted[above]) waiting[rank] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rank = 0; rank < RANKS; rank++) begin
      if (!rst_n || !waiting[rank] || served_rank[rank] || host_write.valid) wait_r[rank] <= '0;
      else wait_r[rank] <= wait_r[rank] + 1'b1;
    end
  end

  // Served at once when unlocked, and never later than the longest bound.
  for (genvar rank = 0; rank < RANKS; rank++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if (waiting[rank] && free) a_served_when_free : assert (served_rank[rank]);
        a_wait_bound : assert (wait_r[rank] <= AGE_W'(SPEC_FIT));
        h_wait : assert (wait_r[rank] <= (operating_r ? age_r : '0));
      end
    end
  end

  // A pending bit reads 1 from the cycle its request reaches the sequencer
  // to its serve cycle, both included. PEND_LOAD follows the live request,
  // so it reads 0 from the cycle after a RETRAIN withdraws it.
  logic load_waiting_r;

  always_ff @(posedge i_clk) load_waiting_r <= rst_n && load_request && !load_grant;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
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

  always_ff @(posedge i_clk) retrain_waiting_r <= rst_n && retrain_waiting;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // a RETRAIN while the request waits withdraws it at once
      if (retrain_waiting_r) begin
        a_retrain_withdraws : assert (!load_request && train_status.state == TRAIN_LOCK);
      end

      // the install runs to its end whatever RETRAIN does
      if (in_operation && kind_r == KIND_INSTALL) begin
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
  logic in_install;
  logic before_swap;

  assign in_install  = in_operation && kind_r == KIND_INSTALL;
  assign before_swap = age_r <= swap_age;

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      h_age : assert (!operating_r || (age_r != '0 && age_r <= bound));
      h_cut :
      assert (!cut_r || (operating_r && kind_r == KIND_FIT && age_r > cut_age_r
          && cut_age_r != '0 && cut_age_r <= AGE_W'(SPEC_FIT_SWAP)));
      if (in_operation) begin
        h_kind : assert (u_harness.u_top.u_reconf.kind_r == kind_r);
        if (cut_r) begin
          h_cut_phase : assert (u_harness.u_top.u_reconf.phase_r == PHASE_CUT);
        end else if (kind_r == KIND_PROFILE) begin
          h_profile_phase :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_PROFILE
              && u_harness.u_top.u_reconf.count_r == age_r
              && !u_harness.u_top.u_reconf.u_burst.profile_pend_r);
        end else if (kind_r == KIND_L_CHANGE && before_swap) begin
          h_write_phase :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_WRITE
              && u_harness.u_top.u_reconf.count_r == age_r);
        end else if (kind_r == KIND_FIT && before_swap) begin
          h_fit_phase :
          assert (u_harness.u_top.u_reconf.phase_r == PHASE_FIT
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
            == (kind_r == KIND_L_CHANGE && age_r <= AGE_W'(SPEC_PATTERNS)));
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

  // Every kind of the continuous mode and the switch run to their unlock,
  // an install also with a RETRAIN during it, a RETRAIN withdraws a waiting
  // request, a mode change with a host commit pending at its serve runs to
  // its unlock, and a switch abandons an L change and a mode change at its
  // swap cycle and then unlocks.
  for (genvar kind = 0; kind < 5; kind++) begin : g_reach
    always_ff @(posedge i_clk) begin
      if (rst_n) c_unlock : cover (busy_end && kind_r == reconf_kind_t'(kind));
    end
  end

  logic switch_after_abandon_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) switch_after_abandon_r <= 1'b0;
    else if (serve) switch_after_abandon_r <= abandon && kind_r == KIND_L_CHANGE;
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      c_install_retrain : cover (busy_end && kind_r == KIND_INSTALL && retrain_seen_r);
      c_withdraw : cover (retrain_waiting_r);
      c_mode_change : cover (busy_end && kind_r == KIND_L_CHANGE && mode_change_r && commit_cut_r);
      c_abandon_swap_cycle :
      cover (abandon && kind_r == KIND_L_CHANGE && mode_change_r && age_r == swap_age);
      c_abandon_unlock : cover (busy_end && kind_r == KIND_SWITCH && switch_after_abandon_r);
    end
  end

endmodule
