// =============================================================================
// shadow_proof.sv : shadow port ownership and one operation, proof harness
// =============================================================================

module shadow_proof
  import eru_pkg::*;
  import shadow_reset_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_test_en,
    input logic                        i_adc_valid,
    input logic                        i_adc_los,
    input logic [SAMPLES*SAMPLE_W-1:0] i_adc_data,
    input logic                        i_psel,
    input logic                        i_penable,
    input logic                        i_pwrite,
    input logic [      APB_ADDR_W-1:0] i_paddr,
    input logic [      APB_DATA_W-1:0] i_pwdata,
    input logic [    APB_DATA_W/8-1:0] i_pstrb,
    input logic [                 2:0] i_pprot
);

`ifdef ERU_REDUCED
  localparam int SPEC_LOAD = 242;
`else
  localparam int SPEC_LOAD = 822;
`endif
  localparam int WAIT_W = $clog2(SPEC_LOAD + 1);
  localparam logic [APB_ADDR_W-1:0] SHADOW_BASE = 12'h500;

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic                    dec_valid;
  logic                    dec_squelch;
  logic                    dec_burst;
  epoch_t                  dec_epoch;
  logic   [   SYMBOLS-1:0] dec_data;
  logic                    pready;
  logic   [APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic                    irq;

  eru_top u_top (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_test_en           (i_test_en),
      .i_adc_valid         (i_adc_valid),
      .i_adc_los           (i_adc_los),
      .i_adc_burst         (1'b0),
      .i_adc_data          (i_adc_data),
      .i_burst_next_valid  (1'b0),
      .i_burst_next_profile('0),
      .o_dec_valid         (dec_valid),
      .o_dec_squelch       (dec_squelch),
      .o_dec_burst         (dec_burst),
      .o_dec_epoch         (dec_epoch),
      .o_dec_data          (dec_data),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (pready),
      .o_prdata            (prdata),
      .o_pslverr           (pslverr),
      .o_irq               (irq)
  );

  // Nets of the top read by the properties
  table_write_t   host_write;
  table_write_t   table_write;
  table_ctrl_t    table_ctrl;
  reconf_status_t status;
  logic           serve;
  logic           load_grant;
  table_write_t   train_write;
  table_write_t   track_write;
  logic           track_applied;

  assign host_write    = u_top.host_write;
  assign table_write   = u_top.table_write;
  assign table_ctrl    = u_top.table_ctrl;
  assign status        = u_top.reconf_status;
  assign serve         = u_top.serve;
  assign load_grant    = u_top.load_grant;
  assign train_write   = u_top.train_write;
  assign track_write   = u_top.track_write;
  assign track_applied = u_top.track_applied;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_r = 1'b1;
  logic held_r;
  logic [APB_ADDR_W-1:0] held_addr_r;
  logic [APB_DATA_W-1:0] held_data_r;
  logic [APB_DATA_W/8-1:0] held_strobes_r;
  logic held_write_r;
  logic setup_r;

  always_ff @(posedge i_clk) begin
    first_r        <= 1'b0;
    held_r         <= i_psel && i_penable && !pready;
    held_addr_r    <= i_paddr;
    held_data_r    <= i_pwdata;
    held_strobes_r <= i_pstrb;
    held_write_r   <= i_pwrite;
    setup_r        <= i_psel && !(i_penable && !pready);
  end

  // APB4 master: a setup cycle before every access, the transfer held
  // unchanged from its setup through its access. The outputs of the trainer
  // and tracker are cut to free values, and each names its own source. Burst
  // mode and host profile operations stay off.
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_penable) assume (i_psel);
    if (i_psel && i_penable && !held_r) assume (setup_r && !first_r);
    if (i_psel && i_penable) begin
      assume (i_paddr == held_addr_r && i_pwdata == held_data_r && i_pstrb == held_strobes_r
              && i_pwrite == held_write_r);
    end
    if (held_r) begin
      assume (i_psel && i_penable && i_paddr == held_addr_r && i_pwdata == held_data_r
              && i_pstrb == held_strobes_r && i_pwrite == held_write_r);
    end
    assume (train_write.src == SRC_TRAIN);
    assume (track_write.src == SRC_TRACK);
    assume (!u_top.cfg.burst_enable && !u_top.word_flag);
    assume (u_top.host_req.profile_op == PROFILE_NONE);
  end

  // ===========================================================================
  // Writers
  // ===========================================================================

  logic access;
  logic shadow_write;
  logic sequencer_writes;
  logic train_writes;
  logic host_writes;
  logic track_writes;
  logic [2:0] writers;

  assign access = i_psel && i_penable && u_top.u_regs.live_r;
  assign shadow_write = access && i_pwrite && i_paddr[1:0] == 2'b00 && &i_pstrb
      && i_paddr >= SHADOW_BASE && i_paddr < SHADOW_BASE + APB_ADDR_W'(4 * PATTERNS);

  assign sequencer_writes = u_top.u_reconf.u_transform.seq_valid_r;
  assign train_writes = train_write.valid && u_top.u_reconf.loading;
  assign host_writes = host_write.valid && pready;
  assign track_writes = track_applied;
  assign writers = 3'(sequencer_writes) + 3'(train_writes) + 3'(host_writes) + 3'(track_writes);

  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(access && !pready)) wait_r <= '0;
    else wait_r <= wait_r + 1'b1;
  end

  // ===========================================================================
  // Properties: the shadow port
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      // one writer a cycle, and the port carries that writer whole
      a_one_writer : assert (writers <= 3'd1);
      a_port_owned : assert (table_write.valid == (writers == 3'd1));
      if (sequencer_writes) a_port_sequencer : assert (table_write.src == SRC_SEQUENCER);
      if (train_writes) a_port_train : assert (table_write == train_write);
      if (host_writes) a_port_host : assert (table_write == host_write);
      if (track_writes) a_port_track : assert (table_write == track_write);

      // sequencer and trainer only while locked, host and tracker only while unlocked
      if (sequencer_writes || train_writes) a_locked_writers : assert (status.busy);
      if (host_writes || track_writes) a_unlocked_writers : assert (!status.busy);

      // a host shadow write waits with PREADY low while locked, completes at
      // the first unlocked cycle, and is refused while STAGING_LOST
      if (shadow_write && !status.staging_lost) begin
        a_host_held : assert (pready == !status.busy && !pslverr);
        a_host_completes : assert (host_writes == !status.busy);
      end
      if (shadow_write && status.staging_lost) begin
        a_host_refused : assert (pready && pslverr && !host_write.valid);
      end
      if (!shadow_write) a_host_quiet : assert (!host_write.valid);
      a_wait_bound : assert (wait_r < WAIT_W'(SPEC_LOAD));

      // the tracker yields to the host, staging and a serve
      if (track_writes) a_track_yields : assert (!host_write.valid && !status.staging && !serve);
    end
  end

  // ===========================================================================
  // Properties: mode change writes
  // ===========================================================================

  // A mode change served in cycle s writes pattern q of the reset table of
  // the mode and L that L_NEXT held in cycle s, from the sequencer, in
  // cycle s + 1 + q.
  localparam int MODE_AGE_W = $clog2(PATTERNS + 1);

  logic                      mode_serve;
  logic     [MODE_AGE_W-1:0] mode_age_r;
  mode_t                     mode_target_r;
  l_t                        l_target_r;
  pattern_t                  mode_pattern;
  entry_t                    mode_entry;

  assign mode_serve = u_top.u_reconf.serve_l_change
      && u_top.cfg.next_mode != u_top.table_info.active_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_age_r    <= '0;
      mode_target_r <= MODE_NRZ;
      l_target_r    <= '0;
    end else if (mode_serve) begin
      mode_age_r    <= MODE_AGE_W'(1);
      mode_target_r <= u_top.cfg.next_mode;
      l_target_r    <= u_top.cfg.next_l;
    end else if (mode_age_r != '0 && mode_age_r < MODE_AGE_W'(PATTERNS)) begin
      mode_age_r <= mode_age_r + 1'b1;
    end else begin
      mode_age_r <= '0;
    end
  end

  assign mode_pattern = pattern_t'(mode_age_r - 1'b1);

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      mode_entry[phase] = reset_entry(mode_target_r, l_target_r, int'(mode_pattern), phase);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r && mode_age_r != '0) begin
      a_mode_write :
      assert (sequencer_writes && table_write.valid && table_write.src == SRC_SEQUENCER
          && table_write.pattern == mode_pattern && table_write.entry == mode_entry);
    end
  end

  // ===========================================================================
  // Properties: one operation at a time
  // ===========================================================================

  logic [3:0] served;
  logic locked_r;
  logic serve_r;
  logic copy_r;
  logic host_writes_r;
  logic staged_loss_r;

  assign served = {
    u_top.u_reconf.serve_track,
    u_top.u_reconf.serve_load,
    u_top.u_reconf.serve_commit,
    u_top.u_reconf.serve_l_change
  };

  always_ff @(posedge i_clk) begin
    locked_r <= i_rst_n && status.busy;
    serve_r <= i_rst_n && serve;
    copy_r <= i_rst_n && table_ctrl.copy;
    host_writes_r <= i_rst_n && host_writes;
    staged_loss_r <= i_rst_n && status.staging && (u_top.u_reconf.serve_l_change || u_top.u_reconf.serve_load);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      a_one_kind : assert ((served & (served - 1'b1)) == '0);
      a_serve_unlocked : assert (!(serve && status.busy));
      a_serve_no_host_write : assert (!(serve && host_write.valid));
      a_grant_is_serve : assert (load_grant == u_top.u_reconf.serve_load);
      // BUSY rises only after a serve and falls only after a copy
      if (status.busy && !locked_r) a_lock_by_serve : assert (serve_r);
      if (!status.busy && locked_r) a_unlock_by_copy : assert (copy_r);
      if (serve_r) a_serve_locks : assert (status.busy);

      // host staging: no tracker commit while it lasts, and an L change or
      // a load served during it discards it
      if (status.staging)
        a_staging_no_track : assert (!status.pend_track && !u_top.u_reconf.serve_track);
      if (host_writes_r) a_host_write_stages : assert (status.staging && !status.pend_track);
      if (staged_loss_r) begin
        a_staging_lost :
        assert (status.staging_lost && !status.staging
            && (!status.pend_commit || u_top.host_req.commit));
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // These tie the sequencer's phase and count to the cycles since its serve,
  // so that induction closes in a few steps. They are proved with the rest.
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_WRITE = 2'd1;
  localparam logic [1:0] PHASE_DRAIN = 2'd2;
  localparam logic [1:0] PHASE_LOAD = 2'd3;
  localparam logic [1:0] KIND_L_CHANGE = 2'd1;
  localparam logic [1:0] KIND_LOAD = 2'd2;
  localparam int DRAIN_LAST = D_DRAIN + 1;

  logic [WAIT_W-1:0] elapsed;
  logic [WAIT_W-1:0] elapsed_r;

  always_ff @(posedge i_clk) elapsed_r <= elapsed;

  always_comb begin
    elapsed = WAIT_W'(u_top.u_reconf.count_r);
    if (u_top.u_reconf.phase_r == PHASE_DRAIN && u_top.u_reconf.kind_r == KIND_L_CHANGE)
      elapsed = WAIT_W'(u_top.u_reconf.count_r) + WAIT_W'(PATTERNS);
    if (u_top.u_reconf.phase_r == PHASE_DRAIN && u_top.u_reconf.kind_r == KIND_LOAD)
      elapsed = WAIT_W'(u_top.u_reconf.count_r) + WAIT_W'(LOAD_SWAP);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      case (u_top.u_reconf.phase_r)
        PHASE_IDLE: h_idle : assert (u_top.u_reconf.count_r == '0);
        PHASE_WRITE:
        h_write :
        assert (u_top.u_reconf.kind_r == KIND_L_CHANGE
            && u_top.u_reconf.count_r != '0 && u_top.u_reconf.count_r <= PATTERNS);
        PHASE_LOAD:
        h_load :
        assert (u_top.u_reconf.kind_r == KIND_LOAD
            && u_top.u_reconf.count_r != '0 && u_top.u_reconf.count_r <= LOAD_SWAP);
        default:
        h_drain : assert (u_top.u_reconf.count_r != '0 && u_top.u_reconf.count_r <= DRAIN_LAST);
      endcase
      h_sequencer_write :
      assert (u_top.u_reconf.u_transform.seq_valid_r == (u_top.u_reconf.phase_r == PHASE_WRITE));
      // burst mode stays off
      h_burst_off :
      assert (!u_top.u_reconf.switch_pend_r && !u_top.u_reconf.switched_r
          && !u_top.u_reconf.level_wait_r && !u_top.u_reconf.fit_pend_r
          && !u_top.u_reconf.profile_pend_r && u_top.u_reconf.phase_r < 3'd4);
      h_wait : assert (wait_r <= (locked_r ? elapsed_r : '0));
      // the register file takes only an allowed pair into L_NEXT
      h_allowed_next : assert (pair_allowed(u_top.cfg.next_mode, u_top.cfg.next_l));
      h_allowed_target :
      assert (pair_allowed(
          u_top.u_reconf.u_transform.mode_target_r, u_top.u_reconf.u_transform.l_target_r
      ));
      if (mode_age_r != '0) begin
        h_mode_write :
        assert (u_top.u_reconf.phase_r == PHASE_WRITE
            && 32'(u_top.u_reconf.count_r) == 32'(mode_age_r) && u_top.u_reconf.u_transform.mode_change_r
            && u_top.u_reconf.u_transform.mode_target_r == mode_target_r
            && u_top.u_reconf.u_transform.l_target_r == l_target_r);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // Every writer takes the port, a host write waits out a lock, staging is
  // lost, and a mode change into each mode writes its last pattern.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      c_sequencer_writes : cover (sequencer_writes);
      c_train_writes : cover (train_writes);
      c_track_writes : cover (track_writes);
      c_host_waited : cover (host_writes && wait_r > WAIT_W'(2));
      c_staging_lost : cover (staged_loss_r);
      c_mode_write_pam4 : cover (mode_age_r == MODE_AGE_W'(PATTERNS) && mode_target_r == MODE_PAM4);
      c_mode_write_nrz : cover (mode_age_r == MODE_AGE_W'(PATTERNS) && mode_target_r == MODE_NRZ);
    end
  end

endmodule
