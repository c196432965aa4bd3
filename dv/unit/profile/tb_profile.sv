// =============================================================================
// tb_profile.sv : profile store against a cycle model of the specification
// =============================================================================

module tb_profile;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLE_LIMIT = 400_000;
  localparam int HOT_PROFILES = 6;
  localparam int RAM_CHECK_EVERY = 97;
  localparam int LOAD_LAST = PROFILE_LOAD_BOUND - 1;
  localparam int SAVE_LAST = PROFILE_SAVE_BOUND - 1;
  localparam int SET_LAST = PROFILE_SET_BOUND - 1;
  localparam int COPY_AFTER = D_DRAIN + 1;

  typedef logic [RAM_DATA_W-1:0] row_t;

  // Rates are per 1,000 cycles.
  typedef struct {
    int cycles;
    int announce_rate;
    int flag_rate;
    int hot_rate;       // announcement from a few profiles
    int host_rate;
    int set_share;      // of host operations, per 1,000
    int save_share;
    int commit_rate;
    int write_rate;
    int hold_rate;      // the sequencer holds a ready switch for a cycle
    int save_enable;    // BURST_CTRL.SAVE, per 1,000 of switches
    int disable_rate;
    int reset_rate;
  } phase_t;

  typedef enum int {
    COV_PREFETCH_VALID,
    COV_PREFETCH_INVALID,
    COV_PREFETCH_PAM4,
    COV_PREFETCH_RESTART,
    COV_PREFETCH_WAITS_SAVE,
    COV_PREFETCH_WAITS_HOST,
    COV_ARRIVAL_WITH_FLAG,
    COV_QUEUED,
    COV_QUEUE_REPLACED,
    COV_QUEUE_RELEASED,
    COV_FLAG_TAKES_QUEUE,
    COV_FLAG_AFTER_RELEASE,
    COV_FLAG_NO_PROFILE,
    COV_FLAG_REPLACES_SWITCH,
    COV_SWITCH_IN_TIME,
    COV_SWITCH_LATE,
    COV_SWITCH_SAME,
    COV_SWITCH_LATE_ACTIVE,
    COV_SAVE,
    COV_SAVE_INVALID,
    COV_SAVE_AFTER_FIT,
    COV_NO_SAVE_UNREFINED,
    COV_SAME_KEEPS_REFINED,
    COV_LOAD_VALID,
    COV_LOAD_INVALID,
    COV_HOST_SAVE,
    COV_SET,
    COV_RESTART_SAVE,
    COV_RESTART_SET,
    COV_TAKEN_NO_RESTART,
    COV_HOST_AFTER_PREFETCH,
    COV_HOST_AFTER_LOAD_READ,
    COV_COMPLETE_RESTARTED,
    COV_DROP_PREFETCH,
    COV_DROP_PENDING,
    COV_DROP_DURING_SAVE,
    COV_RESET_SAVE,
    COV_RESET_LOAD,
    COV_RESET_PREFETCH,
    COV_FIRST_AFTER_RESET,
    COV_HOST_AFTER_RESET,
    COV_SELECT_CHANGE,
    COV_COUNT
  } cover_t;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int          errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_profile: watchdog expired at cycle %0d", cycle);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  cfg_t                  cfg;
  logic                  announce_valid;
  profile_t              announce_profile;
  logic                  flag;
  logic                  switch_served;
  logic                  save;
  logic                  save_valid;
  profile_cmd_t          cmd;
  table_t          [1:0] banks;
  table_info_t           table_info;
  profile_tag_t          burst_profile;
  table_t                prefetch;
  profile_status_t       status;
  table_write_t          profile_write;
  logic                  done;

  eru_profile u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_announce_valid  (announce_valid),
      .i_announce_profile(announce_profile),
      .i_flag            (flag),
      .i_switch          (switch_served),
      .i_save            (save),
      .i_save_valid      (save_valid),
      .i_cmd             (cmd),
      .i_banks           (banks),
      .i_table_info      (table_info),
      .o_burst_profile   (burst_profile),
      .o_prefetch        (prefetch),
      .o_status          (status),
      .o_write           (profile_write),
      .o_done            (done)
  );

  // ===========================================================================
  // Reset tables and references of the specification
  // ===========================================================================

  function automatic int ones(int value, int low, int high);
    int count;
    count = 0;
    for (int bit_index = low; bit_index <= high; bit_index++) count += (value >> bit_index) & 1;
    return count;
  endfunction

  function automatic int gray(int value, int low);
    int symbol;
    symbol = (value >> low) & 3;
    return symbol ^ (symbol >> 1);
  endfunction

  function automatic int spec_entry(mode_t mode, int l, int q, int phase);
    if (mode == MODE_NRZ) begin
      if (l == 2 && q < 8) return -128 + 128 * ones(q, 0, 1);
      if (l == 3 && q < 16) return -192 + 128 * ones(q, 0, 2);
      if (l == 4 && q < 32) return -192 + 128 * ones(q, 1, 3);
      return -192 + 128 * ones(q, 2, 4);
    end
    if (l == 1 && q < 16) begin
      if (phase == 1) return -192 + 128 * gray(q, 2);
      return -192 + 64 * (gray(q, 2) + gray(q, 0));
    end
    if (phase == 1) return -192 + 128 * gray(q, 4);
    return -192 + 64 * (gray(q, 4) + gray(q, 2));
  endfunction

  function automatic table_t spec_table(mode_t mode, l_t l);
    table_t result;
    for (int q = 0; q < PATTERNS; q++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        result[q][phase] = rep_t'(spec_entry(mode, int'(l), q, phase));
      end
    end
    return result;
  endfunction

  function automatic level_t spec_level(mode_t mode, l_t l);
    level_t result;
    result.mean = '0;
    if (mode == MODE_PAM4) result.dev = dev_t'(104);
    else if (l == 2) result.dev = dev_t'(64);
    else result.dev = dev_t'(96);
    return result;
  endfunction

  function automatic profile_meta_t spec_reset_meta();
    return '{valid: 1'b0, mode: MODE_NRZ, l: l_t'(5), level: spec_level(MODE_NRZ, l_t'(5))};
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // RAM and metadata. The RAM keeps its contents over a reset.
  row_t          m_ram            [    RAM_ROWS];
  bit            m_written        [    RAM_ROWS];
  profile_meta_t m_meta           [    PROFILES];

  // Announcements in flight, the next flag's profile, queue and switch
  bit            m_pipe_valid     [ANNOUNCE_LAT];
  profile_t      m_pipe_profile   [ANNOUNCE_LAT];
  profile_tag_t  m_next;
  bit            m_queued;
  bit            m_release;
  bit            m_pending;
  profile_tag_t  m_switch_profile;

  // Prefetch: start cycle, liveness, target, taken by a switch
  profile_tag_t  m_target;
  bit            m_live;
  bit            m_waiting;
  bit            m_taken;
  int            m_start;
  profile_meta_t m_fetch_meta;
  table_t        m_fetch_table;

  // Saves and host operations: first busy cycle, last cycle and contents
  bit            m_save;
  int            m_save_start;
  profile_t      m_save_index;
  profile_meta_t m_save_meta;
  table_t        m_save_table;
  bit            m_host;
  profile_op_t   m_host_op;
  int            m_host_start;
  int            m_host_last;
  profile_t      m_host_index;
  profile_meta_t m_host_meta;
  table_t        m_host_table;
  bit            m_op_seen;
  profile_tag_t  m_op_profile;
  profile_meta_t m_op_meta;
  profile_meta_t m_selected;
  profile_t      m_select_last;

  int            now;
  int            reset_end;
  bit            reset_seen;
  int            covered          [   COV_COUNT];
  int            switches;
  int            late_switches;
  int            host_ops;
  int            prefetches;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", now, message);
    end
  endtask

  task automatic hit(input cover_t point, input bit condition);
    if (condition) covered[point]++;
  endtask

  function automatic table_t stored_table(profile_t index);
    table_t result;
    if (!m_meta[index].valid) return spec_table(m_meta[index].mode, m_meta[index].l);
    for (int row = 0; row < PROFILE_ROWS; row++) begin
      result[2*row+:2] = m_ram[int'(index)*PROFILE_ROWS+row];
    end
    return result;
  endfunction

  function automatic profile_meta_t stored_meta(profile_t index);
    profile_meta_t result;
    result = m_meta[index];
    if (!result.valid) result.level = spec_level(result.mode, result.l);
    return result;
  endfunction

  // Port users in the current cycle
  function automatic bit save_holds();
    return m_save && now >= m_save_start + 1 && now <= m_save_start + SAVE_LAT;
  endfunction

  function automatic bit host_holds();
    return m_host && now >= m_host_start + 1 && now <= m_host_last;
  endfunction

  function automatic bit fetch_runs();
    return m_live && now >= m_start && now <= m_start + PROFILE_ROWS - 1;
  endfunction

  function automatic bit complete_now();
    return m_live && now >= m_start + PREFETCH_LAT;
  endfunction

  // A host operation holds the port until its last RAM access: a LOAD
  // until its last row read, a SAVE until its last row write, a SET for one
  // cycle.
  function automatic bit host_port();
    int last_access;
    if (!m_host) return 1'b0;
    last_access = m_host_op == PROFILE_LOAD ? 2 * PROFILE_ROWS - 1 : int'(m_host_last - m_host_start);
    return now >= m_host_start + 1 && now <= m_host_start + last_access;
  endfunction

  // The bank as the sequencer sees it: a flag that takes a queued
  // announcement restarts the prefetch in its own cycle.
  function automatic bit complete_seen(bit flag_now);
    return complete_now() && !(flag_now && m_queued);
  endfunction

  function automatic bit arrival_now();
    return m_pipe_valid[ANNOUNCE_LAT-1];
  endfunction

  // A switch is pending after this cycle's flag.
  function automatic bit pending_after(bit flag_now);
    return flag_now ? m_next.valid : m_pending;
  endfunction

  function automatic profile_tag_t switch_profile_after(bit flag_now);
    return flag_now ? m_next : m_switch_profile;
  endfunction

  // A host operation may not be served while a save, a prefetch or a host
  // operation holds or waits for the port. A prefetch counts from its
  // request until its bank is complete, including one that wants to start
  // now.
  function automatic bit busy_now(bit flag_now);
    bit wants;
    wants = cfg.burst_enable && ((arrival_now() && !pending_after(flag_now)) ||
                                 (flag_now && m_queued) || (m_release && m_queued));
    return save_holds() || host_holds() || (m_target.valid && !complete_now()) || wants;
  endfunction

  task automatic model_reset();
    for (int index = 0; index < PROFILES; index++) m_meta[index] = spec_reset_meta();
    m_pipe_valid     = '{default: 1'b0};
    m_next           = '0;
    m_queued         = 1'b0;
    m_release        = 1'b0;
    m_pending        = 1'b0;
    m_switch_profile = '0;
    m_target         = '0;
    m_live           = 1'b0;
    m_waiting        = 1'b0;
    m_taken          = 1'b0;
    m_start          = 0;
    m_fetch_meta     = spec_reset_meta();
    m_save           = 1'b0;
    m_host           = 1'b0;
    m_op_seen        = 1'b0;
    m_op_profile     = '0;
    m_op_meta        = spec_reset_meta();
    m_selected       = spec_reset_meta();
  endtask

  // Outputs of the current cycle
  task automatic model_check();
    bit     complete;
    bit     expect_done;
    bit     expect_busy;
    int     pattern;
    entry_t expect_entry;

    check(burst_profile === m_next, $sformatf("burst profile %p, expected %p", burst_profile, m_next
          ));
    check(status.announced === m_next, "announced differs");
    check(status.queued === m_queued, $sformatf("queued %b, expected %b", status.queued, m_queued));
    if (m_queued) check(status.queued_profile === m_next, "queued profile differs");

    complete = complete_seen(flag);
    hit(COV_COMPLETE_RESTARTED, flag && m_queued && complete_now() && m_target == m_next);
    check(status.prefetch.complete === complete, $sformatf(
          "prefetch complete %b, expected %b (start %0d, live %b)",
          status.prefetch.complete,
          complete,
          m_start,
          m_live
          ));
    check(status.prefetch.target === m_target, $sformatf(
          "prefetch target %p, expected %p", status.prefetch.target, m_target));
    if (complete) begin
      check(status.prefetch.meta === m_fetch_meta, $sformatf(
            "prefetch metadata %p, expected %p", status.prefetch.meta, m_fetch_meta));
      check(prefetch === m_fetch_table, $sformatf(
            "prefetch bank of profile %0d differs", m_target.index));
    end

    expect_busy = busy_now(flag);
    check(status.ram_busy === expect_busy, $sformatf(
          "ram busy %b, expected %b", status.ram_busy, expect_busy));
    check(status.selected === m_selected, $sformatf(
          "selected %p, expected %p", status.selected, m_selected));
    if (m_op_seen && !(m_host && now <= m_host_start + 1)) begin
      check(status.op_profile === m_op_profile && status.op_meta === m_op_meta, $sformatf(
            "operation profile %p %p, expected %p %p",
            status.op_profile,
            status.op_meta,
            m_op_profile,
            m_op_meta
            ));
    end

    expect_done = m_host && now == m_host_last;
    check(done === expect_done, $sformatf("done %b, expected %b", done, expect_done));

    if (m_host && m_host_op == PROFILE_LOAD && now >= m_host_start + 2 && now <= m_host_last) begin
      pattern = int'(now - m_host_start - 2);
      expect_entry = m_host_table[pattern];
      check(
          profile_write.valid === 1'b1 && profile_write.src == SRC_SEQUENCER
            && int'(profile_write.pattern) == pattern && profile_write.entry === expect_entry,
          $sformatf(
          "LOAD write %p, expected pattern %0d entry %0d %0d",
          profile_write,
          pattern,
          expect_entry[0],
          expect_entry[1]
          ));
    end else begin
      check(profile_write.valid === 1'b0, "write outside a LOAD");
    end
  endtask

  // RAM rows that the model has written, against the macro model's array
  task automatic check_ram();
    for (int row = 0; row < RAM_ROWS; row++) begin
      if (m_written[row]) begin
        check(u_dut.u_ram.u_model.rows_r[row] === m_ram[row], $sformatf(
              "RAM row %0d holds %h, expected %h", row, u_dut.u_ram.u_model.rows_r[row], m_ram[row]
              ));
      end
    end
  endtask

  // State at the end of the cycle
  task automatic model_step();
    bit            drop;
    bit            flag_now;
    bit            arrival;
    bit            start_request;
    profile_t      start_profile;
    bit            port_free;
    bit            restart;
    bit            swapped;
    bit            save_now;
    bit            pending_flagged;
    bit            save_busy;
    bit            host_busy;
    profile_meta_t select_meta;
    int            row;

    // Port users of this cycle, before the ends below
    save_busy   = save_holds();
    host_busy   = host_port();
    select_meta = stored_meta(cfg.profile_select);
    if (m_host && now == m_host_start + 1) m_op_meta = stored_meta(m_host_index);
    hit(COV_SELECT_CHANGE, cfg.profile_select != m_select_last);
    m_select_last = cfg.profile_select;

    // Scheduled RAM and metadata writes of this cycle
    if (save_holds()) begin
      row = int'(now - m_save_start - 1);
      m_ram[int'(m_save_index)*PROFILE_ROWS+row] = m_save_table[2*row+:2];
      m_written[int'(m_save_index)*PROFILE_ROWS+row] = 1'b1;
    end
    if (m_host && m_host_op == PROFILE_SAVE && host_holds()) begin
      row = int'(now - m_host_start - 1);
      m_ram[int'(m_host_index)*PROFILE_ROWS+row] = m_host_table[2*row+:2];
      m_written[int'(m_host_index)*PROFILE_ROWS+row] = 1'b1;
    end

    if (!rst_n) begin
      hit(COV_RESET_SAVE, save_holds());
      hit(COV_RESET_LOAD, host_holds() && m_host_op == PROFILE_LOAD);
      hit(COV_RESET_PREFETCH, fetch_runs());
      model_reset();
      reset_end = now + 1;
      return;
    end

    if (m_save && now == m_save_start + SAVE_LAT) begin
      m_meta[m_save_index] = m_save_meta;
      m_save = 1'b0;
    end
    restart = 1'b0;
    if (m_host && now == m_host_last) begin
      if (m_host_op != PROFILE_LOAD) begin
        m_meta[m_host_index] = m_host_meta;
        restart = m_target.valid && !m_taken && m_target.index == m_host_index;
        hit(COV_RESTART_SAVE, restart && m_host_op == PROFILE_SAVE);
        hit(COV_RESTART_SET, restart && m_host_op == PROFILE_SET);
        hit(COV_TAKEN_NO_RESTART, m_target.valid && m_taken && m_target.index == m_host_index);
      end
      m_host = 1'b0;
    end

    drop = !cfg.burst_enable;
    flag_now = flag;
    arrival = arrival_now();
    start_request = 1'b0;
    start_profile = m_next.index;
    swapped = 1'b0;

    // Flag, then announcement, then switch
    if (flag_now) begin
      hit(COV_FLAG_NO_PROFILE, !m_next.valid);
      hit(COV_FLAG_REPLACES_SWITCH, m_pending);
      hit(COV_FLAG_TAKES_QUEUE, m_queued && m_pending);
      hit(COV_FLAG_AFTER_RELEASE, m_queued && m_release);
      start_request = m_queued;
      m_pending = m_next.valid;
      m_switch_profile = m_next;
      m_next.valid = 1'b0;
      m_queued = 1'b0;
    end else if (m_release && m_queued) begin
      hit(COV_QUEUE_RELEASED, 1'b1);
      start_request = 1'b1;
      m_queued = 1'b0;
    end
    pending_flagged = m_pending;

    if (arrival) begin
      hit(COV_ARRIVAL_WITH_FLAG, flag_now);
      hit(COV_QUEUE_REPLACED, pending_flagged && m_queued);
      m_next = '{valid: 1'b1, index: m_pipe_profile[ANNOUNCE_LAT-1]};
      if (pending_flagged) begin
        hit(COV_QUEUED, 1'b1);
        m_queued = 1'b1;
      end else begin
        m_queued = 1'b0;
        start_request = 1'b1;
        start_profile = m_pipe_profile[ANNOUNCE_LAT-1];
      end
    end

    m_release = 1'b0;
    save_now  = switch_served && save;
    // The swap is decided in the flag's cycle. A switch served without a flag
    // swaps, also when its profile has become active since.
    if (switch_served) begin
      swapped = !flag_now || m_switch_profile != table_info.active_profile;
      hit(COV_SWITCH_LATE_ACTIVE, !flag_now && m_switch_profile == table_info.active_profile);
      check(m_pending, "switch served with none pending");
      if (swapped) begin
        check(complete_now() && m_target == m_switch_profile,
              "swapping switch without a complete prefetch of its profile");
        m_taken = 1'b1;
      end
      m_pending = 1'b0;
      m_release = m_queued;
    end

    // Host operation served in this cycle
    if (cmd.op != PROFILE_NONE) begin
      host_ops++;
      m_host       = 1'b1;
      m_host_op    = cmd.op;
      m_host_start = now;
      m_host_index = cmd.index;
      m_op_seen    = 1'b1;
      m_op_profile = '{valid: 1'b1, index: cmd.index};
      case (cmd.op)
        PROFILE_LOAD: begin
          m_host_last  = now + LOAD_LAST;
          m_host_table = stored_table(cmd.index);
          hit(COV_LOAD_VALID, m_meta[cmd.index].valid);
          hit(COV_LOAD_INVALID, !m_meta[cmd.index].valid);
        end
        PROFILE_SAVE: begin
          m_host_last = now + SAVE_LAST;
          m_host_table = banks[!table_info.bank];
          m_host_meta = '{
              valid: 1'b1,
              mode: table_info.shadow_mode,
              l: table_info.shadow_l,
              level: cmd.level
          };
          hit(COV_HOST_SAVE, 1'b1);
        end
        default: begin
          m_host_last = now + SET_LAST;
          m_host_meta = '{
              valid: 1'b0,
              mode: cmd.mode,
              l: cmd.l,
              level: spec_level(cmd.mode, cmd.l)
          };
          hit(COV_SET, 1'b1);
        end
      endcase
    end

    // Save of a swapping switch
    if (save_now) begin
      m_save = 1'b1;
      m_save_start = now;
      m_save_index = table_info.active_profile.index;
      m_save_table = banks[table_info.bank];
      m_save_meta = '{
          valid: save_valid,
          mode: table_info.active_mode,
          l: table_info.active_l,
          level: table_info.active_level
      };
      hit(COV_SAVE, 1'b1);
      hit(COV_SAVE_INVALID, !save_valid);
    end

    // Prefetch requests and start. The port is free when no save holds it
    // or starts now and no host operation holds it or is served now.
    port_free = !save_busy && !save_now && !host_busy && cmd.op == PROFILE_NONE;
    if (start_request) begin
      hit(COV_PREFETCH_RESTART, fetch_runs());
      m_target = '{valid: 1'b1, index: start_profile};
      m_live = 1'b0;
      m_taken = 1'b0;
      m_waiting = 1'b1;
    end else if (restart) begin
      m_live = 1'b0;
      m_waiting = 1'b1;
    end
    if (drop) begin
      hit(COV_DROP_PREFETCH, fetch_runs() || m_waiting);
      hit(COV_DROP_PENDING, m_pending);
      hit(COV_DROP_DURING_SAVE, m_save);
      m_next.valid = 1'b0;
      m_queued = 1'b0;
      m_release = 1'b0;
      m_pending = 1'b0;
      m_target = '0;
      m_live = 1'b0;
      m_waiting = 1'b0;
      m_taken = 1'b0;
    end else if (m_waiting && !restart && port_free) begin
      hit(COV_HOST_AFTER_LOAD_READ, m_host && m_host_op == PROFILE_LOAD && now > m_host_start);
      hit(COV_PREFETCH_VALID, m_meta[m_target.index].valid);
      hit(COV_PREFETCH_INVALID, !m_meta[m_target.index].valid);
      hit(COV_PREFETCH_PAM4, m_meta[m_target.index].mode == MODE_PAM4);
      m_waiting = 1'b0;
      m_live = 1'b1;
      m_start = now;
      m_fetch_meta = stored_meta(m_target.index);
      m_fetch_table = stored_table(m_target.index);
      prefetches++;
    end else if (m_waiting) begin
      hit(COV_PREFETCH_WAITS_SAVE, save_busy || save_now);
      hit(COV_PREFETCH_WAITS_HOST, host_busy || cmd.op != PROFILE_NONE);
    end

    // Announcements taken in this cycle
    for (int stage = ANNOUNCE_LAT - 1; stage > 0; stage--) begin
      m_pipe_valid[stage]   = m_pipe_valid[stage-1] && !drop;
      m_pipe_profile[stage] = m_pipe_profile[stage-1];
    end
    m_pipe_valid[0] = announce_valid && !drop;
    m_pipe_profile[0] = announce_profile;

    m_selected = select_meta;
  endtask

  always @(posedge clk) begin
    now = int'(cycle);
    if (reset_seen) begin
      if (rst_n) model_check();
      hit(COV_FIRST_AFTER_RESET, rst_n && now == reset_end && (announce_valid || flag));
      hit(COV_HOST_AFTER_RESET, rst_n && now <= reset_end + 1 && cmd.op != PROFILE_NONE);
      model_step();
    end else if (!rst_n) begin
      reset_seen = 1'b1;
      model_reset();
    end
  end

  // The RAM array settles after the clock edge, so it is compared between
  // edges.
  always @(negedge clk) begin
    if (reset_seen && cycle % RAM_CHECK_EVERY == 0) check_ram();
  end

  // ===========================================================================
  // Sequencer and table banks
  // ===========================================================================

  // The testbench serves the switch, host operations and commits as the
  // sequencer does, and holds the two banks with their metadata.
  logic         seq_bank;
  profile_tag_t seq_profile                                    [2];
  mode_t        seq_mode                                       [2];
  l_t           seq_l                                          [2];
  level_t       seq_level                                      [2];
  bit           seq_refined                                    [2];
  bit           seq_last_fit;  // the last swap was a level fit
  bit           seq_acquired;
  int           seq_drain_end;  // copy cycle of the last swap
  int           seq_host_last;
  bit           seq_host;
  profile_op_t  seq_host_op;
  int           seq_flag_cycle;

  task automatic sequencer_reset();
    banks          = {2{spec_table(MODE_NRZ, l_t'(5))}};
    seq_bank       = 1'b0;
    seq_profile    = '{default: '0};
    seq_mode       = '{default: MODE_NRZ};
    seq_l          = '{default: l_t'(5)};
    seq_level      = '{default: spec_level(MODE_NRZ, l_t'(5))};
    seq_refined    = '{default: 1'b0};
    seq_last_fit   = 1'b0;
    seq_acquired   = 1'b0;
    seq_drain_end  = -1;
    seq_host       = 1'b0;
    seq_host_last  = -1;
    seq_flag_cycle = -1;
  endtask

  function automatic bit in_drain();
    return seq_drain_end >= 0 && now <= seq_drain_end;
  endfunction

  function automatic bit host_running();
    return seq_host && now <= seq_host_last;
  endfunction

  task automatic drive_table_info();
    table_info                = '0;
    table_info.bank           = seq_bank;
    table_info.active_mode    = seq_mode[seq_bank];
    table_info.active_l       = seq_l[seq_bank];
    table_info.active_profile = seq_profile[seq_bank];
    table_info.active_level   = seq_level[seq_bank];
    table_info.active_refined = seq_refined[seq_bank];
    table_info.shadow_mode    = seq_mode[!seq_bank];
    table_info.shadow_l       = seq_l[!seq_bank];
    table_info.shadow_profile = seq_profile[!seq_bank];
    table_info.shadow_level   = seq_level[!seq_bank];
    table_info.shadow_refined = seq_refined[!seq_bank];
  endtask

  // Outputs and serves of the cycle that just ended, applied to the banks
  // at the start of the next one
  bit            last_reset;
  table_write_t  last_write;
  profile_tag_t  last_op_profile;
  profile_meta_t last_op_meta;
  bit            swap_due;
  bit            refined_due;
  bit            fit_due;
  bit            switch_due;
  table_t        switch_table;
  profile_tag_t  switch_profile;
  profile_meta_t switch_meta;

  always @(posedge clk) begin
    last_reset      <= !rst_n;
    last_write      <= profile_write;
    last_op_profile <= status.op_profile;
    last_op_meta    <= status.op_meta;
  end

  int stepped;

  task automatic sequencer_step();
    int   ended;
    logic shadow;
    if (stepped == now) return;
    stepped = now;
    ended   = now - 1;
    shadow  = !seq_bank;
    if (last_reset) begin
      sequencer_reset();
      swap_due   = 1'b0;
      switch_due = 1'b0;
      return;
    end
    if (seq_drain_end >= 0 && ended == seq_drain_end) begin
      banks[shadow]       = banks[seq_bank];
      seq_profile[shadow] = seq_profile[seq_bank];
      seq_mode[shadow]    = seq_mode[seq_bank];
      seq_l[shadow]       = seq_l[seq_bank];
      seq_level[shadow]   = seq_level[seq_bank];
      seq_refined[shadow] = seq_refined[seq_bank];
    end
    if (last_write.valid) banks[shadow][last_write.pattern] = last_write.entry;
    if (seq_host && ended == seq_host_last) begin
      if (seq_host_op == PROFILE_LOAD) begin
        seq_profile[shadow] = last_op_profile;
        seq_mode[shadow]    = last_op_meta.mode;
        seq_l[shadow]       = last_op_meta.l;
        seq_level[shadow]   = last_op_meta.level;
      end
      seq_host = 1'b0;
    end
    if (switch_due) begin
      banks[shadow]       = switch_table;
      seq_profile[shadow] = switch_profile;
      seq_mode[shadow]    = switch_meta.mode;
      seq_l[shadow]       = switch_meta.l;
      seq_level[shadow]   = switch_meta.level;
      switch_due          = 1'b0;
    end
    if (swap_due) begin
      seq_bank              = !seq_bank;
      seq_refined[seq_bank] = refined_due;
      seq_last_fit          = fit_due;
      seq_drain_end         = ended + COPY_AFTER;
      swap_due              = 1'b0;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  phase_t   phase_now;
  int       reset_left;
  int       disable_left;
  profile_t hot          [HOT_PROFILES];

  function automatic profile_t pick_profile();
    if (urandom_chance(phase_now.hot_rate)) return hot[$urandom_range(HOT_PROFILES-1)];
    return profile_t'($urandom_range(PROFILES - 1));
  endfunction

  task automatic pick_mode_l(output mode_t mode, output l_t l);
    mode = ($urandom_range(2) == 0) ? MODE_PAM4 : MODE_NRZ;
    l = l_t'(urandom_l(mode));
  endtask

  function automatic rep_t pick_entry();
    return rep_t'($urandom_range((2 ** REP_W) - 1));
  endfunction

  // A swapping switch: the prefetch bank becomes the active bank and the
  // outgoing one the shadow, saved when SAVE is on, it holds a profile and
  // something other than a level fit has changed it since its switch.
  task automatic serve_switch(profile_tag_t profile);
    bit save_on;
    switch_served = 1'b1;
    switches++;
    if (now != seq_flag_cycle) late_switches++;
    hit(COV_SWITCH_IN_TIME, now == seq_flag_cycle);
    hit(COV_SWITCH_LATE, now != seq_flag_cycle);
    save_on = urandom_chance(phase_now.save_enable);
    save    = save_on && seq_profile[seq_bank].valid && seq_refined[seq_bank];
    hit(COV_NO_SAVE_UNREFINED, save_on && seq_profile[seq_bank].valid && !seq_refined[seq_bank]);
    hit(COV_SAVE_AFTER_FIT, save && seq_last_fit);
    refined_due    = 1'b0;
    fit_due        = 1'b0;
    save_valid     = seq_acquired;
    seq_acquired   = status.prefetch.meta.valid;
    switch_due     = 1'b1;
    swap_due       = 1'b1;
    switch_table   = prefetch;
    switch_profile = profile;
    switch_meta    = status.prefetch.meta;
  endtask

  task automatic drive_cycle();
    bit           flag_pending;
    bit           same;
    bit           ready;
    bit           idle;
    profile_tag_t profile;
    mode_t        mode;
    l_t           l;
    int           swap_kind;

    now = int'(cycle);
    sequencer_step();
    if (reset_left == 0 && urandom_chance(phase_now.reset_rate)) reset_left = $urandom_range(1, 3);
    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;

    announce_valid = 1'b0;
    announce_profile = profile_t'($urandom);
    flag = 1'b0;
    switch_served = 1'b0;
    save = 1'b0;
    save_valid = 1'b0;
    cmd = '0;
    cmd.index = profile_t'($urandom);
    cfg.profile_select = pick_profile();
    drive_table_info();
    if (!rst_n) return;

    // Configuration
    if (disable_left > 0) begin
      disable_left--;
      cfg.burst_enable = disable_left != 0 ? 1'b0 : 1'b1;
    end else if (urandom_chance(phase_now.disable_rate)) begin
      disable_left = $urandom_range(1, 40);
      cfg.burst_enable = 1'b0;
    end

    // MAC and ingress
    if (urandom_chance(phase_now.announce_rate)) begin
      announce_valid   = 1'b1;
      announce_profile = pick_profile();
    end
    flag = urandom_chance(phase_now.flag_rate);
    if (flag) seq_flag_cycle = now;

    // Switch, first in rank
    flag_pending = pending_after(flag);
    profile = switch_profile_after(flag);
    same = flag && profile == seq_profile[seq_bank];
    idle = !in_drain() && !host_running();
    ready = flag_pending && complete_seen(flag) && m_target == profile && idle;

    if (flag_pending && same && flag) begin
      hit(COV_SWITCH_SAME, 1'b1);
      hit(COV_SAME_KEEPS_REFINED, seq_refined[seq_bank]);
      switch_served = 1'b1;
    end else if (flag_pending && !same && ready && !urandom_chance(phase_now.hold_rate)) begin
      serve_switch(profile);
    end else if (idle && !ready && urandom_chance(phase_now.commit_rate)) begin
      // A pending switch that is not ready holds off no other operation.
      // A host commit or a tracker commit makes the shadow active and sets
      // the refined bit. A level fit rewrites the active table at a new level
      // and keeps the bank's tag and refined bit.
      swap_due = 1'b1;
      refined_due = 1'b1;
      fit_due = 1'b0;
      swap_kind = $urandom_range(2);
      if (swap_kind == 0) begin
        seq_acquired = 1'b1;
      end else if (swap_kind == 2) begin
        for (int q = 0; q < PATTERNS; q++) banks[!seq_bank][q] = {pick_entry(), pick_entry()};
        seq_profile[!seq_bank] = seq_profile[seq_bank];
        seq_mode[!seq_bank] = seq_mode[seq_bank];
        seq_l[!seq_bank] = seq_l[seq_bank];
        seq_level[!seq_bank] = '{mean: rep_t'($urandom), dev: dev_t'($urandom)};
        refined_due = seq_refined[seq_bank];
        fit_due = 1'b1;
      end
    end else if (idle && !busy_now(
            flag
        ) && (urandom_chance(
            phase_now.host_rate
        ) || (phase_now.reset_rate > 0 && now == reset_end))) begin
      hit(COV_HOST_AFTER_PREFETCH, m_live && now == m_start + PREFETCH_LAT);
      cmd.index = pick_profile();
      cmd.level = '{mean: rep_t'($urandom), dev: dev_t'($urandom)};
      pick_mode_l(mode, l);
      cmd.mode = mode;
      cmd.l = l;
      if (urandom_chance(phase_now.set_share)) cmd.op = PROFILE_SET;
      else if (urandom_chance(phase_now.save_share)) cmd.op = PROFILE_SAVE;
      else cmd.op = PROFILE_LOAD;
      seq_host = 1'b1;
      seq_host_op = cmd.op;
      seq_host_last = now + (cmd.op == PROFILE_LOAD ? LOAD_LAST :
          cmd.op == PROFILE_SAVE ? SAVE_LAST : SET_LAST);
    end else if (idle && urandom_chance(phase_now.write_rate)) begin
      // A host or tracker write to the unlocked shadow
      banks[!seq_bank][$urandom_range(PATTERNS-1)] = {pick_entry(), pick_entry()};
      seq_mode[!seq_bank] = $urandom_range(1) != 0 ? seq_mode[!seq_bank] : mode_t'($urandom);
      if (seq_mode[!seq_bank] == MODE_PAM4) seq_l[!seq_bank] = l_t'(PAM4_L_MAX);
      else seq_l[!seq_bank] = l_t'(L_MAX);
      seq_level[!seq_bank] = '{mean: rep_t'($urandom), dev: dev_t'($urandom)};
    end

    drive_table_info();
  endtask

  task automatic start_phase(input phase_t phase, input int seed);
    phase_now = phase;
    seed_urandom(seed);
    for (int i = 0; i < HOT_PROFILES; i++) hot[i] = profile_t'($urandom_range(PROFILES - 1));
  endtask

  task automatic run_phase(input phase_t phase, input string name, input int seed);
    $display("tb_profile: %s", name);
    @(negedge clk);
    start_phase(phase, seed);
    for (int i = 0; i < phase.cycles; i++) begin
      drive_cycle();
      @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Directed timing
  // ===========================================================================

  // Fixed cycle counts of the specification, checked on the design's own
  // outputs so that the model's arithmetic is checked as well.
  // The bank changes of the cycle that ended are applied before the inputs
  // of the next one are set.
  task automatic drive_once();
    drive_table_info();
    @(negedge clk);
    now = int'(cycle);
    sequencer_step();
    announce_valid = 1'b0;
    flag = 1'b0;
    switch_served = 1'b0;
    save = 1'b0;
    save_valid = 1'b0;
    cmd = '0;
  endtask

  task automatic idle_cycle();
    drive_once();
  endtask

  task automatic directed();
    int       taken;
    int       complete_cycle;
    int       done_cycle;
    int       first_write;
    profile_t chosen;

    $display("tb_profile: directed timing");
    rst_n = 1'b0;
    cfg.burst_enable = 1'b1;
    reset_left = 0;
    disable_left = 0;
    idle_cycle();
    rst_n = 1'b1;
    idle_cycle();

    // Announcement to a complete prefetch: 2 + 34 cycles
    chosen = profile_t'(5);
    announce_valid = 1'b1;
    announce_profile = chosen;
    taken = int'(cycle);
    drive_once();
    complete_cycle = -1;
    for (int i = 0; i < 60; i++) begin
      if (complete_cycle < 0 && status.prefetch.complete) complete_cycle = int'(cycle);
      idle_cycle();
    end
    check(complete_cycle - taken == ANNOUNCE_LAT + PREFETCH_LAT, $sformatf(
          "announcement to complete prefetch took %0d cycles", complete_cycle - taken));
    check(complete_cycle - taken == 36, "announcement to complete prefetch is not 36 cycles");

    // SET: done one cycle after the serve
    cmd.op = PROFILE_SET;
    cmd.index = chosen;
    cmd.mode = MODE_PAM4;
    cmd.l = l_t'(1);
    taken = int'(cycle);
    drive_once();
    check(done === 1'b1 && int'(cycle) == taken + 1, "SET done not in h + 1");
    idle_cycle();

    // The SET restarts the prefetch of its target in h + 2.
    for (int i = 0; i < 40; i++) idle_cycle();
    check(status.prefetch.complete && status.prefetch.meta.mode == MODE_PAM4, $sformatf(
          "prefetch after SET not complete in PAM4 (%p)", status.prefetch));
    check(prefetch === spec_table(MODE_PAM4, l_t'(1)), "prefetch after SET is not R(PAM4, 1)");

    // LOAD of the invalid profile: first write in h + 2, done in h + 65
    cmd.op = PROFILE_LOAD;
    cmd.index = chosen;
    taken = int'(cycle);
    drive_once();
    first_write = -1;
    done_cycle  = -1;
    for (int i = 0; i < 80; i++) begin
      if (first_write < 0 && profile_write.valid) first_write = int'(cycle);
      if (done_cycle < 0 && done) done_cycle = int'(cycle);
      idle_cycle();
    end
    check(first_write == taken + 2, $sformatf("LOAD first write in h + %0d", first_write - taken));
    check(done_cycle == taken + 65, $sformatf("LOAD done in h + %0d", done_cycle - taken));

    // SAVE of the shadow: done in h + 32, then the profile is valid.
    cmd.op = PROFILE_SAVE;
    cmd.index = chosen;
    cmd.level = '{mean: rep_t'(-5), dev: dev_t'(77)};
    taken = int'(cycle);
    drive_once();
    done_cycle = -1;
    for (int i = 0; i < 80; i++) begin
      if (done_cycle < 0 && done) done_cycle = int'(cycle);
      idle_cycle();
    end
    check(done_cycle == taken + 32, $sformatf("SAVE done in h + %0d", done_cycle - taken));
    cfg.profile_select = chosen;
    idle_cycle();
    idle_cycle();
    check(status.selected.valid && status.selected.level.dev == dev_t'(77),
          "profile not valid with its level after SAVE");
  endtask

  // First cycle from now in which the prefetch is complete, or -1
  task automatic wait_complete(input int limit, output int found);
    found = -1;
    for (int i = 0; i < limit && found < 0; i++) begin
      if (status.prefetch.complete) found = int'(cycle);
      else idle_cycle();
    end
  endtask

  // A switch in time with an announcement queued behind it, then a late
  // switch whose save delays the queued prefetch by the save's 32 rows.
  task automatic directed_queue();
    int       flag_cycle;
    int       found;
    profile_t first;
    profile_t second;
    profile_t third;

    $display("tb_profile: directed queue and save");
    first = profile_t'(9);
    second = profile_t'(10);
    third = profile_t'(11);

    // The target and the complete flag change in a + ANNOUNCE_LAT + 1.
    announce_valid = 1'b1;
    announce_profile = first;
    drive_once();
    repeat (ANNOUNCE_LAT + 1) idle_cycle();
    wait_complete(60, found);
    check(found >= 0 && status.prefetch.target == profile_tag_t'{valid: 1'b1, index: first},
          $sformatf("first prefetch not complete (%0d, %p)", found, status.prefetch));

    // The second announcement arrives with the flag, so it is queued.
    announce_valid   = 1'b1;
    announce_profile = second;
    drive_once();
    idle_cycle();
    flag       = 1'b1;
    flag_cycle = int'(cycle);
    now        = int'(cycle);
    check(burst_profile == profile_tag_t'{valid: 1'b1, index: first},
          "flag does not take the first profile");
    serve_switch('{valid: 1'b1, index: first});
    save = 1'b0;
    drive_once();
    check(status.queued, "announcement in the flag's cycle not queued");

    // Released in s, handled as an arrival in s + 1 with the port free
    idle_cycle();
    wait_complete(60, found);
    check(found == flag_cycle + 1 + PREFETCH_LAT, $sformatf(
          "queued prefetch complete in s + %0d", found - flag_cycle));
    check(found == flag_cycle + 35, "queued prefetch not complete in s + 35");
    repeat (D_DRAIN + 2) idle_cycle();

    // A tracker commit refines the first profile's bank, so the next
    // switch saves it.
    swap_due    = 1'b1;
    refined_due = 1'b1;
    fit_due     = 1'b0;
    drive_once();
    repeat (D_DRAIN + 2) idle_cycle();
    check(table_info.active_refined, "bank not refined after a tracker commit");

    // Flag of the second burst with the third announcement: the switch
    // saves the first profile, and the queued prefetch starts after it.
    announce_valid   = 1'b1;
    announce_profile = third;
    drive_once();
    idle_cycle();
    flag       = 1'b1;
    flag_cycle = int'(cycle);
    now        = int'(cycle);
    serve_switch('{valid: 1'b1, index: second});
    save               = 1'b1;
    save_valid         = 1'b1;
    cfg.profile_select = first;
    drive_once();
    idle_cycle();
    wait_complete(100, found);
    check(found == flag_cycle + SAVE_LAT + 1 + PREFETCH_LAT, $sformatf(
          "prefetch behind the save complete in s + %0d", found - flag_cycle));
    check(found == flag_cycle + 67, "prefetch behind the save not complete in s + 67");
    check(status.selected.valid, "saved profile not valid");
    repeat (D_DRAIN + 2) idle_cycle();

    // A flag while the switch of the third profile is held, with the same
    // profile queued: the flag restarts its prefetch, so the bank reads as
    // not complete in the flag's cycle and the switch waits for the new one.
    flag = 1'b1;
    drive_once();
    announce_valid   = 1'b1;
    announce_profile = third;
    drive_once();
    repeat (ANNOUNCE_LAT) idle_cycle();
    check(status.queued && status.prefetch.complete, "third profile not queued behind its switch");
    flag       = 1'b1;
    flag_cycle = int'(cycle);
    drive_table_info();
    @(posedge clk);
    check(!status.prefetch.complete, "prefetch complete in the cycle of a flag that restarts it");
    drive_once();
    wait_complete(60, found);
    check(found == flag_cycle + PREFETCH_LAT, $sformatf(
          "restarted prefetch complete in f + %0d", found - flag_cycle));
    now = int'(cycle);
    serve_switch('{valid: 1'b1, index: third});
    save = 1'b0;
    drive_once();
    repeat (D_DRAIN + 2) idle_cycle();

    // A reset in the middle of a save of the refined third profile
    swap_due    = 1'b1;
    refined_due = 1'b1;
    fit_due     = 1'b0;
    drive_once();
    repeat (D_DRAIN + 2) idle_cycle();
    announce_valid   = 1'b1;
    announce_profile = first;
    drive_once();
    repeat (ANNOUNCE_LAT + 1) idle_cycle();
    wait_complete(60, found);
    check(found >= 0, "prefetch before the save not complete");
    flag = 1'b1;
    now  = int'(cycle);
    serve_switch('{valid: 1'b1, index: first});
    save = 1'b1;
    drive_once();
    repeat (SAVE_LAT / 2) idle_cycle();
    check(m_save && m_save_index == third, "save of the refined third profile not running");
    rst_n = 1'b0;
    idle_cycle();
    idle_cycle();
    rst_n = 1'b1;
    idle_cycle();
    check(covered[COV_RESET_SAVE] != 0, "reset did not meet the save");
  endtask

  // A late switch whose profile a host LOAD and a commit make active before
  // its serve still swaps and takes the prefetch, so a later SET of that
  // profile does not restart it.
  task automatic directed_late_active();
    int           found;
    int           set_cycle;
    bit           kept;
    profile_t     chosen;
    profile_tag_t chosen_tag;

    $display("tb_profile: directed late switch to a profile made active");
    chosen = profile_t'(20);
    chosen_tag = '{valid: 1'b1, index: chosen};

    announce_valid = 1'b1;
    announce_profile = chosen;
    drive_once();
    repeat (ANNOUNCE_LAT + 1) idle_cycle();
    wait_complete(60, found);
    check(found >= 0 && status.prefetch.target == chosen_tag, $sformatf(
          "prefetch of profile %0d not complete (%p)", chosen, status.prefetch));
    check(table_info.active_profile != chosen_tag, "profile active before its flag");

    // The flag's switch is held as if a drain were in progress.
    flag = 1'b1;
    seq_flag_cycle = int'(cycle);
    drive_once();

    // LOAD of the profile, then a commit that makes it active
    cmd.op        = PROFILE_LOAD;
    cmd.index     = chosen;
    seq_host      = 1'b1;
    seq_host_op   = PROFILE_LOAD;
    seq_host_last = int'(cycle) + LOAD_LAST;
    drive_once();
    repeat (LOAD_LAST + 2) idle_cycle();
    check(table_info.shadow_profile == chosen_tag, "LOAD did not tag the shadow");
    swap_due     = 1'b1;
    refined_due  = 1'b1;
    fit_due      = 1'b0;
    seq_acquired = 1'b1;
    drive_once();
    repeat (D_DRAIN + 2) idle_cycle();
    check(table_info.active_profile == chosen_tag, "commit did not make the loaded profile active");
    check(status.prefetch.complete && status.prefetch.target == chosen_tag,
          "prefetch not complete at the late switch");

    // The late switch swaps in the prefetch bank.
    now = int'(cycle);
    serve_switch(chosen_tag);
    save = 1'b0;
    drive_once();
    repeat (D_DRAIN + 2) idle_cycle();

    // SET of the profile: the prefetch has been taken and stays complete.
    cmd.op    = PROFILE_SET;
    cmd.index = chosen;
    cmd.mode  = MODE_NRZ;
    cmd.l     = l_t'(L_MAX);
    set_cycle = int'(cycle);
    drive_once();
    kept = 1'b1;
    for (int i = 0; i < PREFETCH_LAT + 4; i++) begin
      if (!status.prefetch.complete) kept = 1'b0;
      idle_cycle();
    end
    check(kept, $sformatf(
          "SET in cycle %0d restarted the prefetch that a late switch took", set_cycle));
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  localparam int PHASE_COUNT = 8;
  localparam int KNOB_COUNT = 13;
  localparam string PHASE_NAMES[PHASE_COUNT] = '{
      "bursts in time",
      "host operations",
      "queued announcements",
      "late switches",
      "restarts",
      "enable toggles",
      "resets",
      "mixed"
  };

  // verilog_format: off
  localparam int PLAN[PHASE_COUNT][KNOB_COUNT] = '{
  //  cycles announce flag  hot  host  set  save commit write hold  save disable reset
    '{ 12000,     10,   8, 500,    0,   0,    0,    10,   50,   0,  900,     0,    0},
    '{ 12000,      6,   5, 800,   40, 300,  500,     3,   50,   0,  800,     0,    0},
    '{ 12000,     40,  25, 600,    5, 300,  500,     1,   30,   0,  700,     0,    0},
    '{ 12000,     30,  30, 500,   10, 300,  500,     5,   30, 300,  800,     0,    0},
    '{ 12000,     30,  15, 900,   60, 500,  500,     2,   30,  50,  800,     0,    0},
    '{ 12000,     30,  20, 700,   10, 300,  500,     2,   30,  50,  800,     5,    0},
    '{ 15000,     30,  20, 700,   15, 300,  500,    10,   30,  50,  800,     2,    3},
    '{ 25000,     35,  20, 600,   15, 300,  400,    10,   40, 100,  700,     2,    1}
  };
  // verilog_format: on

  function automatic phase_t plan_row(int row);
    phase_t phase;
    phase.cycles        = PLAN[row][0];
    phase.announce_rate = PLAN[row][1];
    phase.flag_rate     = PLAN[row][2];
    phase.hot_rate      = PLAN[row][3];
    phase.host_rate     = PLAN[row][4];
    phase.set_share     = PLAN[row][5];
    phase.save_share    = PLAN[row][6];
    phase.commit_rate   = PLAN[row][7];
    phase.write_rate    = PLAN[row][8];
    phase.hold_rate     = PLAN[row][9];
    phase.save_enable   = PLAN[row][10];
    phase.disable_rate  = PLAN[row][11];
    phase.reset_rate    = PLAN[row][12];
    return phase;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    int missed;
    seed = plusarg_seed();
    errors = 0;
    cycle = 0;
    covered = '{default: 0};
    switches = 0;
    late_switches = 0;
    host_ops = 0;
    prefetches = 0;
    reset_left = 0;
    disable_left = 0;
    reset_seen = 1'b0;
    reset_end = 0;
    stepped = -1;
    m_select_last = '0;
    m_written = '{default: 1'b0};
    cfg = '0;
    cfg.burst_enable = 1'b1;
    announce_valid = 1'b0;
    announce_profile = '0;
    flag = 1'b0;
    switch_served = 1'b0;
    save = 1'b0;
    save_valid = 1'b0;
    cmd = '0;
    swap_due = 1'b0;
    refined_due = 1'b0;
    fit_due = 1'b0;
    switch_due = 1'b0;
    last_reset = 1'b0;
    last_write = '0;
    phase_now = plan_row(0);
    sequencer_reset();
    drive_table_info();
    model_reset();

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed();
    directed_queue();
    directed_late_active();
    for (int row = 0; row < PHASE_COUNT; row++) begin
      run_phase(plan_row(row), PHASE_NAMES[row], seed * 100 + row);
    end
    now = int'(cycle);
    check_ram();

    missed = 0;
    for (cover_t point = cover_t'(0); point < COV_COUNT; point = cover_t'(point + 1)) begin
      $display("tb_profile: cover %s %0d", point.name(), covered[point]);
      if (covered[point] == 0) begin
        missed++;
        $display("ERROR cover point %s not reached", point.name());
      end
    end
    if (errors != 0 || missed != 0) begin
      $fatal(1, "tb_profile: %0d errors, %0d cover points missed", errors, missed);
    end
    $display(
        "PASS tb_profile (%0d cycles, seed %0d, %0d switches, %0d late, %0d host operations, %0d prefetches)",
        cycle, seed, switches, late_switches, host_ops, prefetches);
    $finish;
  end

endmodule
