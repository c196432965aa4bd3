// =============================================================================
// tb_reconf.sv : registers and reconfiguration sequencer testbench
// =============================================================================

module tb_reconf;
  import eru_pkg::*;
  import tb_util_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int CYCLE_LIMIT = 400_000;
  localparam int WAIT_LIMIT = 900;
  localparam int IDLE_LIMIT = 2500;

  // Operation timing as the interface specification gives it. The reduced
  // build has two radix-4 steps fewer, so its drain is four cycles shorter.
  localparam int DRAIN = (SYMBOLS == 128) ? 40 : 36;
  localparam int COMMIT_CYCLES = DRAIN + 2;
  localparam int L_CHANGE_CYCLES = PATTERNS + DRAIN + 2;
  localparam int FIT_CYCLES = (SYMBOLS == 128) ? 121 : 69;
  localparam int HOST_WAIT_MAX = (SYMBOLS == 128) ? 122 : 70;

  localparam logic [31:0] BIT_COMMIT = 32'h0000_0100;
  localparam logic [31:0] BIT_L_CHANGE = 32'h0000_0200;
  localparam logic [31:0] BIT_STAGING_CLEAR = 32'h0000_1000;
  localparam logic [31:0] BIT_CONFIG_PAM4 = 32'h0100_0000;
  localparam logic [31:0] IRQ_ALL = 32'((1 << IRQ_W) - 1);

  // Modes as the registers code them, and the PAM4 memory range
  localparam int NRZ = 0;
  localparam int PAM4 = 1;
  localparam int PAM4_SHORTEST = 1;
  localparam int PAM4_LONGEST = (L_MAX - 1) / 2;
  localparam int STATUS_MODE_BIT = 7;

  localparam int KIND_COMMIT = 0;
  localparam int KIND_L_CHANGE = 1;
  localparam int KIND_INSTALL = 2;
  localparam int KIND_TRACK = 3;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_reconf: watchdog expired at cycle %0d", cycle);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic           [11:0] paddr;
  logic           [31:0] pwdata;
  logic           [ 3:0] pstrb;
  logic           [ 2:0] pprot;
  logic                  pready;
  logic           [31:0] prdata;
  logic                  pslverr;
  logic                  irq;

  cfg_t                  cfg;
  host_req_t             host_req;
  table_write_t          host_write;
  logic                  host_write_ready;
  table_t         [ 1:0] banks;
  table_info_t           table_info;
  epoch_t         [ 1:0] bank_epochs;
  table_write_t          table_write;
  table_ctrl_t           table_ctrl;
  reconf_status_t        status;
  irq_t                  reconf_events;
  irq_t                  tb_events;
  logic                  ingress_los;
  logic                  ingress_stuck;
  logic                  ingress_level_fail;
  train_status_t         train_status;
  mon_counters_t         mon_counters;
  logic                  mon_locked;

  logic                  load_request;
  logic                  load_grant;
  train_result_t         train_result;
  logic                  track_request;
  table_write_t          track_write;
  logic                  track_applied;
  logic                  reconf_serve;
  mode_t                 target_mode;
  logic                  mode_restart;

  eru_regs u_regs (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_psel              (psel),
      .i_penable           (penable),
      .i_pwrite            (pwrite),
      .i_paddr             (paddr),
      .i_pwdata            (pwdata),
      .i_pstrb             (pstrb),
      .i_pprot             (pprot),
      .o_pready            (pready),
      .o_prdata            (prdata),
      .o_pslverr           (pslverr),
      .o_irq               (irq),
      .o_cfg               (cfg),
      .o_host_req          (host_req),
      .o_host_write        (host_write),
      .i_host_write_ready  (host_write_ready),
      .i_banks             (banks),
      .i_table_info        (table_info),
      .i_reconf_status     (status),
      .i_profile_status    (profile_status),
      .i_train_status      (train_status),
      .i_mon_counters      (mon_counters),
      .i_mon_locked        (mon_locked),
      .i_ingress_los       (ingress_los),
      .i_ingress_stuck     (ingress_stuck),
      .i_ingress_level_fail(ingress_level_fail),
      .i_events            (tb_events | reconf_events)
  );

  // Burst settings and profile requests are driven here, not through the
  // register file, so that the sequencer is tested alone.
  cfg_t            dut_cfg;
  host_req_t       dut_req;
  logic            burst_enable;
  logic            burst_level;
  logic            burst_save;
  level_t          profile_level;
  profile_cmd_t    profile_request;

  logic            flag;
  profile_tag_t    burst_profile;
  profile_status_t profile_status;
  level_result_t   level;
  table_write_t    profile_write;
  logic            profile_done;
  table_t          prefetch_table;
  logic            switch_served;
  logic            save;
  logic            save_valid;
  profile_cmd_t    profile_cmd;
  logic            track_reload;
  burst_events_t   burst_events;

  always_comb begin
    dut_cfg               = cfg;
    dut_cfg.burst_enable  = burst_enable;
    dut_cfg.burst_level   = burst_level;
    dut_cfg.burst_save    = burst_save;
    dut_cfg.profile_level = profile_level;
    dut_req               = host_req;
    dut_req.profile_op    = profile_request.op;
    dut_req.profile_index = profile_request.index;
    dut_req.profile_mode  = profile_request.mode;
    dut_req.profile_l     = profile_request.l;
  end

  eru_reconf u_reconf (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (dut_cfg),
      .i_host_req        (dut_req),
      .i_host_write      (host_write),
      .o_host_write_ready(host_write_ready),
      .i_load_request    (load_request),
      .o_load_grant      (load_grant),
      .i_track_request   (track_request),
      .i_track_write     (track_write),
      .o_track_applied   (track_applied),
      .i_banks           (banks),
      .i_table_info      (table_info),
      .o_table_write     (table_write),
      .o_table_ctrl      (table_ctrl),
      .o_status          (status),
      .o_serve           (reconf_serve),
      .o_target_mode     (target_mode),
      .o_mode_restart    (mode_restart),
      .i_flag            (flag),
      .i_burst_profile   (burst_profile),
      .i_profile_status  (profile_status),
      .i_level           (level),
      .i_profile_write   (profile_write),
      .i_profile_done    (profile_done),
      .o_switch          (switch_served),
      .o_save            (save),
      .o_save_valid      (save_valid),
      .o_profile_cmd     (profile_cmd),
      .o_track_reload    (track_reload),
      .o_burst_events    (burst_events),
      .o_events          (reconf_events)
  );

  eru_table u_table (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_test_en (1'b0),
      .i_write   (table_write),
      .i_ctrl    (table_ctrl),
      .i_prefetch(prefetch_table),
      .i_result  (train_result),
      .o_banks   (banks),
      .o_epochs  (bank_epochs),
      .o_info    (table_info)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // ===========================================================================
  // Event logs
  // ===========================================================================

  // Every entry is the cycle in which the event was seen at the unit ports.
  int unsigned swap_cycles   [            $];
  int          swap_epochs   [            $];
  int          swap_ls       [            $];
  int          swap_modes    [            $];
  int unsigned lead_cycles   [            $];
  int          lead_modes    [            $];
  int unsigned restart_cycles[            $];
  int unsigned copy_cycles   [            $];
  int unsigned busy_rises    [            $];
  int unsigned busy_falls    [            $];
  int unsigned done_cycles   [            $];
  irq_t        done_bits     [            $];
  int unsigned lost_cycles   [            $];
  int unsigned seq_cycles    [            $];
  int          seq_patterns  [            $];
  entry_t      seq_entries   [            $];
  int unsigned host_cycles   [            $];
  int unsigned serve_cycles  [            $];
  int unsigned grant_cycles  [            $];
  int unsigned install_cycles[            $];
  int unsigned applied_cycles[            $];
  int unsigned track_cycles  [            $];
  logic        busy_prev;
  bit          irq_seen      [CYCLE_LIMIT+2];

  localparam irq_t DONE_MASK = irq_t'((1 << IRQ_COMMIT_DONE) | (1 << IRQ_L_CHANGE_DONE)
      | (1 << IRQ_TRAIN_DONE) | (1 << IRQ_TRACK_COMMIT));

  always @(posedge clk) begin
    busy_prev <= rst_n && status.busy;
    irq_seen[cycle] <= irq;
    if (rst_n) begin
      if (table_ctrl.swap) begin
        swap_cycles.push_back(cycle);
        swap_epochs.push_back(int'(table_ctrl.epoch));
        swap_ls.push_back(int'(table_ctrl.l));
        swap_modes.push_back(int'(table_ctrl.mode));
      end
      if (target_mode != table_info.active_mode) begin
        lead_cycles.push_back(cycle);
        lead_modes.push_back(int'(target_mode));
      end
      if (mode_restart) restart_cycles.push_back(cycle);
      if (table_ctrl.copy) copy_cycles.push_back(cycle);
      if (status.busy && !busy_prev) busy_rises.push_back(cycle);
      if (!status.busy && busy_prev) busy_falls.push_back(cycle);
      if ((reconf_events & DONE_MASK) != '0) begin
        done_cycles.push_back(cycle);
        done_bits.push_back(reconf_events & DONE_MASK);
      end
      if (reconf_events[IRQ_STAGING_LOST]) lost_cycles.push_back(cycle);
      if (table_write.valid && table_write.src == SRC_SEQUENCER) begin
        seq_cycles.push_back(cycle);
        seq_patterns.push_back(int'(table_write.pattern));
        seq_entries.push_back(table_write.entry);
      end
      if (table_write.valid && table_write.src == SRC_HOST) host_cycles.push_back(cycle);
      if (reconf_serve) serve_cycles.push_back(cycle);
      if (load_grant) begin
        check(load_request, "load granted with no request");
        grant_cycles.push_back(cycle);
      end
      if (table_ctrl.install) begin
        install_cycles.push_back(cycle);
        check(table_ctrl.swap && load_grant, "install without its swap or grant");
      end
      check(!(table_write.valid && table_write.src == SRC_TRAIN), "trainer write on the port");
      if (track_applied) begin
        applied_cycles.push_back(cycle);
        check(track_write.valid && table_write == track_write,
              "applied tracker write not on the port");
      end
      if (table_write.valid && table_write.src == SRC_TRACK) begin
        track_cycles.push_back(cycle);
        check(track_applied, "tracker write on the port without being applied");
      end
    end
  end

  task automatic clear_logs();
    swap_cycles.delete();
    swap_epochs.delete();
    swap_ls.delete();
    swap_modes.delete();
    lead_cycles.delete();
    lead_modes.delete();
    restart_cycles.delete();
    copy_cycles.delete();
    busy_rises.delete();
    busy_falls.delete();
    done_cycles.delete();
    done_bits.delete();
    lost_cycles.delete();
    seq_cycles.delete();
    seq_patterns.delete();
    seq_entries.delete();
    host_cycles.delete();
    serve_cycles.delete();
    grant_cycles.delete();
    install_cycles.delete();
    applied_cycles.delete();
    track_cycles.delete();
  endtask

  // ===========================================================================
  // Trainer and tracker ports
  // ===========================================================================

  // Tests schedule this traffic by cycle. The trainer holds its request up
  // to the serve cycle and presents its result buffer at the active mode and
  // L, as its second divide after an L change would leave it.
  bit           load_raise    [int unsigned];
  bit           load_drop     [int unsigned];
  bit           track_pulse   [int unsigned];
  table_write_t track_offer   [int unsigned];
  entry_t       train_entries [PATTERNS];
  bit           train_counted [PATTERNS];
  level_t       train_level;
  bit           train_granted;

  always_comb begin
    train_result       = '0;
    train_result.valid = 1'b1;
    train_result.mode  = table_info.active_mode;
    train_result.l     = table_info.active_l;
    train_result.level = train_level;
    for (int q = 0; q < PATTERNS; q++) begin
      train_result.entries[q] = train_entries[q];
      train_result.counted[q] = train_counted[q] &&
          q < 2 ** int'(pattern_width(table_info.active_mode, table_info.active_l));
    end
  end

  initial begin : port_agent
    forever begin
      @(posedge clk);
      if (rst_n && load_grant) train_granted = 1'b1;

      @(negedge clk);
      track_request = track_pulse.exists(cycle);
      track_write   = track_offer.exists(cycle) ? track_offer[cycle] : '0;
      if (!rst_n) begin
        load_request  = 1'b0;
        train_granted = 1'b0;
      end else begin
        if (load_raise.exists(cycle)) load_request = 1'b1;
        if (load_drop.exists(cycle)) load_request = 1'b0;
        if (train_granted) begin
          load_request  = 1'b0;
          train_granted = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Profile store stand-in
  // ===========================================================================

  // A host LOAD writes pattern q in h + 2 + q and ends in h + 65, a SAVE
  // ends in h + 32 and a SET in h + 1.
  entry_t       load_entries[PATTERNS];
  profile_op_t  op_running;
  int unsigned  op_serve;
  int unsigned  op_cycles   [       $];
  profile_cmd_t op_cmds     [       $];
  int unsigned  done_at     [       $];

  function automatic int op_last(input profile_op_t op);
    case (op)
      PROFILE_LOAD: return PATTERNS + 1;
      PROFILE_SAVE: return PATTERNS / 2;
      default:      return 1;
    endcase
  endfunction

  initial begin : profile_agent
    op_running = PROFILE_NONE;
    forever begin
      @(posedge clk);
      if (rst_n && profile_cmd.op != PROFILE_NONE) begin
        check(op_running == PROFILE_NONE, "profile operation served while one runs");
        op_serve   = cycle;
        op_running = profile_cmd.op;
        op_cycles.push_back(cycle);
        op_cmds.push_back(profile_cmd);
      end

      @(negedge clk);
      profile_write = '0;
      profile_done  = 1'b0;
      if (!rst_n) begin
        op_running = PROFILE_NONE;
      end else if (op_running != PROFILE_NONE) begin
        if (op_running == PROFILE_LOAD && cycle >= op_serve + 2
            && cycle <= op_serve + 1 + PATTERNS) begin
          profile_write.valid   = 1'b1;
          profile_write.src     = SRC_SEQUENCER;
          profile_write.pattern = pattern_t'(cycle - op_serve - 2);
          profile_write.entry   = load_entries[cycle-op_serve-2];
        end
        if (cycle == op_serve + op_last(op_running)) begin
          profile_done = 1'b1;
          op_running   = PROFILE_NONE;
          done_at.push_back(cycle);
        end
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  // Inputs change at falling edges and outputs are sampled at rising edges.
  // Every task returns at a falling edge, so a transfer started then has its
  // setup phase in the current cycle and its access phase in the next.
  int unsigned        last_access;
  int unsigned        last_waits;
  logic        [31:0] last_rdata;
  bit                 last_error;

  // One agent drives every transfer, so the transfer body is built once.
  bit                 request_write;
  logic        [11:0] request_addr;
  logic        [31:0] request_data;
  logic        [ 3:0] request_strobes;
  event               request_start;
  event               request_done;

  initial begin : apb_agent
    forever begin
      @(request_start);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = request_write;
      paddr   = request_addr;
      pwdata  = request_data;
      pstrb   = request_write ? request_strobes : 4'h0;
      pprot   = 3'($urandom);
      @(negedge clk);
      penable    = 1'b1;
      last_waits = 0;
      forever begin
        @(posedge clk);
        if (pready) break;
        check(!pslverr && prdata == '0, "response before ready");
        last_waits++;
        if (last_waits > WAIT_LIMIT) begin
          $fatal(1, "tb_reconf: transfer to 0x%03h never completes", request_addr);
        end
      end
      last_access = cycle;
      last_rdata  = prdata;
      last_error  = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      ->request_done;
    end
  end

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strobes);
    request_write   = write;
    request_addr    = addr;
    request_data    = data;
    request_strobes = strobes;
    ->request_start;
    @(request_done);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    transfer(1'b1, addr, data, 4'hF);
    check(!last_error, $sformatf("write 0x%08h to 0x%03h refused", data, addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    transfer(1'b0, addr, '0, 4'h0);
    check(!last_error, $sformatf("read of 0x%03h refused", addr));
    check(last_waits == 0, $sformatf("read of 0x%03h waited", addr));
    data = last_rdata;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    read_reg(addr, value);
    check(value == expected, $sformatf("0x%03h reads 0x%08h, expected 0x%08h", addr, value, expected
          ));
  endtask

  task automatic expect_refused(input bit write, input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strobes);
    transfer(write, addr, data, strobes);
    check(last_error, $sformatf("%s of 0x%03h not refused", write ? "write" : "read", addr));
    check(last_rdata == '0, $sformatf("refused access to 0x%03h returned data", addr));
    check(last_waits == 0, $sformatf("refused access to 0x%03h waited", addr));
  endtask

  task automatic wait_until_end_of(input int unsigned target);
    check(cycle <= target + 1, $sformatf("target cycle %0d already passed", target));
    while (cycle < target + 1) @(negedge clk);
  endtask

  task automatic wait_idle();
    int count;
    count = 0;
    repeat (2) @(negedge clk);
    while (status.busy || status.pend_commit || status.pend_l_change || status.pend_load
           || status.pend_track || load_request || status.pend_switch
           || status.pend_fit || status.pend_profile || op_running != PROFILE_NONE) begin
      @(negedge clk);
      count++;
      if (count > IDLE_LIMIT) $fatal(1, "tb_reconf: sequencer never idle");
    end
    @(negedge clk);
  endtask

  // ===========================================================================
  // Expected tables
  // ===========================================================================

  entry_t       exp_active        [PATTERNS];
  entry_t       exp_shadow        [PATTERNS];
  int           exp_bank;
  int           exp_epoch;
  int           exp_l;
  int           exp_mode;
  bit           exp_acquired;
  bit           exp_staging;
  bit           exp_staging_lost;
  profile_tag_t exp_profile;
  level_t       exp_level;
  bit           exp_refined;
  bit           exp_fitted;
  bit           exp_shadow_fitted;

  function automatic int width_of(input int mode, input int l);
    return (mode == PAM4) ? 2 * l + 2 : l + 1;
  endfunction

  function automatic bit pair_allowed(input int mode, input int l);
    if (mode == NRZ) return l >= L_MIN && l <= L_MAX;
    if (mode == PAM4) return l >= PAM4_SHORTEST && l <= PAM4_LONGEST;
    return 1'b0;
  endfunction

  function automatic int floor_div(input int numerator, input int denominator);
    int quotient;
    quotient = numerator / denominator;
    if (numerator % denominator != 0 && numerator < 0) quotient--;
    return quotient;
  endfunction

  // Reset tables: the longest table of each mode keyed by three NRZ bits, or
  // by the Gray levels of the newest PAM4 symbol and the one before it, and
  // shorter ones collapsed from it phase by phase.
  function automatic int longest_value(input int mode, input int pattern, input int phase);
    int key;
    int newest;
    int previous;
    if (mode == PAM4) begin
      newest   = (pattern >> (2 * PAM4_LONGEST)) % 4;
      previous = (pattern >> (2 * PAM4_LONGEST - 2)) % 4;
      newest   = newest ^ (newest >> 1);
      previous = previous ^ (previous >> 1);
      if (phase == 0) return -192 + 64 * (newest + previous);
      return -192 + 128 * newest;
    end
    key = 0;
    for (int i = L_MAX - 3; i < L_MAX; i++) key += (pattern >> i) & 1;
    return -192 + 128 * key;
  endfunction

  function automatic int reset_value(input int mode, input int l, input int pattern,
                                     input int phase);
    int width;
    int d;
    int sum;
    width = width_of(mode, l);
    d = width_of(mode, (mode == PAM4) ? PAM4_LONGEST : L_MAX) - width;
    if (pattern >= (1 << width) || d == 0) return longest_value(mode, pattern, phase);
    sum = 0;
    for (int j = 0; j < (1 << d); j++) sum += longest_value(mode, pattern * (1 << d) + j, phase);
    return floor_div(sum + (1 << (d - 1)), 1 << d);
  endfunction

  function automatic entry_t reset_pair(input int mode, input int l, input int pattern);
    entry_t entry;
    for (int phase = 0; phase < PHASES; phase++)
    entry[phase] = rep_t'(reset_value(mode, l, pattern, phase));
    return entry;
  endfunction

  function automatic int ones_in(input int value, input int low, input int high);
    int count;
    count = 0;
    for (int i = low; i <= high; i++) count += (value >> i) & 1;
    return count;
  endfunction

  function automatic int gray_of(input int value);
    return value ^ (value >> 1);
  endfunction

  // PAM4 closed form of Section 14.3 keyed at bits i+1..i and i-1..i-2
  function automatic int pam4_form(input int q, input int i, input int phase);
    if (phase == 0) return -192 + 64 * (gray_of((q >> i) % 4) + gray_of((q >> (i - 2)) % 4));
    return -192 + 128 * gray_of((q >> i) % 4);
  endfunction

  // The closed forms of the reset tables below 2^P, and the longest
  // table's own entries above it
  task automatic check_reset_forms();
    int levels[4] = '{-192, -64, 192, 64};
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (SYMBOLS == 128) begin
          check(reset_value(NRZ, 5, q, phase) == -192 + 128 * ones_in(q, 2, 4), "R(NRZ, 5) form");
          if (q < 32)
            check(reset_value(NRZ, 4, q, phase) == -192 + 128 * ones_in(q, 1, 3), "R(NRZ, 4) form");
          check(reset_value(PAM4, 2, q, phase) == pam4_form(q, 4, phase), "R(PAM4, 2) form");
          if (q >= 16)
            check(reset_value(PAM4, 1, q, phase) == pam4_form(q, 4, phase),
                  "R(PAM4, 1) upper entries");
        end
        if (q < 16)
          check(reset_value(NRZ, 3, q, phase) == -192 + 128 * ones_in(q, 0, 2), "R(NRZ, 3) form");
        if (q < 8)
          check(reset_value(NRZ, 2, q, phase) == -128 + 128 * ones_in(q, 0, 1), "R(NRZ, 2) form");
        if (q < 16)
          check(reset_value(PAM4, 1, q, phase) == pam4_form(q, 2, phase), "R(PAM4, 1) form");
      end
    end

    // Symbol values 0, 1, 2 and 3 of the newest symbol give levels -192,
    // -64, +192 and +64, and phase 0 is the mean with the symbol before it.
    for (int value = 0; value < 4; value++) begin
      check(reset_value(PAM4, PAM4_LONGEST, value << (2 * PAM4_LONGEST), 1) == levels[value],
            "PAM4 newest-symbol levels");
    end
    check(reset_value(PAM4, PAM4_LONGEST, 3 << (2 * PAM4_LONGEST) | 2 << (2 * PAM4_LONGEST - 2), 0
          ) == 128 && reset_value(PAM4, PAM4_LONGEST, 1 << (2 * PAM4_LONGEST), 0) == -128,
          "PAM4 boundary levels");
  endtask

  task automatic model_reset();
    // Loops that call tasks are kept rolled here and below, because the
    // simulator inlines every task and would copy it into each iteration.
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      exp_active[p] = reset_pair(NRZ, L_MAX, p);
      exp_shadow[p] = reset_pair(NRZ, L_MAX, p);
    end
    exp_bank          = 0;
    exp_epoch         = 0;
    exp_l             = L_MAX;
    exp_mode          = NRZ;
    exp_acquired      = 1'b0;
    exp_staging       = 1'b0;
    exp_staging_lost  = 1'b0;
    exp_profile       = '0;
    exp_level         = '{mean: rep_t'(0), dev: dev_t'(96)};
    exp_refined       = 1'b0;
    exp_fitted        = 1'b0;
    exp_shadow_fitted = 1'b0;
  endtask

  function automatic logic [31:0] word_of(input entry_t entry);
    return {{7{entry[1][8]}}, entry[1], {7{entry[0][8]}}, entry[0]};
  endfunction

  // Pattern q of the table a same-mode L change from l_from to l_to writes.
  function automatic entry_t transformed(input int l_from, input int l_to, input int q);
    entry_t result;
    int     width_from;
    int     width_to;
    int     d;
    int     sum;
    int     mean;
    width_from = width_of(exp_mode, l_from);
    width_to   = width_of(exp_mode, l_to);
    if (q >= (1 << width_to) || width_to == width_from) return exp_active[q];
    if (width_to > width_from) return exp_active[q/(1<<(width_to-width_from))];
    d = width_from - width_to;
    for (int phase = 0; phase < PHASES; phase++) begin
      sum = 0;
      for (int j = 0; j < (1 << d); j++) sum += int'(exp_active[q*(1<<d)+j][phase]);
      mean = floor_div(sum + (1 << (d - 1)), 1 << d);
      if (mean < -256 || mean > 255) $fatal(1, "tb_reconf: mean %0d out of range", mean);
      result[phase] = rep_t'(mean);
    end
    return result;
  endfunction

  task automatic form_l_change(input int l_to, output entry_t expected[PATTERNS]);
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      expected[q] = transformed(exp_l, l_to, q);
    end
  endtask

  function automatic entry_t random_entry();
    entry_t entry;
    int     extremes[6] = '{-256, 255, -255, 254, 0, -1};
    for (int phase = 0; phase < PHASES; phase++) begin
      if ($urandom_range(3) == 0) entry[phase] = rep_t'(extremes[$urandom_range(5)]);
      else entry[phase] = rep_t'(int'($urandom_range(511)) - 256);
    end
    return entry;
  endfunction

  task automatic model_swap(input entry_t next[PATTERNS], input int l_next);
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      exp_active[p] = next[p];
      exp_shadow[p] = next[p];
    end
    exp_bank          = 1 - exp_bank;
    exp_epoch         = (exp_epoch + 1) % 16;
    exp_l             = l_next;
    exp_refined       = 1'b1;
    exp_shadow_fitted = exp_fitted;
  endtask

  task automatic model_commit();
    exp_fitted = exp_shadow_fitted;
    model_swap(exp_shadow, exp_l);
    exp_acquired = 1'b1;
    exp_staging  = 1'b0;
  endtask

  function automatic logic [31:0] status_word();
    logic [31:0] expected;
    expected = '0;
    expected[3:0] = 4'(exp_epoch);
    expected[6:4] = 3'(exp_l);
    expected[STATUS_MODE_BIT] = 1'(exp_mode);
    expected[13] = exp_staging;
    expected[14] = exp_staging_lost;
    expected[15] = exp_acquired;
    expected[16] = ingress_los;
    expected[17] = ingress_stuck;
    expected[18] = train_status.locked;
    expected[19] = mon_locked;
    return expected;
  endfunction

  task automatic expect_status();
    expect_reg(ADDR_STATUS, status_word());
  endtask

  // BURST_STATUS as the register map places its fields
  function automatic logic [31:0] burst_status_word();
    logic [31:0] expected;
    expected        = '0;
    expected[5:0]   = exp_profile.index;
    expected[6]     = exp_profile.valid;
    expected[7]     = exp_refined;
    expected[13:8]  = profile_status.prefetch.target.index;
    expected[14]    = profile_status.prefetch.target.valid;
    expected[15]    = profile_status.prefetch.complete;
    expected[16]    = profile_status.queued;
    expected[17]    = profile_status.announced.valid;
    expected[18]    = ingress_level_fail;
    expected[19]    = exp_fitted;
    expected[29:24] = profile_status.announced.index;
    return expected;
  endfunction

  task automatic check_tables();
    check(bank_epochs[exp_bank] == 4'(exp_epoch) && bank_epochs[1-exp_bank] == 4'(exp_epoch),
          "bank epochs differ from the model");
    check(table_info.active_fitted == exp_fitted && table_info.shadow_fitted == exp_shadow_fitted,
          $sformatf(
          "fitted bits %0d and %0d, expected %0d and %0d",
          table_info.active_fitted,
          table_info.shadow_fitted,
          exp_fitted,
          exp_shadow_fitted
          ));
    expect_status();
    expect_reg(ADDR_BURST_STATUS, burst_status_word());
    expect_reg(ADDR_ACTIVE_INFO, 32'(exp_bank << 8 | exp_mode << 7 | exp_l << 4 | exp_epoch));
    expect_reg(ADDR_SHADOW_INFO, 32'((1 - exp_bank) << 8 | exp_mode << 7 | exp_l << 4 | exp_epoch));
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      expect_reg(12'(32'h400 + 4 * p), word_of(exp_active[p]));
      expect_reg(12'(32'h500 + 4 * p), word_of(exp_shadow[p]));
    end
  endtask

  // ===========================================================================
  // Operations
  // ===========================================================================

  task automatic write_shadow(input int pattern, input entry_t entry);
    logic [31:0] data;
    data = $urandom;
    data[8:0] = entry[0];
    data[24:16] = entry[1];
    write_reg(12'(32'h500 + 4 * pattern), data);
    exp_shadow[pattern] = entry;
    if (!exp_staging) exp_staging = 1'b1;
  endtask

  // Checks operation index of the logs, served in cycle serve.
  task automatic check_operation(input int index, input int kind, input int unsigned serve,
                                 input int epoch, input int l);
    int unsigned swap_at;
    int unsigned bound;
    irq_t        done;
    bit          granted;
    case (kind)
      KIND_L_CHANGE: begin
        swap_at = serve + PATTERNS;
        bound   = L_CHANGE_CYCLES;
        done    = irq_t'(1 << IRQ_L_CHANGE_DONE);
      end
      KIND_INSTALL: begin
        swap_at = serve;
        bound   = COMMIT_CYCLES;
        done    = irq_t'(1 << IRQ_TRAIN_DONE);
      end
      KIND_TRACK: begin
        swap_at = serve;
        bound   = COMMIT_CYCLES;
        done    = irq_t'(1 << IRQ_TRACK_COMMIT);
      end
      default: begin
        swap_at = serve;
        bound   = COMMIT_CYCLES;
        done    = irq_t'(1 << IRQ_COMMIT_DONE);
      end
    endcase
    if (swap_cycles.size() <= index || copy_cycles.size() <= index || busy_rises.size() <= index
        || busy_falls.size() <= index || done_cycles.size() <= index
        || serve_cycles.size() <= index) begin
      check(1'b0, $sformatf("operation %0d served in %0d left no complete log", index, serve));
      return;
    end
    check(serve_cycles[index] == serve, $sformatf(
          "serve output in %0d, expected %0d", serve_cycles[index], serve));
    granted = 1'b0;
    foreach (grant_cycles[i]) if (grant_cycles[i] == serve) granted = 1'b1;
    check((kind == KIND_INSTALL) == granted, $sformatf(
          "load grant %s in the serve cycle %0d", granted ? "raised" : "missing", serve));
    check(swap_cycles[index] == swap_at, $sformatf(
          "swap in %0d, expected %0d", swap_cycles[index], swap_at));
    check(swap_epochs[index] == epoch, $sformatf(
          "swap epoch %0d, expected %0d", swap_epochs[index], epoch));
    check(swap_ls[index] == l, $sformatf("swap L %0d, expected %0d", swap_ls[index], l));
    check(copy_cycles[index] == swap_at + DRAIN + 1, $sformatf(
          "copy in %0d, expected %0d", copy_cycles[index], swap_at + DRAIN + 1));
    check(busy_rises[index] == serve + 1, $sformatf(
          "BUSY rose in %0d, expected %0d", busy_rises[index], serve + 1));
    check(busy_falls[index] == serve + bound, $sformatf(
          "BUSY fell in %0d, expected %0d", busy_falls[index], serve + bound));
    check(done_cycles[index] == serve + bound - 1, $sformatf(
          "done event in %0d, expected %0d", done_cycles[index], serve + bound - 1));
    check(done_bits[index] == done, $sformatf(
          "done bits 0x%03h, expected 0x%03h", done_bits[index], done));
  endtask

  task automatic check_counts(input int operations);
    check(swap_cycles.size() == operations, $sformatf(
          "%0d swaps, expected %0d", swap_cycles.size(), operations));
    check(copy_cycles.size() == operations, $sformatf(
          "%0d copies, expected %0d", copy_cycles.size(), operations));
    check(done_cycles.size() == operations, $sformatf(
          "%0d done events, expected %0d", done_cycles.size(), operations));
    check(serve_cycles.size() == operations, $sformatf(
          "%0d serve cycles, expected %0d", serve_cycles.size(), operations));
  endtask

  // Checks the pattern writes of an L change served in cycle serve.
  task automatic check_l_change_writes(input int first, input int unsigned serve,
                                       input entry_t expected[PATTERNS]);
    if (seq_cycles.size() < first + PATTERNS) begin
      check(1'b0, $sformatf(
            "%0d sequencer writes, expected %0d", seq_cycles.size(), first + PATTERNS));
      return;
    end
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      check(seq_cycles[first+q] == serve + 1 + q, $sformatf(
            "pattern write %0d in %0d, expected %0d", q, seq_cycles[first+q], serve + 1 + q));
      check(seq_patterns[first+q] == q, $sformatf(
            "write %0d went to pattern %0d", q, seq_patterns[first+q]));
      check(seq_entries[first+q] == expected[q], $sformatf(
            "L change from %0d, pattern %0d: 0x%05h, expected 0x%05h",
            exp_l,
            q,
            seq_entries[first+q],
            expected[q]
            ));
    end
  endtask

  task automatic commit_idle();
    int unsigned serve;
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    check(status.pend_commit && !status.busy, "PEND_COMMIT low in the serve cycle of its arrival");
    @(negedge clk);
    check(!status.pend_commit && status.busy, "PEND_COMMIT high after its serve");
    wait_idle();
    check_counts(1);
    check_operation(0, KIND_COMMIT, serve, (exp_epoch + 1) % 16, exp_l);
    check(seq_cycles.size() == 0, "commit wrote the shadow");
    model_commit();
  endtask

  task automatic l_change_idle(input int l_to);
    int unsigned serve;
    entry_t      expected[PATTERNS];
    write_reg(ADDR_L_NEXT, 32'(exp_mode << 8 | l_to));
    form_l_change(l_to, expected);
    clear_logs();
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    serve = last_access + 1;
    check(status.pend_l_change && !status.busy,
          "PEND_L_CHANGE low in the serve cycle of its arrival");
    @(negedge clk);
    check(!status.pend_l_change && status.busy, "PEND_L_CHANGE high after its serve");
    wait_idle();
    check_counts(1);
    check_operation(0, KIND_L_CHANGE, serve, (exp_epoch + 1) % 16, l_to);
    check_l_change_writes(0, serve, expected);
    check(swap_modes.size() == 1 && swap_modes[0] == exp_mode,
          "same-mode L change swapped the mode");
    check(lead_cycles.size() == 0 && restart_cycles.size() == 0,
          "same-mode L change moved the target mode or restarted training");
    model_swap(expected, l_to);
    if (exp_staging) begin
      exp_staging      = 1'b0;
      exp_staging_lost = 1'b1;
    end
  endtask

  task automatic load_random_table();
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      write_shadow(p, random_entry());
    end
    commit_idle();
  endtask

  // ===========================================================================
  // Training installs and tracker commits
  // ===========================================================================

  // A result buffer with about one pattern in five not counted
  task automatic prepare_load();
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      train_entries[q] = random_entry();
      train_counted[q] = $urandom_range(4) != 0;
    end
    train_counted[0] = 1'b0;
    train_counted[1] = 1'b1;
    train_level.mean = rep_t'(int'($urandom_range(100)) - 50);
    train_level.dev  = dev_t'($urandom_range(200, 20));
  endtask

  // The shadow after an install at the active mode and L: counted patterns
  // below 2^P from the buffer, every other from the active bank
  task automatic model_load();
    entry_t next  [PATTERNS];
    int     width;
    width = width_of(exp_mode, exp_l);
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      next[q] = (train_counted[q] && q < 2 ** width) ? train_entries[q] : exp_active[q];
    end
    model_swap(next, exp_l);
    exp_level    = train_level;
    exp_acquired = 1'b1;
    if (exp_staging) begin
      exp_staging      = 1'b0;
      exp_staging_lost = 1'b1;
    end
  endtask

  task automatic model_track_commit();
    exp_fitted = exp_shadow_fitted;
    model_swap(exp_shadow, exp_l);
  endtask

  // The install of a request served in cycle serve took no port write.
  task automatic check_install(input int unsigned serve);
    int unsigned expected[$];
    expected = '{serve};
    expect_cycles("install", install_cycles, expected);
  endtask

  function automatic table_write_t random_offer();
    table_write_t offer;
    offer.valid   = 1'b1;
    offer.src     = SRC_TRACK;
    offer.pattern = pattern_t'($urandom_range(PATTERNS - 1));
    offer.entry   = random_entry();
    return offer;
  endfunction

  task automatic apply_offer(input int unsigned at);
    exp_shadow[track_offer[at].pattern] = track_offer[at].entry;
  endtask

  // Compares the applied tracker candidates and their port writes with the
  // cycles given.
  task automatic check_applied(input int unsigned expected[$]);
    check(applied_cycles.size() == expected.size() && track_cycles.size() == expected.size(),
          $sformatf(
          "%0d candidates applied and %0d written, expected %0d",
          applied_cycles.size(),
          track_cycles.size(),
          expected.size()
          ));
    foreach (expected[i]) begin
      if (i < applied_cycles.size() && i < track_cycles.size()) begin
        check(applied_cycles[i] == expected[i] && track_cycles[i] == expected[i], $sformatf(
              "candidate applied in %0d, expected %0d", applied_cycles[i], expected[i]));
      end
    end
  endtask

  // An install to an idle sequencer, with STATUS read in the cycles before
  // and after its serve cycle and tracker candidates around it.
  task automatic load_idle();
    int unsigned request;
    int unsigned offers  [$];
    int unsigned expected[$];
    int          epoch;
    check(!exp_staging, "load_idle needs staging off");
    prepare_load();
    clear_burst_logs();
    request = cycle + 3;
    load_raise[request] = 1'b1;
    offers = '{
        request - 1,
        request,
        request + 1,
        request + COMMIT_CYCLES - 1,
        request + COMMIT_CYCLES
    };
    foreach (offers[i]) track_offer[offers[i]] = random_offer();
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == request - 2, "STATUS read before the install misplaced");
    check(last_rdata[15] == exp_acquired && !last_rdata[8] && !last_rdata[11],
          "ACQUIRED, BUSY or PEND_LOAD wrong before the install");

    // served in its arrival cycle, so PEND_LOAD reads 1 there and BUSY 0,
    // and the swap of that cycle sets ACQUIRED and the epoch after it
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == request, "STATUS read in the install serve cycle misplaced");
    check(
        !last_rdata[8] && last_rdata[11] && last_rdata[15] == exp_acquired
          && last_rdata[3:0] == 4'(exp_epoch),
        "STATUS wrong in the install serve cycle");
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == request + 2, "STATUS read after the install serve misplaced");
    check(
        last_rdata[8] && last_rdata[15] && !last_rdata[11]
          && last_rdata[3:0] == 4'((exp_epoch + 1) % 16),
        "STATUS wrong after the install serve");
    wait_idle();
    check_counts(1);
    check(grant_cycles.size() == 1 && grant_cycles[0] == request, "install grant misplaced");
    epoch = exp_epoch;
    check_operation(0, KIND_INSTALL, request, (epoch + 1) % 16, exp_l);
    check_install(request);
    expected = '{request + DRAIN + 1};
    expect_cycles("tracker reload at the install's copy", reload_cycles, expected);
    expected = '{request - 1, request + COMMIT_CYCLES};
    check_applied(expected);
    apply_offer(request - 1);
    model_load();
    apply_offer(request + COMMIT_CYCLES);
    check_tables();
    check_bank_tags();
    check(table_info.active_refined, "install left the refined bit clear");
  endtask

  task automatic track_idle();
    int unsigned request;
    clear_logs();
    request = cycle + 1;
    track_pulse[request] = 1'b1;
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == request && !last_rdata[8] && last_rdata[12],
          "BUSY or PEND_TRACK wrong in the serve cycle of the tracker request");
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_rdata[8] && !last_rdata[12], "BUSY or PEND_TRACK wrong after the tracker serve");
    wait_idle();
    check_counts(1);
    check_operation(0, KIND_TRACK, request, (exp_epoch + 1) % 16, exp_l);
    model_track_commit();
  endtask

  // ===========================================================================
  // Burst mode
  // ===========================================================================


  int unsigned switch_cycles   [$];
  int unsigned prefetch_cycles [$];
  int unsigned reload_cycles   [$];
  int unsigned save_cycles     [$];
  bit          save_valids     [$];
  level_t      save_levels     [$];
  int unsigned late_cycles     [$];
  int unsigned burst_cycles    [$];
  int unsigned cancel_cycles   [$];
  int unsigned op_done_cycles  [$];
  int unsigned fit_done_cycles [$];
  int unsigned pend_fit_cycles [$];
  int unsigned pend_load_cycles[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (switch_served) switch_cycles.push_back(cycle);
      if (table_ctrl.prefetch) begin
        prefetch_cycles.push_back(cycle);
        check(table_ctrl.swap, "prefetch write without a swap");
      end
      if (track_reload) reload_cycles.push_back(cycle);
      if (save) begin
        save_cycles.push_back(cycle);
        save_valids.push_back(save_valid);
        save_levels.push_back(table_info.active_level);
      end
      if (burst_events.late) begin
        late_cycles.push_back(cycle);
        check(reconf_events[IRQ_BURST_LATE], "late burst without its event");
      end
      if (burst_events.burst) burst_cycles.push_back(cycle);
      if (reconf_events[IRQ_CANCELLED]) cancel_cycles.push_back(cycle);
      if (reconf_events[IRQ_PROFILE_DONE]) op_done_cycles.push_back(cycle);
      if (reconf_events[IRQ_FIT_DONE]) fit_done_cycles.push_back(cycle);
      if (status.pend_fit) pend_fit_cycles.push_back(cycle);
      if (status.pend_load) pend_load_cycles.push_back(cycle);
    end
  end

  task automatic clear_burst_logs();
    clear_logs();
    switch_cycles.delete();
    prefetch_cycles.delete();
    reload_cycles.delete();
    save_cycles.delete();
    save_valids.delete();
    save_levels.delete();
    late_cycles.delete();
    burst_cycles.delete();
    cancel_cycles.delete();
    op_done_cycles.delete();
    fit_done_cycles.delete();
    pend_fit_cycles.delete();
    pend_load_cycles.delete();
    op_cycles.delete();
    op_cmds.delete();
    done_at.delete();
  endtask

  function automatic string cycles_of(input int unsigned cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
    return (cycles.size() == 0) ? " none" : text;
  endfunction

  task automatic expect_cycles(input string name, input int unsigned cycles[$],
                               input int unsigned expected[$]);
    check(cycles == expected, $sformatf(
          "%s in%s, expected%s", name, cycles_of(cycles), cycles_of(expected)));
  endtask

  // A profile's metadata with an allowed mode and L and random references
  function automatic profile_meta_t random_meta(input bit valid);
    profile_meta_t meta;
    meta.valid = valid;
    if ($urandom_range(3) == 0) begin
      meta.mode = MODE_PAM4;
      meta.l    = l_t'($urandom_range(PAM4_LONGEST, PAM4_SHORTEST));
    end else begin
      meta.mode = MODE_NRZ;
      meta.l    = l_t'($urandom_range(L_MAX, L_MIN));
    end
    meta.level.mean = rep_t'(int'($urandom_range(80)) - 40);
    meta.level.dev  = dev_t'($urandom_range(160, 40));
    return meta;
  endfunction

  entry_t next_entries[PATTERNS];

  task automatic random_table_into(output entry_t entries[PATTERNS]);
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      entries[p] = random_entry();
    end
  endtask

  // The prefetch bank as the profile store presents it
  task automatic set_prefetch(input int profile, input bit complete, input profile_meta_t meta,
                              input entry_t entries[PATTERNS]);
    profile_status.prefetch.complete = complete;
    profile_status.prefetch.target   = '{valid: 1'b1, index: profile_t'(profile)};
    profile_status.prefetch.meta     = meta;
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      prefetch_table[p] = entries[p];
    end
  endtask

  // Called at a falling edge, the flag arrives in the current cycle.
  task automatic raise_flag(input bit has_profile, input int profile);
    flag          = 1'b1;
    burst_profile = '{valid: has_profile, index: profile_t'(profile)};
    @(negedge clk);
    flag          = 1'b0;
    burst_profile = '0;
  endtask

  task automatic raise_level(input level_t measured);
    level.valid = 1'b1;
    level.level = measured;
    @(negedge clk);
    level = '0;
  endtask

  task automatic request_profile(input profile_op_t op, input int profile, input int mode,
                                 input int l);
    profile_request.op    = op;
    profile_request.index = profile_t'(profile);
    profile_request.mode  = mode_t'(mode);
    profile_request.l     = l_t'(l);
    @(negedge clk);
    profile_request = '0;
  endtask

  task automatic model_switch(input entry_t entries[PATTERNS], input profile_meta_t meta,
                              input int profile);
    model_swap(entries, int'(meta.l));
    exp_mode          = int'(meta.mode);
    exp_acquired      = meta.valid;
    exp_profile       = '{valid: 1'b1, index: profile_t'(profile)};
    exp_level         = meta.level;
    exp_refined       = 1'b0;
    exp_fitted        = 1'b0;
    exp_shadow_fitted = 1'b0;
    if (exp_staging) begin
      exp_staging      = 1'b0;
      exp_staging_lost = 1'b1;
    end
  endtask

  task automatic check_bank_tags();
    check(table_info.active_profile == exp_profile && table_info.shadow_profile == exp_profile,
          $sformatf(
          "profile tags %0d:%0d and %0d:%0d, expected %0d:%0d",
          table_info.active_profile.valid,
          table_info.active_profile.index,
          table_info.shadow_profile.valid,
          table_info.shadow_profile.index,
          exp_profile.valid,
          exp_profile.index
          ));
    check(table_info.active_level == exp_level && table_info.shadow_level == exp_level,
          "bank level references differ from the model");
  endtask

  // Checks a swapping switch served in cycle serve and its drain.
  task automatic check_switch(input int unsigned serve, input int epoch, input profile_meta_t meta);
    int unsigned expected[$];
    expected = '{serve};
    expect_cycles("switch", switch_cycles, expected);
    expect_cycles("prefetch write", prefetch_cycles, expected);
    expect_cycles("swap", swap_cycles, expected);
    expected = '{serve + DRAIN + 1};
    expect_cycles("copy", copy_cycles, expected);
    expect_cycles("tracker reload", reload_cycles, expected);
    expected = '{serve + COMMIT_CYCLES};
    expect_cycles("BUSY fall", busy_falls, expected);
    if (swap_epochs.size() == 1) begin
      check(
          swap_epochs[0] == epoch && swap_ls[0] == int'(meta.l) && swap_modes[0] == int'(meta.mode),
          "switch swapped the wrong epoch, L or mode");
    end
    check(done_cycles.size() == 0, "switch raised a done event");
  endtask

  // A switch to profile, ready in its flag's cycle, with the save bit given
  task automatic switch_in_time(input int profile, input bit save_on);
    int unsigned   arrival;
    int            epoch;
    int unsigned   expected        [$];
    profile_meta_t meta;
    bit            acquired_before;
    bit            refined_before;
    profile_tag_t  outgoing;
    level_t        outgoing_level;
    meta = random_meta($urandom_range(3) != 0);
    random_table_into(next_entries);
    set_prefetch(profile, 1'b1, meta, next_entries);
    burst_save = save_on;
    outgoing = exp_profile;
    outgoing_level = exp_level;
    acquired_before = exp_acquired;
    refined_before = exp_refined;
    epoch = (exp_epoch + 1) % 16;
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, profile);
    check(table_info.active_profile == '{valid: 1'b1, index: profile_t'(profile)},
          "profile tag not active in the cycle after the switch");
    wait_idle();
    check_switch(arrival, epoch, meta);
    check(late_cycles.size() == 0, "switch in time reported late");
    expected = '{arrival};
    expect_cycles("burst event", burst_cycles, expected);
    if (save_on && outgoing.valid && refined_before) begin
      expect_cycles("save", save_cycles, expected);
      check(save_valids.size() == 1 && save_valids[0] == acquired_before,
            "save valid bit is not ACQUIRED before the switch");
      check(save_levels.size() == 1 && save_levels[0] == outgoing_level,
            "saved bank does not carry the references of its last swap");
    end else begin
      check(save_cycles.size() == 0,
            "save without SAVE, without an outgoing profile or of a bank only fits changed");
    end
    model_switch(next_entries, meta, profile);
    check_tables();
    check_bank_tags();
  endtask

  task automatic test_switch();
    int unsigned   arrival;
    int unsigned   serve;
    int unsigned   expected[$];
    int            epoch;
    profile_meta_t meta;

    burst_enable = 1'b1;

    // ready switches, without and with the save
    switch_in_time(1, 1'b0);
    switch_in_time(2, 1'b1);
    switch_in_time(1, 1'b1);

    // the prefetch completes five cycles after the flag
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(3, 1'b0, meta, next_entries);
    epoch = (exp_epoch + 1) % 16;
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, 3);
    check(status.pend_switch, "late switch not pending");
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == arrival + 2 && last_rdata[STATUS_PEND_SWITCH] && !last_rdata[8],
          "STATUS.PEND_SWITCH low or BUSY high while a late switch waits");
    wait_until_end_of(arrival + 4);
    profile_status.prefetch.complete = 1'b1;
    wait_idle();
    check_switch(arrival + 5, epoch, meta);
    expected = '{arrival};
    expect_cycles("late burst", late_cycles, expected);
    model_switch(next_entries, meta, 3);
    check_tables();
    check_bank_tags();

    // a flag during a commit's drain waits for the copy
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(2, 1'b1, meta, next_entries);
    clear_burst_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    model_commit();
    wait_until_end_of(serve + 9);
    arrival = cycle;
    raise_flag(1'b1, 2);
    epoch = (exp_epoch + 1) % 16;
    wait_idle();
    expected = '{arrival};
    expect_cycles("late burst", late_cycles, expected);
    expected = '{serve + COMMIT_CYCLES};
    expect_cycles("switch after a drain", switch_cycles, expected);
    check(swap_cycles.size() == 2 && swap_cycles[1] == serve + COMMIT_CYCLES,
          "switch swap not after the drain");
    model_switch(next_entries, meta, 2);
    check_tables();
    check_bank_tags();

    // a burst without a profile gets no switch and is late
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b0, 0);
    wait_idle();
    expected = '{arrival};
    expect_cycles("late burst", late_cycles, expected);
    check(switch_cycles.size() == 0 && swap_cycles.size() == 0,
          "switch for a burst without profile");

    // the active profile again: served in its cycle without a swap
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, 2);
    check(!status.busy, "same-profile switch locked the shadow");
    wait_idle();
    expected = '{arrival};
    expect_cycles("same-profile switch", switch_cycles, expected);
    check(swap_cycles.size() == 0 && late_cycles.size() == 0 && save_cycles.size() == 0,
          "same-profile switch swapped, saved or was late");
    check_tables();
    check_bank_tags();

    // a later flag replaces a waiting switch
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(1, 1'b0, meta, next_entries);
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, 1);
    repeat (3) @(negedge clk);
    set_prefetch(3, 1'b0, meta, next_entries);
    raise_flag(1'b1, 3);
    profile_status.prefetch.target   = '{valid: 1'b1, index: profile_t'(1)};
    profile_status.prefetch.complete = 1'b1;
    repeat (4) @(negedge clk);
    check(switch_cycles.size() == 0 && status.pend_switch, "replaced switch served");
    arrival = cycle;
    profile_status.prefetch.target = '{valid: 1'b1, index: profile_t'(3)};
    epoch = (exp_epoch + 1) % 16;
    wait_idle();
    check_switch(arrival, epoch, meta);
    check(late_cycles.size() == 2, "both waiting bursts not late");
    model_switch(next_entries, meta, 3);
    check_tables();
    check_bank_tags();

    // clearing ENABLE drops a waiting switch
    set_prefetch(1, 1'b0, meta, next_entries);
    clear_burst_logs();
    raise_flag(1'b1, 1);
    burst_enable = 1'b0;
    @(negedge clk);
    profile_status.prefetch.complete = 1'b1;
    repeat (3) @(negedge clk);
    check(switch_cycles.size() == 0 && !status.pend_switch, "switch kept after ENABLE cleared");
    burst_enable = 1'b1;
    wait_idle();
    check(switch_cycles.size() == 0, "dropped switch served");

    // a flag arriving after ENABLE is cleared still acts, without a profile
    burst_enable = 1'b0;
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b0, 0);
    wait_idle();
    expected = '{arrival};
    expect_cycles("burst event with ENABLE clear", burst_cycles, expected);
    expect_cycles("late burst with ENABLE clear", late_cycles, expected);
    burst_enable = 1'b1;
  endtask

  // ===========================================================================
  // Burst switch against other operations
  // ===========================================================================

  task automatic test_switch_abandon();
    int unsigned   serve;
    int unsigned   arrival;
    int unsigned   request;
    int unsigned   expected     [$];
    int            l_to;
    int            epoch;
    profile_meta_t meta;
    profile_meta_t profile_meta;

    burst_enable = 1'b1;

    // an L change before its swap is cancelled
    l_to = (exp_mode == NRZ) ? ((exp_l == L_MAX) ? L_MIN : L_MAX)
                             : ((exp_l == PAM4_LONGEST) ? PAM4_SHORTEST : PAM4_LONGEST);
    write_reg(ADDR_L_NEXT, 32'(exp_mode << 8 | l_to));
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(2, 1'b1, meta, next_entries);
    clear_burst_logs();
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    serve = last_access + 1;
    wait_until_end_of(serve + 9);
    arrival = cycle;
    epoch   = (exp_epoch + 1) % 16;
    raise_flag(1'b1, 2);
    wait_idle();
    check_switch(arrival, epoch, meta);
    expected = '{arrival};
    expect_cycles("cancelled event", cancel_cycles, expected);
    check(seq_cycles.size() == 10 && seq_cycles[9] == arrival,
          "L change writes not stopped by the switch");
    check(late_cycles.size() == 0, "switch over an L change reported late");
    model_switch(next_entries, meta, 2);
    check_tables();
    check_bank_tags();

    // a switch outranks an install request of the same cycle, and the
    // trainer withdraws it while its profile is away and presents it again
    prepare_load();
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(1, 1'b1, meta, next_entries);
    clear_burst_logs();
    arrival = cycle + 1;
    epoch = (exp_epoch + 1) % 16;
    load_raise[arrival] = 1'b1;
    load_drop[arrival+1] = 1'b1;
    @(negedge clk);
    raise_flag(1'b1, 1);
    wait_idle();
    expected = '{arrival};
    expect_cycles("install request beside the flag", pend_load_cycles, expected);
    check(grant_cycles.size() == 0 && install_cycles.size() == 0,
          "install served beside a ready switch");
    check_switch(arrival, epoch, meta);
    model_switch(next_entries, meta, 1);
    profile_meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(2, 1'b1, profile_meta, next_entries);
    clear_burst_logs();
    arrival = cycle;
    load_raise[arrival+1] = 1'b1;
    raise_flag(1'b1, 2);
    wait_idle();
    expected = '{arrival + COMMIT_CYCLES};
    expect_cycles("install grant after the switch back", grant_cycles, expected);
    expect_cycles("install", install_cycles, expected);
    expected = '{arrival, arrival + COMMIT_CYCLES};
    expect_cycles("switch and install swaps", swap_cycles, expected);
    model_switch(next_entries, profile_meta, 2);
    model_load();
    check_tables();
    check_bank_tags();

    // a flag in the drain of an install is late, and its switch saves the
    // installed bank valid with the buffer's references
    burst_save = 1'b1;
    prepare_load();
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(1, 1'b1, meta, next_entries);
    clear_burst_logs();
    request = cycle + 1;
    load_raise[request] = 1'b1;
    wait_until_end_of(request + 9);
    arrival = cycle;
    raise_flag(1'b1, 1);
    wait_idle();
    expected = '{request};
    expect_cycles("install before the flag", grant_cycles, expected);
    expected = '{arrival};
    expect_cycles("late burst in the install's drain", late_cycles, expected);
    expected = '{request + COMMIT_CYCLES};
    expect_cycles("switch after the install's copy", switch_cycles, expected);
    expect_cycles("save of the installed bank", save_cycles, expected);
    check(save_valids.size() == 1 && save_valids[0] && save_levels[0] == train_level,
          "installed bank not saved valid with the buffer's references");
    model_load();
    model_switch(next_entries, meta, 1);
    check_tables();
    check_bank_tags();
    burst_save = 1'b0;

    // pending host commit and L change are cancelled, a tracker commit waits
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(3, 1'b1, meta, next_entries);
    clear_burst_logs();
    serve = cycle + 1;
    track_pulse[serve] = 1'b1;
    wait_until_end_of(serve + 2);
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    track_pulse[cycle+1] = 1'b1;
    wait_until_end_of(serve + 19);
    arrival = cycle;
    raise_flag(1'b1, 3);
    model_track_commit();
    epoch = (exp_epoch + 1) % 16;
    wait_idle();
    expected = '{serve + COMMIT_CYCLES};
    expect_cycles("switch after the tracker drain", switch_cycles, expected);
    expect_cycles("cancelled event", cancel_cycles, expected);
    check(
        swap_cycles.size() == 3 && serve_cycles.size() == 3
          && serve_cycles[2] == serve + 2 * COMMIT_CYCLES,
        "pending commit or L change served after the switch, or tracker commit lost");
    model_switch(next_entries, meta, 3);
    model_track_commit();
    check_tables();
    check_bank_tags();

    // host staging is lost at a switch
    write_shadow(4, random_entry());
    meta = random_meta(1'b0);
    random_table_into(next_entries);
    set_prefetch(2, 1'b1, meta, next_entries);
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, 2);
    wait_idle();
    expected = '{arrival};
    expect_cycles("staging lost", lost_cycles, expected);
    model_switch(next_entries, meta, 2);
    check_tables();
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    expect_status();
  endtask

  // ===========================================================================
  // Level fit
  // ===========================================================================

  function automatic int fit_gain_of(input int deviation, input int reference);
    int gain;
    if (reference == 0) return 512;
    gain = (512 * deviation + reference) / (2 * reference);
    return (gain < 128) ? 128 : (gain > 512) ? 512 : gain;
  endfunction

  function automatic entry_t fitted(input entry_t entry, input level_t measured,
                                    input level_t reference, input int gain);
    entry_t result;
    int     value;
    for (int phase = 0; phase < PHASES; phase++) begin
      value = int'(measured.mean) +
          floor_div(gain * (int'(entry[phase]) - int'(reference.mean)) + 128, 256);
      value = (value < -256) ? -256 : (value > 255) ? 255 : value;
      result[phase] = rep_t'(value);
    end
    return result;
  endfunction

  // A fit served in cycle serve with the given level, its writes, swap,
  // unlock, done event and BURST_FIT.
  task automatic check_fit(input int unsigned serve, input level_t measured);
    int          gain;
    int unsigned expected       [       $];
    entry_t      result         [PATTERNS];
    bit          refined_before;
    gain = fit_gain_of(int'(measured.dev), int'(exp_level.dev));
    if (seq_cycles.size() != PATTERNS) begin
      check(1'b0, $sformatf("%0d fit writes, expected %0d", seq_cycles.size(), PATTERNS));
      return;
    end
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      result[q] = fitted(exp_active[q], measured, exp_level, gain);
      check(seq_cycles[q] == serve + FIT_FIRST_WRITE + q && seq_patterns[q] == q, $sformatf(
            "fit write %0d in %0d to pattern %0d", q, seq_cycles[q], seq_patterns[q]));
      check(seq_entries[q] == result[q], $sformatf(
            "fit pattern %0d: 0x%05h, expected 0x%05h", q, seq_entries[q], result[q]));
    end
    // an install may follow the fit
    expected = '{serve + FIT_SWAP};
    expect_cycles("fit swap", swap_cycles[0:0], expected);
    expected = '{serve + FIT_SWAP + DRAIN + 1};
    expect_cycles("fit done", fit_done_cycles, expected);
    expected = '{serve + FIT_SWAP + DRAIN + 2};
    expect_cycles("BUSY fall after a fit", busy_falls[0:0], expected);
    check(status.fit_gain == gain_t'(gain) && status.fit_mean == measured.mean,
          "BURST_FIT gain or mean differs");
    refined_before = exp_refined;
    model_swap(result, exp_l);
    exp_level = measured;
    exp_refined = refined_before;
    exp_fitted = 1'b1;
    exp_shadow_fitted = 1'b1;
  endtask

  task automatic test_level_fit();
    int unsigned   serve;
    int unsigned   arrival;
    int unsigned   expected    [$];
    level_t        measured;
    profile_meta_t meta;
    gain_t         gain_before;

    burst_enable = 1'b1;
    burst_level  = 1'b1;

    // measurement after the switch: served in the cycle it is done
    /*verilator unroll_disable*/
    for (int i = 0; i < 4; i++) begin
      switch_in_time(i % 2 + 1, 1'b0);
      measured.mean = rep_t'(int'($urandom_range(100)) - 50);
      measured.dev  = dev_t'(i == 3 ? 511 : $urandom_range(200, 20));
      if (i == 2) measured.dev = dev_t'(exp_level.dev / 4);
      clear_burst_logs();
      gain_before = status.fit_gain;
      serve = cycle;
      raise_level(measured);
      wait_until_end_of(serve + FIT_FIRST_WRITE - 1);
      check(status.fit_gain == gain_before, "BURST_FIT changed before the end of t + 16");
      wait_idle();
      check_fit(serve, measured);
      check_tables();
      check_bank_tags();
    end

    // measurement before a late switch: pending from the switch, served
    // after its drain
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(3, 1'b0, meta, next_entries);
    clear_burst_logs();
    arrival = cycle;
    raise_flag(1'b1, 3);
    measured.mean = rep_t'(int'($urandom_range(100)) - 50);
    measured.dev  = dev_t'($urandom_range(200, 20));
    raise_level(measured);
    check(!status.pend_fit, "fit pending before its switch");
    wait_until_end_of(arrival + 8);
    profile_status.prefetch.complete = 1'b1;
    serve = cycle;
    wait_until_end_of(serve + COMMIT_CYCLES);
    expected = '{serve};
    expect_cycles("switch", switch_cycles, expected);
    check(pend_fit_cycles.size() != 0 && pend_fit_cycles[0] == serve,
          "fit not pending from the switch cycle");
    model_switch(next_entries, meta, 3);
    clear_burst_logs();
    wait_idle();
    check_fit(serve + COMMIT_CYCLES, measured);
    check_tables();
    check_bank_tags();

    // LEVEL off: no fit
    burst_level = 1'b0;
    clear_burst_logs();
    raise_level(measured);
    wait_idle();
    check(serve_cycles.size() == 0, "fit served with LEVEL off");
    burst_level = 1'b1;

    // a flag before the fit's swap: with a switch it takes the shadow, and
    // without one the active bank is copied back in the next cycle
    clear_burst_logs();
    serve = cycle;
    raise_level(measured);
    wait_until_end_of(serve + 28);
    arrival = cycle;
    raise_flag(1'b0, 0);
    wait_idle();
    expected = '{arrival + 1};
    expect_cycles("copy after an ended fit", copy_cycles, expected);
    expected = '{arrival + 2};
    expect_cycles("BUSY fall after an ended fit", busy_falls, expected);
    check(swap_cycles.size() == 0 && fit_done_cycles.size() == 0, "ended fit swapped");
    check(status.fit_gain == gain_t'(fit_gain_of(int'(measured.dev), int'(exp_level.dev)
          )) && status.fit_mean == measured.mean,
          "BURST_FIT not taken by a fit ended after t + 16");
    check_tables();
    check_bank_tags();

    switch_in_time(1, 1'b0);
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(2, 1'b1, meta, next_entries);
    clear_burst_logs();
    serve = cycle;
    raise_level(measured);
    wait_until_end_of(serve + 28);
    arrival = cycle;
    raise_flag(1'b1, 2);
    wait_idle();
    check_switch(arrival, (exp_epoch + 1) % 16, meta);
    check(seq_cycles.size() == 30 - FIT_FIRST_WRITE, "fit writes not stopped by the switch");
    check(fit_done_cycles.size() == 0, "abandoned fit raised its done event");
    model_switch(next_entries, meta, 2);
    check_tables();
    check_bank_tags();

    // a fit to a zero deviation, then a flag of the same profile and a fit
    // against that reference, which takes the largest gain
    /*verilator unroll_disable*/
    for (int i = 0; i < 2; i++) begin
      measured.mean = rep_t'(int'($urandom_range(60)) - 30);
      measured.dev  = (i == 0) ? '0 : dev_t'($urandom_range(200, 20));
      if (i == 1) begin
        clear_burst_logs();
        arrival = cycle;
        raise_flag(1'b1, 2);
        expected = '{arrival};
        expect_cycles("same-profile switch", switch_cycles, expected);
        check(int'(exp_level.dev) == 0, "reference deviation not zero");
      end
      clear_burst_logs();
      serve = cycle;
      raise_level(measured);
      wait_idle();
      check_fit(serve, measured);
      check_tables();
      check_bank_tags();
    end
    check(status.fit_gain == gain_t'(GAIN_MAX), "zero reference did not give the largest gain");
    burst_level = 1'b0;
  endtask

  // ===========================================================================
  // Host profile operations
  // ===========================================================================

  task automatic test_profile_ops();
    int unsigned   request;
    int unsigned   expected[$];
    int unsigned   arrival;
    profile_meta_t meta;
    int            index;

    burst_enable = 1'b1;

    // LOAD, then COMMIT makes the profile active as loaded
    meta = random_meta(1'b1);
    index = 3;
    random_table_into(load_entries);
    profile_status.op_profile = '{valid: 1'b1, index: profile_t'(index)};
    profile_status.op_meta    = meta;
    clear_burst_logs();
    request = cycle;
    request_profile(PROFILE_LOAD, index, 0, 0);
    check(status.pend_profile, "PEND_PROFILE low after the request");
    wait_until_end_of(request + PATTERNS);
    check(status.pend_profile && status.busy, "PEND_PROFILE or BUSY low in the LOAD");
    @(negedge clk);
    check(!status.pend_profile && !status.busy && status.staging,
          "PEND_PROFILE or BUSY high, or staging off, after the LOAD");
    @(negedge clk);
    expected = '{request};
    expect_cycles("LOAD serve", op_cycles, expected);
    check(op_cmds.size() == 1 && op_cmds[0].op == PROFILE_LOAD && int'(op_cmds[0].index) == index,
          "LOAD command differs");
    expected = '{request + PATTERNS + 1};
    expect_cycles("profile done", op_done_cycles, expected);
    expected = '{request + PATTERNS + 2};
    expect_cycles("BUSY fall after a LOAD", busy_falls, expected);
    check(
        table_info.shadow_profile == profile_status.op_profile
          && table_info.shadow_mode == meta.mode && table_info.shadow_l == meta.l
          && table_info.shadow_level == meta.level,
        "shadow metadata not the loaded profile's");
    /*verilator unroll_disable*/
    for (int p = 0; p < PATTERNS; p++) begin
      exp_shadow[p] = load_entries[p];
    end
    exp_staging       = 1'b1;
    exp_shadow_fitted = 1'b0;
    check(!table_info.shadow_fitted, "LOAD left the shadow's fitted bit set");
    write_reg(ADDR_CTRL, BIT_COMMIT);
    wait_idle();
    model_commit();
    exp_mode    = int'(meta.mode);
    exp_l       = int'(meta.l);
    exp_profile = '{valid: 1'b1, index: profile_t'(index)};
    exp_level   = meta.level;
    check_tables();
    check_bank_tags();

    // a request waits while the profile store holds its port
    clear_burst_logs();
    profile_status.ram_busy = 1'b1;
    request = cycle;
    request_profile(PROFILE_SET, 5, PAM4, PAM4_SHORTEST);
    repeat (5) @(negedge clk);
    check(op_cycles.size() == 0 && status.pend_profile && !status.busy,
          "profile operation served while the port is held");
    profile_status.ram_busy = 1'b0;
    arrival = cycle;
    wait_idle();
    expected = '{arrival};
    expect_cycles("SET serve", op_cycles, expected);
    check(
        op_cmds.size() == 1 && op_cmds[0].op == PROFILE_SET && op_cmds[0].index == 5
          && op_cmds[0].mode == MODE_PAM4 && int'(op_cmds[0].l) == PAM4_SHORTEST,
        "SET command differs");
    expected = '{arrival + PROFILE_SET_BOUND};
    expect_cycles("BUSY fall after a SET", busy_falls, expected);

    // SAVE carries PROFILE_LEVEL
    clear_burst_logs();
    profile_level = '{mean: rep_t'(-7), dev: dev_t'(123)};
    request = cycle;
    request_profile(PROFILE_SAVE, 2, 0, 0);
    wait_idle();
    expected = '{request};
    expect_cycles("SAVE serve", op_cycles, expected);
    check(op_cmds.size() == 1 && op_cmds[0].op == PROFILE_SAVE && op_cmds[0].level == profile_level,
          "SAVE command differs");
    expected = '{request + PATTERNS / 2};
    expect_cycles("profile done", op_done_cycles, expected);
    expected = '{request + PROFILE_SAVE_BOUND};
    expect_cycles("BUSY fall after a SAVE", busy_falls, expected);

    // a flag during a LOAD waits for its end
    meta = random_meta(1'b1);
    random_table_into(next_entries);
    set_prefetch(1, 1'b1, meta, next_entries);
    clear_burst_logs();
    request = cycle;
    request_profile(PROFILE_LOAD, 6, 0, 0);
    wait_until_end_of(request + 9);
    arrival = cycle;
    raise_flag(1'b1, 1);
    wait_idle();
    expected = '{arrival};
    expect_cycles("late burst", late_cycles, expected);
    expected = '{request + PROFILE_LOAD_BOUND};
    expect_cycles("switch after a LOAD", switch_cycles, expected);
    expect_cycles("staging lost", lost_cycles, expected);
    exp_staging = 1'b1;
    model_switch(next_entries, meta, 1);
    check_tables();
    check_bank_tags();
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    expect_status();
    burst_enable = 1'b0;
  endtask

  // ===========================================================================
  // Save rule and refined bit
  // ===========================================================================

  // A fit of the active bank served in the cycle its measurement is done
  task automatic fit_now();
    int unsigned serve;
    level_t      measured;
    measured.mean = rep_t'(int'($urandom_range(100)) - 50);
    measured.dev  = dev_t'($urandom_range(200, 20));
    clear_burst_logs();
    serve = cycle;
    raise_level(measured);
    wait_idle();
    check_fit(serve, measured);
    check_tables();
    check_bank_tags();
  endtask

  // The active profile flagged again: served without a swap
  task automatic same_profile_flag();
    clear_burst_logs();
    raise_flag(1'b1, int'(exp_profile.index));
    wait_idle();
    check(switch_cycles.size() == 1 && swap_cycles.size() == 0 && save_cycles.size() == 0,
          "same-profile switch swapped or saved");
    exp_fitted        = 1'b0;
    exp_shadow_fitted = 1'b0;
    check_tables();
  endtask

  function automatic int other_profile();
    return (exp_profile.valid && exp_profile.index == profile_t'(1)) ? 2 : 1;
  endfunction

  task automatic test_save_rule();
    int l_to;

    burst_enable = 1'b1;
    burst_level  = 1'b1;

    // a bank that only fits have changed is not saved
    switch_in_time(other_profile(), 1'b1);
    check(!exp_refined, "model refined after a switch");
    fit_now();
    fit_now();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 0, "switch after only level fits saved");

    // a tracker commit, then a fit: saved with the fit's references
    fit_now();
    track_idle();
    check_tables();
    fit_now();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "switch after a tracker commit and a fit not saved");

    // a tracker commit as the last swap: saved with the bank's references
    track_idle();
    check_tables();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "switch after a tracker commit not saved");

    // host commit
    commit_idle();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "switch after a host commit not saved");

    // L change, then a fit
    l_to = (exp_mode == NRZ) ? ((exp_l == L_MAX) ? L_MIN : L_MAX)
                             : ((exp_l == PAM4_LONGEST) ? PAM4_SHORTEST : PAM4_LONGEST);
    l_change_idle(l_to);
    fit_now();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "switch after an L change not saved");

    // training load
    load_idle();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "switch after a training load not saved");

    // a switch without a swap keeps the bit, set or clear
    commit_idle();
    same_profile_flag();
    check(exp_refined, "model lost the refined bit at a same-profile switch");
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 1, "refined bank not saved after a same-profile switch");
    same_profile_flag();
    switch_in_time(other_profile(), 1'b1);
    check(save_cycles.size() == 0, "unrefined bank saved after a same-profile switch");

    // SAVE off
    commit_idle();
    switch_in_time(other_profile(), 1'b0);
    check(save_cycles.size() == 0, "switch saved with SAVE off");

    // reset clears the bit
    commit_idle();
    check(exp_refined, "model not refined after a commit");
    apply_reset(2);
    check_tables();

    burst_level  = 1'b0;
    burst_enable = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // ===========================================================================
  // Training install in burst mode and the fitted bit
  // ===========================================================================

  task automatic test_install_burst();
    int unsigned arrival;
    int unsigned serve;
    int unsigned expected [$];
    level_t      measured;
    int          mode_to;

    burst_enable = 1'b1;
    burst_level  = 1'b1;
    switch_in_time(other_profile(), 1'b0);
    check(!exp_fitted, "model fitted after a switch");

    // a fit sets the bit, an install keeps it and a commit takes the shadow's
    fit_now();
    load_idle();
    commit_idle();
    check_tables();
    check(exp_fitted, "model lost the fitted bit at an install or commit");

    // a switch without a swap in the install's serve cycle: both served, and
    // the installed bank is not fitted
    prepare_load();
    clear_burst_logs();
    arrival = cycle + 1;
    load_raise[arrival] = 1'b1;
    @(negedge clk);
    raise_flag(1'b1, int'(exp_profile.index));
    wait_idle();
    expected = '{arrival};
    expect_cycles("install beside a same-profile flag", install_cycles, expected);
    expect_cycles("same-profile switch", switch_cycles, expected);
    expect_cycles("install swap", swap_cycles, expected);
    check(late_cycles.size() == 0, "same-profile flag beside an install reported late");
    model_load();
    exp_fitted        = 1'b0;
    exp_shadow_fitted = 1'b0;
    check_tables();
    check_bank_tags();

    // a fit and an install wanted in one cycle: the fit first, and the
    // install keeps its bit
    prepare_load();
    measured.mean = rep_t'(int'($urandom_range(100)) - 50);
    measured.dev  = dev_t'($urandom_range(200, 20));
    clear_burst_logs();
    serve = cycle + 1;
    load_raise[serve] = 1'b1;
    @(negedge clk);
    raise_level(measured);
    wait_idle();
    check_fit(serve, measured);
    expected = '{serve + FIT_CYCLES};
    expect_cycles("install after the fit", grant_cycles, expected);
    expect_cycles("install", install_cycles, expected);
    model_load();
    check_tables();
    check_bank_tags();

    // a fit served during host staging discards it and sets STAGING_LOST
    write_shadow(3, random_entry());
    check(status.staging, "host write started no staging");
    exp_staging      = 1'b0;
    exp_staging_lost = 1'b1;
    fit_now();
    check(lost_cycles.size() == 1, "fit during staging raised no STAGING_LOST event");
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    check_tables();

    // a mode change clears the bit, an L change keeps it
    mode_to = (exp_mode == NRZ) ? PAM4 : NRZ;
    mode_change_idle(mode_to, (mode_to == NRZ) ? L_MAX : PAM4_LONGEST);
    check(!exp_fitted, "model fitted after a mode change");
    fit_now();
    l_change_idle((exp_mode == NRZ) ? L_MIN : PAM4_SHORTEST);
    check_tables();
    check(exp_fitted, "model lost the fitted bit at an L change");

    // an install and a host profile operation in one cycle: the install first
    prepare_load();
    clear_burst_logs();
    serve = cycle + 1;
    load_raise[serve] = 1'b1;
    @(negedge clk);
    request_profile(PROFILE_SET, 5, NRZ, L_MAX);
    wait_idle();
    expected = '{serve};
    expect_cycles("install before a profile operation", grant_cycles, expected);
    expected = '{serve + COMMIT_CYCLES};
    expect_cycles("profile operation after the install", op_cycles, expected);
    model_load();
    check_tables();

    burst_level  = 1'b0;
    burst_enable = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    model_reset();
  endtask

  task automatic test_reset_values();
    logic [31:0] config_value;
    config_value = {8'd0, 8'(SYMBOLS == 128 ? 41 : 37), 4'(SYMBOLS / 32), 4'(L_MAX), 8'(SYMBOLS)}
        | BIT_CONFIG_PAM4 | 32'(PROFILES) << 25;
    expect_reg(ADDR_ID, 32'h4552_554D);
    check(last_waits == 0, "first access after reset waited");
    expect_reg(ADDR_VERSION, 32'h0001_0002);
    expect_reg(ADDR_CONFIG, config_value);
    expect_reg(ADDR_CTRL, 32'h0);
    expect_reg(ADDR_L_NEXT, 32'(L_MAX));
    expect_reg(ADDR_IN_CTRL, 32'h0);
    expect_reg(ADDR_IN_OFFSET, 32'h0);
    expect_reg(ADDR_IN_CLIP, 32'd63);
    expect_reg(ADDR_STUCK_WORDS, 32'd8);
    expect_reg(ADDR_LOS_HOLDOFF, 32'd16);
    expect_reg(ADDR_TRAIN_COUNT, 32'd262144);
    expect_reg(ADDR_TRAIN_LOCK, 32'd128 << 16 | 32'd128 << 8 | 32'd4);
    expect_reg(ADDR_TRAIN_TIMEOUT, 32'd4096);
    expect_reg(ADDR_TRAIN_STATUS, 32'h0);
    expect_reg(ADDR_TRACK_CTRL, 32'd256 << 16 | 32'd5);
    expect_reg(ADDR_MON_CTRL, 32'd1024);
    /*verilator unroll_disable*/
    for (int a = 32'h064; a <= 32'h080; a += 4) begin
      expect_reg(12'(a), 32'h0);
    end
    expect_reg(ADDR_IRQ_STATUS, 32'h0);
    expect_reg(ADDR_IRQ_ENABLE, 32'h0);
    check(!irq, "interrupt after reset");
    check_tables();
  endtask

  task automatic rw_check(input logic [11:0] addr, input logic [31:0] data,
                          input logic [31:0] mask);
    write_reg(addr, data);
    expect_reg(addr, data & mask);
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    /*verilator unroll_disable*/
    for (int i = 0; i < 8; i++) begin
      data = $urandom & ~32'h1F00;
      rw_check(ADDR_CTRL, data, 32'h3);
      check(cfg.enable == data[0] && cfg.track_enable == data[1], "CTRL fields");
      data = $urandom & ~32'h307;
      if ($urandom_range(1) == 0) data |= 32'($urandom_range(L_MAX, L_MIN));
      else data |= 32'(PAM4 << 8 | $urandom_range(PAM4_LONGEST, PAM4_SHORTEST));
      rw_check(ADDR_L_NEXT, data, 32'h307);
      check(cfg.next_l == data[2:0] && int'(cfg.next_mode) == int'(data[9:8]), "L_NEXT fields");
      data = $urandom;
      rw_check(ADDR_IN_CTRL, data, 32'h3);
      check(cfg.polarity == data[0] && cfg.phase == data[1], "IN_CTRL fields");
      data = $urandom;
      rw_check(ADDR_IN_OFFSET, data, 32'h7F);
      check(cfg.offset == data[6:0], "IN_OFFSET field");
      data = $urandom;
      rw_check(ADDR_IN_CLIP, data, 32'h3F);
      check(cfg.clip == data[5:0], "IN_CLIP field");
      data = $urandom;
      rw_check(ADDR_STUCK_WORDS, data, 32'hFF);
      check(cfg.stuck_words == data[7:0], "STUCK_WORDS field");
      data = $urandom & ~32'h7F | 32'($urandom_range(64));
      rw_check(ADDR_LOS_HOLDOFF, data, 32'h7F);
      check(cfg.los_holdoff == data[6:0], "LOS_HOLDOFF field");
      data = $urandom & ~32'h7FFFF | 32'($urandom_range(262144, 1));
      rw_check(ADDR_TRAIN_COUNT, data, 32'h7FFFF);
      check(cfg.train_count == data[18:0], "TRAIN_COUNT field");
      data = $urandom & ~32'hFF | 32'($urandom_range(255, 1));
      rw_check(ADDR_TRAIN_LOCK, data, 32'hFFFF_FFFF);
      check(
          cfg.train_check_words == data[7:0] && cfg.train_err_max == data[15:8]
            && cfg.train_min_ones == data[31:16],
          "TRAIN_LOCK fields");
      data = $urandom & ~32'hFFFF | 32'($urandom_range(65535, 1));
      rw_check(ADDR_TRAIN_TIMEOUT, data, 32'hFFFF);
      check(cfg.train_timeout == data[15:0], "TRAIN_TIMEOUT field");
      data = $urandom & 32'h0000_FFF0 | 32'($urandom_range(12, 1)) |
          32'($urandom_range(65535, 1)) << 16;
      rw_check(ADDR_TRACK_CTRL, data, 32'hFFFF_000F);
      check(cfg.track_shift == data[3:0] && cfg.track_interval == data[31:16], "TRACK_CTRL fields");
      data = $urandom & ~32'hFFFF | 32'($urandom_range(65535, 1));
      rw_check(ADDR_MON_CTRL, data, 32'hFFFF);
      check(cfg.mon_window == data[15:0], "MON_CTRL field");
      rw_check(ADDR_IRQ_ENABLE, $urandom, IRQ_ALL);
    end

    // range limits
    rw_check(ADDR_L_NEXT, 32'(L_MIN), 32'h307);
    rw_check(ADDR_L_NEXT, 32'(L_MAX), 32'h307);
    rw_check(ADDR_L_NEXT, 32'(PAM4 << 8 | PAM4_SHORTEST), 32'h307);
    rw_check(ADDR_L_NEXT, 32'(PAM4 << 8 | PAM4_LONGEST), 32'h307);
    rw_check(ADDR_L_NEXT, 32'(L_MAX), 32'h307);
    rw_check(ADDR_LOS_HOLDOFF, 32'd0, 32'h7F);
    rw_check(ADDR_LOS_HOLDOFF, 32'd64, 32'h7F);
    rw_check(ADDR_TRAIN_COUNT, 32'd1, 32'h7FFFF);
    rw_check(ADDR_TRAIN_COUNT, 32'd262144, 32'h7FFFF);
    rw_check(ADDR_TRACK_CTRL, 32'h0001_0001, 32'hFFFF_000F);
    rw_check(ADDR_TRACK_CTRL, 32'hFFFF_000C, 32'hFFFF_000F);
    rw_check(ADDR_STUCK_WORDS, 32'd0, 32'hFF);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    write_reg(ADDR_CTRL, 32'h0);
  endtask

  // ===========================================================================
  // Burst and profile register fields
  // ===========================================================================

  int unsigned profile_req_cycles[$];
  host_req_t   profile_reqs      [$];

  always @(posedge clk) begin
    if (rst_n && host_req.profile_op != PROFILE_NONE) begin
      profile_req_cycles.push_back(cycle);
      profile_reqs.push_back(host_req);
    end
  end

  task automatic profile_cmd_check(input profile_op_t op, input int index, input int mode,
                                   input int l, input logic [31:0] noise);
    logic [31:0] data;
    host_req_t request;
    data = noise & ~32'h0003_3F3F | 32'(op) << 16 | 32'(mode) << 12 | 32'(l) << 8 | 32'(index);
    profile_req_cycles.delete();
    profile_reqs.delete();
    write_reg(ADDR_PROFILE_CMD, data);
    @(negedge clk);
    @(negedge clk);
    if (op == PROFILE_NONE) begin
      check(profile_reqs.size() == 0, $sformatf("PROFILE_CMD 0x%08h requested an operation", data));
    end else if (profile_reqs.size() != 1 || profile_req_cycles[0] != last_access + 1) begin
      check(0, $sformatf(
            "PROFILE_CMD 0x%08h gave %0d requests, expected one in %0d",
            data,
            profile_reqs.size(),
            last_access + 1
            ));
    end else begin
      request = profile_reqs[0];
      check(request.profile_op == op && int'(request.profile_index) == index, $sformatf(
            "PROFILE_CMD 0x%08h requested op %0d profile %0d",
            data,
            request.profile_op,
            request.profile_index
            ));
      if (op == PROFILE_SET) begin
        check(int'(request.profile_mode) == mode && int'(request.profile_l) == l, $sformatf(
              "PROFILE_CMD 0x%08h requested SET mode %0d L %0d",
              data,
              request.profile_mode,
              request.profile_l
              ));
      end
    end
    check(int'(cfg.profile_select) == index, "PROFILE_CMD.PROFILE not selected");
    expect_reg(ADDR_PROFILE_CMD, 32'(mode) << 12 | 32'(l) << 8 | 32'(index));
  endtask

  task automatic test_profile_fields();
    logic [31:0] data;
    int          words;
    int          mode;
    int          l;

    // PROFILE_CMD
    profile_cmd_check(PROFILE_SET, 5, PAM4, 2, $urandom);
    profile_cmd_check(PROFILE_SET, PROFILES - 1, PAM4, 1, $urandom);
    profile_cmd_check(PROFILE_SET, 0, PAM4, 2, '0);
    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++) begin
      l = L_MIN + 1 + i % 3;
      profile_cmd_check(PROFILE_SET, $urandom_range(PROFILES - 1), NRZ, l, $urandom);
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < 8; i++) begin
      mode = i % 2;
      l = (mode == PAM4) ? $urandom_range(PAM4_LONGEST, PAM4_SHORTEST) :
          $urandom_range(L_MAX, L_MIN);
      profile_cmd_check(i < 4 ? PROFILE_LOAD : PROFILE_SAVE, $urandom_range(PROFILES - 1), mode, l,
                        $urandom);
      profile_cmd_check(PROFILE_NONE, $urandom_range(PROFILES - 1), mode, l, $urandom);
    end

    // BURST_CTRL
    /*verilator unroll_disable*/
    for (int i = 0; i < 10; i++) begin
      words = LEVEL_WORDS_MIN << (i % 5);
      data  = $urandom & ~32'h7F00 | 32'(words) << 8;
      rw_check(ADDR_BURST_CTRL, data, 32'h7F07);
      check(
          cfg.burst_enable == data[0] && cfg.burst_level == data[1] && cfg.burst_save == data[2]
            && int'(cfg.level_words) == words,
          $sformatf("BURST_CTRL 0x%08h fields", data));
    end
    rw_check(ADDR_BURST_CTRL, 32'(LEVEL_WORDS_RESET) << 8, 32'h7F07);

    // PROFILE_LEVEL
    /*verilator unroll_disable*/
    for (int i = 0; i < 10; i++) begin
      data = $urandom;
      rw_check(ADDR_PROFILE_LEVEL, data, 32'h01FF_01FF);
      check(cfg.profile_level.mean == data[8:0] && int'(cfg.profile_level.dev) == int'(data[24:16]),
            $sformatf("PROFILE_LEVEL 0x%08h fields", data));
    end
    write_reg(ADDR_PROFILE_LEVEL, 32'd96 << 16);
    write_reg(ADDR_PROFILE_CMD, 32'(L_MAX) << 8);
  endtask

  task automatic test_errors();
    logic [11:0] unmapped [$];
    logic [11:0] read_only[$];
    logic [31:0] previous;

    // unmapped and unaligned
    unmapped = '{
        12'h00C,
        12'h01C,
        12'h034,
        12'h03C,
        12'h054,
        12'h05C,
        12'h08C,
        12'h098,
        12'h09C,
        12'h0A8,
        12'h0FC,
        12'h100,
        12'h3FC,
        12'h600,
        12'h810,
        12'hC14,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h015,
        12'h402,
        12'h503
    };
    if (PATTERNS < 64) begin
      unmapped.push_back(12'(32'h400 + 4 * PATTERNS));
      unmapped.push_back(12'(32'h500 + 4 * PATTERNS));
      unmapped.push_back(12'h4FC);
      unmapped.push_back(12'h5FC);
    end
    foreach (unmapped[i]) begin
      expect_refused(1'b0, unmapped[i], '0, 4'h0);
      expect_refused(1'b1, unmapped[i], $urandom, 4'hF);
    end

    // read-only registers
    read_only = '{
        ADDR_ID,
        ADDR_VERSION,
        ADDR_CONFIG,
        ADDR_STATUS,
        ADDR_TRAIN_STATUS,
        ADDR_MON_BITS_LO,
        ADDR_MON_BITS_HI,
        ADDR_MON_ERRORS,
        ADDR_MON_LOCK_LOSS,
        ADDR_MON_QUALITY,
        ADDR_MON_CLIPPED,
        ADDR_MON_SATURATED,
        ADDR_MON_SQUELCHED,
        ADDR_ACTIVE_INFO,
        ADDR_SHADOW_INFO,
        ADDR_ACTIVE_TABLE,
        12'(32'h400 + 4 * (PATTERNS - 1))
    };
    foreach (read_only[i]) begin
      read_reg(read_only[i], previous);
      expect_refused(1'b1, read_only[i], ~previous, 4'hF);
      expect_reg(read_only[i], previous);
    end

    // partial strobes
    write_reg(ADDR_L_NEXT, 32'(L_MAX));
    expect_refused(1'b1, ADDR_L_NEXT, 32'(L_MIN), 4'h7);
    expect_refused(1'b1, ADDR_L_NEXT, 32'(L_MIN), 4'h1);
    expect_refused(1'b1, ADDR_L_NEXT, 32'(L_MIN), 4'h0);
    expect_reg(ADDR_L_NEXT, 32'(L_MAX));
    expect_refused(1'b1, ADDR_SHADOW_TABLE, 32'h0055_0055, 4'hE);
    expect_refused(1'b1, ADDR_IRQ_ENABLE, IRQ_ALL, 4'hB);
    expect_reg(ADDR_IRQ_ENABLE, 32'h0);
    expect_refused(1'b1, ADDR_CTRL, BIT_COMMIT | 32'h1, 4'h3);
    expect_reg(ADDR_CTRL, 32'h0);

    // out-of-range values, each dropped whole
    /*verilator unroll_disable*/
    for (int l = 0; l < 8; l++) begin
      if (l < L_MIN || l > L_MAX) expect_refused(1'b1, ADDR_L_NEXT, 32'(l), 4'hF);
    end
    expect_reg(ADDR_L_NEXT, 32'(L_MAX));

    // refused mode and L pairs leave both fields alone, from either mode
    write_reg(ADDR_L_NEXT, 32'(PAM4 << 8 | PAM4_SHORTEST));
    /*verilator unroll_disable*/
    for (int mode = 0; mode < 4; mode++) begin
      /*verilator unroll_disable*/
      for (int l = 0; l < 8; l++) begin
        if (!pair_allowed(mode, l)) begin
          expect_refused(1'b1, ADDR_L_NEXT, 32'(mode << 8 | l) | ($urandom & ~32'h307), 4'hF);
        end
      end
    end
    expect_reg(ADDR_L_NEXT, 32'(PAM4 << 8 | PAM4_SHORTEST));
    check(cfg.next_mode == MODE_PAM4 && int'(cfg.next_l) == PAM4_SHORTEST,
          "refused pair changed L_NEXT");
    write_reg(ADDR_L_NEXT, 32'(L_MAX));
    expect_reg(ADDR_L_NEXT, 32'(L_MAX));
    write_reg(ADDR_LOS_HOLDOFF, 32'd5);
    expect_refused(1'b1, ADDR_LOS_HOLDOFF, 32'd65, 4'hF);
    expect_refused(1'b1, ADDR_LOS_HOLDOFF, 32'd127, 4'hF);
    expect_reg(ADDR_LOS_HOLDOFF, 32'd5);
    write_reg(ADDR_TRAIN_COUNT, 32'd77);
    expect_refused(1'b1, ADDR_TRAIN_COUNT, 32'd0, 4'hF);
    expect_refused(1'b1, ADDR_TRAIN_COUNT, 32'd262145, 4'hF);
    expect_refused(1'b1, ADDR_TRAIN_COUNT, 32'h7FFFF, 4'hF);
    expect_refused(1'b1, ADDR_TRAIN_COUNT, 32'hFFF8_0000, 4'hF);
    expect_reg(ADDR_TRAIN_COUNT, 32'd77);
    write_reg(ADDR_TRAIN_LOCK, 32'h0102_0304);
    expect_refused(1'b1, ADDR_TRAIN_LOCK, 32'hFFFF_FF00, 4'hF);
    expect_reg(ADDR_TRAIN_LOCK, 32'h0102_0304);
    write_reg(ADDR_TRAIN_TIMEOUT, 32'd9);
    expect_refused(1'b1, ADDR_TRAIN_TIMEOUT, 32'hFFFF_0000, 4'hF);
    expect_reg(ADDR_TRAIN_TIMEOUT, 32'd9);
    write_reg(ADDR_TRACK_CTRL, 32'h0005_0003);
    expect_refused(1'b1, ADDR_TRACK_CTRL, 32'h0007_0000, 4'hF);
    expect_refused(1'b1, ADDR_TRACK_CTRL, 32'h0007_000D, 4'hF);
    expect_refused(1'b1, ADDR_TRACK_CTRL, 32'h0007_000F, 4'hF);
    expect_refused(1'b1, ADDR_TRACK_CTRL, 32'h0000_0004, 4'hF);
    expect_reg(ADDR_TRACK_CTRL, 32'h0005_0003);
    write_reg(ADDR_MON_CTRL, 32'd3);
    expect_refused(1'b1, ADDR_MON_CTRL, 32'hFFFF_0000, 4'hF);
    expect_reg(ADDR_MON_CTRL, 32'd3);
    check(host_cycles.size() == 0, "refused shadow write reached the table");
    check(!status.busy && !status.staging, "refused access had an effect");
  endtask

  task automatic test_interrupts();
    logic [31:0] value;

    // event, status and level
    write_reg(ADDR_IRQ_ENABLE, IRQ_ALL);
    check(!irq, "interrupt with no event");
    tb_events = irq_t'(1 << IRQ_LOS);
    check(!irq, "interrupt in the event cycle");
    @(negedge clk);
    tb_events = '0;
    check(irq, "no interrupt after the event");
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_LOS));

    // enable follows a write in the next cycle
    write_reg(ADDR_IRQ_ENABLE, 32'(1 << IRQ_STUCK));
    check(irq_seen[last_access], "interrupt dropped in the write cycle");
    check(!irq, "masked interrupt still high");
    write_reg(ADDR_IRQ_ENABLE, 32'(1 << IRQ_LOS));
    check(irq, "unmasked interrupt low");

    // write one to clear, and a write of zero
    write_reg(ADDR_IRQ_STATUS, 32'h0);
    check(irq, "write of zero cleared a bit");
    write_reg(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
    check(irq_seen[last_access], "interrupt dropped in the clearing cycle");
    check(!irq, "interrupt still high after clear");
    expect_reg(ADDR_IRQ_STATUS, 32'h0);

    // an event in the cycle of its clearing write keeps the bit set
    write_reg(ADDR_IRQ_ENABLE, IRQ_ALL);
    tb_events = irq_t'(1 << IRQ_MON_LOCK_LOSS);
    @(negedge clk);
    tb_events = '0;
    fork
      write_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_LOS | 1 << IRQ_MON_LOCK_LOSS));
      begin
        @(negedge clk);
        tb_events = irq_t'(1 << IRQ_LOS | 1 << IRQ_STUCK);
        @(negedge clk);
        tb_events = '0;
      end
    join
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_LOS | 1 << IRQ_STUCK));
    check(irq, "interrupt low with events set");

    // every event bit
    /*verilator unroll_disable*/
    for (int b = 0; b < IRQ_W; b++) begin
      write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
      write_reg(ADDR_IRQ_ENABLE, 32'(1 << b));
      tb_events = irq_t'(1 << b);
      @(negedge clk);
      tb_events = '0;
      check(irq, $sformatf("event %0d raised no interrupt", b));
      read_reg(ADDR_IRQ_STATUS, value);
      check(value == 32'(1 << b), $sformatf("event %0d reads 0x%03h", b, value));
    end
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);

    // link status bits
    ingress_los   = 1'b1;
    ingress_stuck = 1'b0;
    expect_status();
    ingress_los   = 1'b0;
    ingress_stuck = 1'b1;
    expect_status();
    ingress_stuck = 1'b0;
  endtask

  task automatic test_commit_timing();
    int unsigned serve;
    int          epoch;

    // commit of the reset table, with BUSY and the done bit read at the edges
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    write_reg(ADDR_IRQ_ENABLE, 32'(1 << IRQ_COMMIT_DONE));
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    check(!status.busy, "BUSY in the commit write cycle");
    wait_until_end_of(serve - 1);
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == serve + 1, "STATUS read not in the cycle after the serve");
    check(last_rdata[8] && last_rdata[15], "BUSY or ACQUIRED low after the serve");
    check(last_rdata[3:0] == 4'(exp_epoch + 1), "epoch not advanced after the serve");
    wait_until_end_of(serve + COMMIT_CYCLES - 3);
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == serve + COMMIT_CYCLES - 1, "STATUS read misplaced");
    check(last_rdata[8], "BUSY low in the last busy cycle");
    check(!irq_seen[last_access], "interrupt before unlock");
    check(irq, "no interrupt at unlock");
    check(!status.busy, "BUSY high at unlock");
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_COMMIT_DONE));
    check_counts(1);
    check_operation(0, KIND_COMMIT, serve, (exp_epoch + 1) % 16, exp_l);
    model_commit();
    check_tables();
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);

    // shadow write that waits for the unlock
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    epoch = exp_epoch;
    model_commit();
    write_shadow(3, random_entry());
    check(last_access == serve + COMMIT_CYCLES, $sformatf(
          "waiting write completed in %0d, expected %0d", last_access, serve + COMMIT_CYCLES));
    check(last_waits == COMMIT_CYCLES - 1, $sformatf("write waited %0d cycles", last_waits));
    check(host_cycles.size() == 1 && host_cycles[0] == last_access, "host write not at unlock");
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    check_tables();

    // commits around the epoch wrap
    /*verilator unroll_disable*/
    for (int i = 0; i < 18; i++) begin
      if (i % 3 == 0) write_shadow($urandom_range(PATTERNS - 1), random_entry());
      commit_idle();
    end
    check_tables();
  endtask

  task automatic test_l_change_pairs();
    int unsigned serve;
    entry_t      expected[PATTERNS];
    /*verilator unroll_disable*/
    for (int l_from = L_MIN; l_from <= L_MAX; l_from++) begin
      /*verilator unroll_disable*/
      for (int l_to = L_MIN; l_to <= L_MAX; l_to++) begin
        if (exp_l != l_from) l_change_idle(l_from);
        load_random_table();
        check_tables();
        if (l_from == L_MAX && l_to == L_MIN) begin
          // shadow reads while locked see the writes so far and do not wait
          write_reg(ADDR_L_NEXT, 32'(l_to));
          form_l_change(l_to, expected);
          clear_logs();
          write_reg(ADDR_CTRL, BIT_L_CHANGE);
          serve = last_access + 1;
          @(negedge clk);
          expect_reg(ADDR_SHADOW_TABLE, word_of(expected[0]));
          check(last_access == serve + 2, "early shadow read misplaced");
          expect_reg(12'(32'h500 + 4 * (PATTERNS - 1)), word_of(exp_shadow[PATTERNS-1]));
          wait_idle();
          check_operation(0, KIND_L_CHANGE, serve, (exp_epoch + 1) % 16, l_to);
          check_l_change_writes(0, serve, expected);
          model_swap(expected, l_to);
        end else begin
          l_change_idle(l_to);
        end
        check_tables();
      end
    end
  endtask

  task automatic test_pending();
    int unsigned serve;
    int unsigned unlock;
    int          l_to;
    int          epoch;
    entry_t      expected[PATTERNS];

    // L change ahead of an earlier commit request, merged commits, and L_NEXT
    // as it reads in the serve cycle
    if (exp_l == L_MAX) l_to = L_MIN;
    else l_to = L_MAX;
    load_random_table();
    write_reg(ADDR_L_NEXT, 32'(exp_l));
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve  = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    write_reg(ADDR_CTRL, BIT_COMMIT);
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    write_reg(ADDR_CTRL, BIT_COMMIT);
    expect_reg(ADDR_STATUS,
               32'(1 << 15 | 1 << 10 | 1 << 9 | 1 << 8 | exp_l << 4 | (exp_epoch + 1) % 16));
    wait_until_end_of(unlock - 3);
    write_reg(ADDR_L_NEXT, 32'(l_to));
    check(last_access == unlock - 1, "L_NEXT write misplaced");
    write_reg(ADDR_L_NEXT, 32'(exp_l));
    check(last_access == unlock + 1, "late L_NEXT write misplaced");
    wait_idle();
    check_counts(3);
    epoch = exp_epoch;
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    model_commit();
    form_l_change(l_to, expected);
    check_operation(1, KIND_L_CHANGE, unlock, (epoch + 2) % 16, l_to);
    check_l_change_writes(0, unlock, expected);
    model_swap(expected, l_to);
    check_operation(2, KIND_COMMIT, unlock + L_CHANGE_CYCLES, (epoch + 3) % 16, l_to);
    model_commit();
    check_tables();

    // a commit request in the serve cycle of a pending commit stays pending
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve  = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    write_reg(ADDR_CTRL, BIT_COMMIT);
    wait_until_end_of(unlock - 3);
    write_reg(ADDR_CTRL, BIT_COMMIT);
    check(last_access == unlock - 1, "commit request misplaced");
    wait_idle();
    check_counts(3);
    epoch = exp_epoch;
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    check_operation(1, KIND_COMMIT, unlock, (epoch + 2) % 16, exp_l);
    check_operation(2, KIND_COMMIT, unlock + COMMIT_CYCLES, (epoch + 3) % 16, exp_l);
    /*verilator unroll_disable*/
    for (int i = 0; i < 3; i++) begin
      model_commit();
    end

    // both requests in one write to an idle sequencer
    write_reg(ADDR_L_NEXT, 32'(exp_l));
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    serve = last_access + 1;
    form_l_change(exp_l, expected);
    wait_idle();
    check_counts(2);
    epoch = exp_epoch;
    check_operation(0, KIND_L_CHANGE, serve, (epoch + 1) % 16, exp_l);
    check_l_change_writes(0, serve, expected);
    model_swap(expected, exp_l);
    check_operation(1, KIND_COMMIT, serve + L_CHANGE_CYCLES, (epoch + 2) % 16, exp_l);
    model_commit();

    // a shadow write completing at unlock holds the pending commit back a cycle
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve  = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    write_reg(ADDR_CTRL, BIT_COMMIT);
    model_commit();
    write_shadow(5, random_entry());
    check(last_access == unlock, "waiting write not at unlock");
    wait_idle();
    check_counts(2);
    check_operation(1, KIND_COMMIT, unlock + 1, (exp_epoch + 1) % 16, exp_l);
    model_commit();
    check_tables();
  endtask

  task automatic test_staging();
    int unsigned        serve;
    int unsigned        unlock;
    entry_t             expected [PATTERNS];
    logic        [31:0] previous;

    // staging starts with a shadow write and ends with a commit
    expect_status();
    write_shadow(1, random_entry());
    expect_status();
    write_shadow(2, random_entry());
    commit_idle();
    expect_status();

    // an L change while staging discards it and cancels the commit requested with it
    write_shadow(4, random_entry());
    write_reg(ADDR_L_NEXT, 32'(exp_l));
    form_l_change(exp_l, expected);
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    serve = last_access + 1;
    wait_idle();
    check_counts(1);
    check(lost_cycles.size() == 1 && lost_cycles[0] == serve, "STAGING_LOST event misplaced");
    check_operation(0, KIND_L_CHANGE, serve, (exp_epoch + 1) % 16, exp_l);
    check_l_change_writes(0, serve, expected);
    model_swap(expected, exp_l);
    exp_staging      = 1'b0;
    exp_staging_lost = 1'b1;
    check_tables();
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_STAGING_LOST | 1 << IRQ_L_CHANGE_DONE));

    // refused while STAGING_LOST
    read_reg(ADDR_SHADOW_TABLE, previous);
    expect_refused(1'b1, ADDR_SHADOW_TABLE, ~previous, 4'hF);
    expect_reg(ADDR_SHADOW_TABLE, previous);
    expect_refused(1'b1, ADDR_CTRL, BIT_COMMIT | 32'h1, 4'hF);
    expect_reg(ADDR_CTRL, 32'h0);
    write_reg(ADDR_CTRL, 32'h1);
    expect_reg(ADDR_CTRL, 32'h1);
    write_reg(ADDR_CTRL, 32'h0);
    repeat (3) @(negedge clk);
    check(swap_cycles.size() == 1, "refused commit was served");
    expect_status();
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    expect_status();
    write_shadow(6, random_entry());
    expect_status();
    commit_idle();
    check_tables();

    // pending commit cancelled when the staging write waited for the unlock
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve  = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    model_commit();
    write_shadow(7, random_entry());
    check(last_access == unlock, "staging write not at unlock");
    form_l_change(exp_l, expected);
    wait_idle();
    check_counts(2);
    check(lost_cycles.size() == 1 && lost_cycles[0] == unlock + 1, "STAGING_LOST event misplaced");
    check_operation(1, KIND_L_CHANGE, unlock + 1, (exp_epoch + 1) % 16, exp_l);
    check_l_change_writes(0, unlock + 1, expected);
    model_swap(expected, exp_l);
    exp_staging      = 1'b0;
    exp_staging_lost = 1'b1;
    check_tables();
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;

    // an L change without staging keeps a pending commit
    write_reg(ADDR_L_NEXT, 32'(exp_l));
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    serve = last_access + 1;
    form_l_change(exp_l, expected);
    wait_idle();
    check_counts(2);
    check(lost_cycles.size() == 0, "STAGING_LOST without staging");
    model_swap(expected, exp_l);
    model_commit();
    check_tables();
  endtask

  task automatic test_wait_bound();
    int unsigned serve;
    entry_t      expected[PATTERNS];
    entry_t      entry;
    int          l_to;
    l_to = (exp_l == L_MIN) ? L_MAX : exp_l - 1;
    write_reg(ADDR_L_NEXT, 32'(l_to));
    form_l_change(l_to, expected);
    clear_logs();
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    serve = last_access + 1;
    entry = random_entry();
    write_shadow(0, entry);
    check(
        last_access == serve + L_CHANGE_CYCLES, $sformatf(
        "write after L change completed in %0d, expected %0d", last_access, serve + L_CHANGE_CYCLES
        ));
    check(last_waits == L_CHANGE_CYCLES - 1 && last_waits <= HOST_WAIT_MAX, $sformatf(
          "write waited %0d cycles", last_waits));
    model_swap(expected, l_to);
    exp_shadow[0] = entry;
    exp_staging   = 1'b1;
    check_tables();
    commit_idle();
  endtask

  // ===========================================================================
  // Trainer, tracker and monitor status
  // ===========================================================================

  function automatic mon_counters_t random_counters();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [31:0] unit_word(input logic [11:0] addr);
    case (addr)
      ADDR_TRAIN_STATUS: begin
        return 32'(train_status.state) | 32'(train_status.failed) << 4
            | 32'(train_status.done) << 5 | 32'(train_status.count) << 12;
      end
      ADDR_STATUS:        return status_word();
      ADDR_BURST_STATUS:  return burst_status_word();
      ADDR_MON_BITS_LO:   return mon_counters.bits[31:0];
      ADDR_MON_BITS_HI:   return 32'(mon_counters.bits[47:32]);
      ADDR_MON_ERRORS:    return mon_counters.errors;
      ADDR_MON_LOCK_LOSS: return 32'(mon_counters.losses);
      ADDR_MON_QUALITY:   return mon_counters.quality;
      ADDR_MON_CLIPPED:   return mon_counters.clipped;
      ADDR_MON_SATURATED: return mon_counters.saturated;
      ADDR_MON_SQUELCHED: return mon_counters.squelched;
      default:            return 32'hDEAD_BEEF;
    endcase
  endfunction

  // The inputs change in the access cycle, so the read shows that cycle's
  // values and not those of the setup cycle.
  task automatic test_unit_status();
    logic          [11:0] addrs      [11];
    train_status_t        train;
    mon_counters_t        counters;
    logic                 locked;
    logic                 level_fail;
    addrs = '{
        ADDR_TRAIN_STATUS,
        ADDR_STATUS,
        ADDR_BURST_STATUS,
        ADDR_MON_BITS_LO,
        ADDR_MON_BITS_HI,
        ADDR_MON_ERRORS,
        ADDR_MON_LOCK_LOSS,
        ADDR_MON_QUALITY,
        ADDR_MON_CLIPPED,
        ADDR_MON_SATURATED,
        ADDR_MON_SQUELCHED
    };
    /*verilator unroll_disable*/
    for (int i = 0; i < 12; i++) begin
      foreach (addrs[a]) begin
        train = train_status_t'($bits(train_status_t)'($urandom));
        if (i < 4) train.state = train_state_t'(i);
        counters = random_counters();
        locked = 1'($urandom);
        level_fail = 1'($urandom);
        if (i == 4) begin
          train      = '1;
          counters   = '1;
          locked     = 1'b1;
          level_fail = 1'b1;
        end
        fork
          transfer(1'b0, addrs[a], '0, 4'h0);
          begin
            @(negedge clk);
            train_status       = train;
            mon_counters       = counters;
            mon_locked         = locked;
            ingress_level_fail = level_fail;
          end
        join
        check(!last_error && last_waits == 0, $sformatf("read of 0x%03h refused", addrs[a]));
        check(last_rdata == unit_word(addrs[a]), $sformatf(
              "0x%03h reads 0x%08h, expected 0x%08h", addrs[a], last_rdata, unit_word(addrs[a])));
      end
    end

    train_status       = '0;
    mon_counters       = '0;
    mon_locked         = 1'b0;
    ingress_level_fail = 1'b0;
    foreach (addrs[a]) expect_reg(addrs[a], unit_word(addrs[a]));
  endtask

  // ===========================================================================
  // Training loads
  // ===========================================================================

  task automatic test_load();
    int unsigned        request;
    int unsigned        serve;
    int unsigned        unlock;
    int                 epoch;
    int                 l_to;
    entry_t             expected[PATTERNS];
    entry_t             entry;
    logic        [31:0] data;

    // idle load and its done event
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    load_idle();
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_TRAIN_DONE));

    // a request in the access cycle of the first staging write is served in
    // the next cycle and discards the staging
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    prepare_load();
    clear_logs();
    request = cycle + 1;
    load_raise[request] = 1'b1;
    write_shadow(9, random_entry());
    check(last_access == request, "staging write misplaced");
    wait_idle();
    check_counts(1);
    check(lost_cycles.size() == 1 && lost_cycles[0] == request + 1,
          "STAGING_LOST event of the install misplaced");
    check_operation(0, KIND_INSTALL, request + 1, (exp_epoch + 1) % 16, exp_l);
    check_install(request + 1);
    model_load();
    check_tables();
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_TRAIN_DONE | 1 << IRQ_STAGING_LOST));
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    expect_status();

    // an L change and a commit requested during an install wait for its
    // unlock, and the L change starts from the installed table
    l_to = (exp_l == L_MAX) ? L_MIN : exp_l + 1;
    write_reg(ADDR_L_NEXT, 32'(l_to));
    prepare_load();
    clear_logs();
    request = cycle + 1;
    load_raise[request] = 1'b1;
    wait_until_end_of(request + 9);
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    expect_reg(ADDR_STATUS,
               32'(1 << 15 | 1 << 10 | 1 << 9 | 1 << 8 | exp_l << 4 | (exp_epoch + 1) % 16));
    wait_idle();
    check_counts(3);
    unlock = request + COMMIT_CYCLES;
    epoch  = exp_epoch;
    check_operation(0, KIND_INSTALL, request, (epoch + 1) % 16, exp_l);
    check_install(request);
    model_load();
    form_l_change(l_to, expected);
    check_operation(1, KIND_L_CHANGE, unlock, (epoch + 2) % 16, l_to);
    check_l_change_writes(0, unlock, expected);
    model_swap(expected, l_to);
    check_operation(2, KIND_COMMIT, unlock + L_CHANGE_CYCLES, (epoch + 3) % 16, l_to);
    model_commit();
    check_tables();

    // every kind wanted at once is served in priority order
    l_to = (exp_l == L_MAX) ? L_MIN : exp_l + 1;
    write_reg(ADDR_L_NEXT, 32'(l_to));
    prepare_load();
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    request = cycle + 1;
    load_raise[request] = 1'b1;
    track_pulse[request+1] = 1'b1;
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    expect_reg(ADDR_STATUS,
               32'(1 << 15 | 1 << 12 | 1 << 11 | 1 << 10 | 1 << 9 | 1 << 8
               | exp_l << 4 | (exp_epoch + 1) % 16));
    wait_idle();
    check_counts(5);
    epoch = exp_epoch;
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    model_commit();
    form_l_change(l_to, expected);
    check_operation(1, KIND_L_CHANGE, unlock, (epoch + 2) % 16, l_to);
    check_l_change_writes(0, unlock, expected);
    model_swap(expected, l_to);
    unlock += L_CHANGE_CYCLES;
    check_operation(2, KIND_COMMIT, unlock, (epoch + 3) % 16, l_to);
    model_commit();
    unlock += COMMIT_CYCLES;
    check_operation(3, KIND_INSTALL, unlock, (epoch + 4) % 16, l_to);
    check_install(unlock);
    model_load();
    unlock += COMMIT_CYCLES;
    check_operation(4, KIND_TRACK, unlock, (epoch + 5) % 16, l_to);
    model_track_commit();
    check_tables();

    // a withdrawn request is never served
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    request = cycle + 1;
    load_raise[request] = 1'b1;
    load_drop[request+6] = 1'b1;
    model_commit();
    @(negedge clk);
    expect_reg(ADDR_STATUS, status_word() | 32'(1 << 11 | 1 << 8));
    wait_until_end_of(request + 2);
    expect_reg(ADDR_STATUS, status_word() | 32'(1 << 11 | 1 << 8));
    check(last_access == request + 4, "STATUS read before the withdrawal misplaced");
    expect_reg(ADDR_STATUS, status_word() | 32'(1 << 8));
    check(last_access == request + 6, "STATUS read in the withdrawal cycle misplaced");
    wait_idle();
    check_counts(1);
    check(grant_cycles.size() == 0, "withdrawn load request granted");
    check_operation(0, KIND_COMMIT, serve, exp_epoch, exp_l);

    // a shadow write waits for the unlock of an install
    prepare_load();
    clear_logs();
    request = cycle + 1;
    load_raise[request] = 1'b1;
    @(negedge clk);
    entry       = random_entry();
    data        = $urandom;
    data[8:0]   = entry[0];
    data[24:16] = entry[1];
    write_reg(12'(32'h500 + 4 * 1), data);
    check(last_access == request + COMMIT_CYCLES, $sformatf(
          "write during an install completed in %0d, expected %0d",
          last_access,
          request + COMMIT_CYCLES
          ));
    check(last_waits == COMMIT_CYCLES - 1 && last_waits <= HOST_WAIT_MAX, $sformatf(
          "write waited %0d cycles for an install", last_waits));
    check_counts(1);
    check_operation(0, KIND_INSTALL, request, (exp_epoch + 1) % 16, exp_l);
    check_install(request);
    model_load();
    exp_shadow[1] = entry;
    exp_staging   = 1'b1;
    check_tables();
    commit_idle();
    check_tables();
  endtask

  // ===========================================================================
  // Tracker commits and candidates
  // ===========================================================================

  task automatic test_track();
    int unsigned serve;
    int unsigned unlock;
    int unsigned first;
    int unsigned expected[$];
    int          epoch;

    // idle request and its done event
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    track_idle();
    check_tables();
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_TRACK_COMMIT));
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);

    // requests merge while pending, and one in the serve cycle stays pending
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    track_pulse[serve+3] = 1'b1;
    track_pulse[serve+9] = 1'b1;
    track_pulse[unlock] = 1'b1;
    epoch = exp_epoch;
    model_commit();
    wait_until_end_of(serve + 10);
    expect_reg(ADDR_STATUS, status_word() | 32'(1 << 12 | 1 << 8));
    wait_idle();
    check_counts(3);
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    check_operation(1, KIND_TRACK, unlock, (epoch + 2) % 16, exp_l);
    check_operation(2, KIND_TRACK, unlock + COMMIT_CYCLES, (epoch + 3) % 16, exp_l);
    model_track_commit();
    model_track_commit();
    check_tables();

    // a request while staging is not taken
    write_shadow(11, random_entry());
    clear_logs();
    track_pulse[cycle+1] = 1'b1;
    repeat (4) @(negedge clk);
    check(serve_cycles.size() == 0, "tracker commit taken while staging");
    expect_status();
    commit_idle();

    // the first host shadow write cancels a pending tracker commit
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    unlock = serve + COMMIT_CYCLES;
    track_pulse[cycle+1] = 1'b1;
    repeat (2) @(negedge clk);
    check(status.pend_track, "tracker commit not pending during a commit");
    epoch = exp_epoch;
    model_commit();
    write_shadow(12, random_entry());
    check(last_access == unlock, "staging write not at unlock");
    repeat (3) @(negedge clk);
    check_counts(1);
    check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
    expect_status();
    commit_idle();

    // a request in the access cycle of the first host shadow write is cancelled
    clear_logs();
    track_pulse[cycle+1] = 1'b1;
    write_shadow(13, random_entry());
    repeat (3) @(negedge clk);
    check(serve_cycles.size() == 0, "tracker commit served after the first staging write");
    expect_status();
    commit_idle();
    check_tables();

    // candidates in every cycle around a commit
    clear_logs();
    first = cycle + 1;
    /*verilator unroll_disable*/
    for (int i = 0; i <= COMMIT_CYCLES + 4; i++) begin
      track_offer[first+i] = random_offer();
    end
    write_reg(ADDR_CTRL, BIT_COMMIT);
    serve = last_access + 1;
    check(serve == first + 1, "commit serve misplaced");
    wait_until_end_of(first + COMMIT_CYCLES + 4);
    expected = '{first};
    /*verilator unroll_disable*/
    for (int unsigned at = serve + COMMIT_CYCLES; at <= first + COMMIT_CYCLES + 4; at++) begin
      expected.push_back(at);
    end
    check_applied(expected);
    check_counts(1);
    check_operation(0, KIND_COMMIT, serve, (exp_epoch + 1) % 16, exp_l);
    apply_offer(first);
    model_commit();
    /*verilator unroll_disable*/
    for (int i = 1; i < expected.size(); i++) begin
      apply_offer(expected[i]);
    end
    check_tables();

    // a candidate loses to a host shadow write and staging holds off the next
    clear_logs();
    first = cycle + 1;
    /*verilator unroll_disable*/
    for (int i = 0; i < 3; i++) begin
      track_offer[first+i] = random_offer();
    end
    apply_offer(first);
    @(negedge clk);
    write_shadow(14, random_entry());
    check(last_access == first + 1, "host write misplaced");
    repeat (2) @(negedge clk);
    expected = '{first};
    check_applied(expected);
    check(host_cycles.size() == 1 && host_cycles[0] == first + 1, "host write not on the port");
    commit_idle();
    check_tables();
  endtask

  // ===========================================================================
  // Mode changes
  // ===========================================================================

  task automatic reset_table_of(input int mode, input int l, output entry_t expected[PATTERNS]);
    /*verilator unroll_disable*/
    for (int q = 0; q < PATTERNS; q++) begin
      expected[q] = reset_pair(mode, l, q);
    end
  endtask

  // Checks the target mode and the restart pulse of a mode change served in
  // cycle serve, against the logs.
  task automatic check_mode_signals(input int unsigned serve, input int mode_to);
    check(
        lead_cycles.size() == PATTERNS, $sformatf(
        "target mode led the active mode in %0d cycles, expected %0d", lead_cycles.size(), PATTERNS
        ));
    foreach (lead_cycles[i]) begin
      check(lead_cycles[i] == serve + 1 + i && lead_modes[i] == mode_to, $sformatf(
            "target mode %0d in %0d, expected %0d from %0d",
            lead_modes[i],
            lead_cycles[i],
            mode_to,
            serve + 1
            ));
    end
    check(restart_cycles.size() == 1 && restart_cycles[0] == serve + 1, $sformatf(
          "training restart pulses %0d, the first in %0d, expected one in %0d",
          restart_cycles.size(),
          restart_cycles.size() > 0 ? restart_cycles[0] : 0,
          serve + 1
          ));
  endtask

  task automatic model_mode_change(input int mode_to, input int l_to,
                                   input entry_t expected[PATTERNS]);
    model_swap(expected, l_to);
    exp_mode          = mode_to;
    exp_acquired      = 1'b0;
    exp_fitted        = 1'b0;
    exp_shadow_fitted = 1'b0;
    if (exp_staging) begin
      exp_staging      = 1'b0;
      exp_staging_lost = 1'b1;
    end
  endtask

  // A mode change to an idle sequencer, with STATUS read in its swap cycle
  // and after it.
  task automatic mode_change_idle(input int mode_to, input int l_to);
    int unsigned serve;
    int          epoch;
    entry_t      expected[PATTERNS];
    check(mode_to != exp_mode, "mode_change_idle needs another mode");
    write_reg(ADDR_L_NEXT, 32'(mode_to << 8 | l_to));
    reset_table_of(mode_to, l_to, expected);
    epoch = exp_epoch;
    clear_logs();
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    serve = last_access + 1;

    wait_until_end_of(serve + PATTERNS - 2);
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == serve + PATTERNS, "STATUS read in the mode change swap cycle misplaced");
    check(
        last_rdata[15] == exp_acquired && last_rdata[STATUS_MODE_BIT] == 1'(exp_mode)
          && last_rdata[3:0] == 4'(epoch),
        "ACQUIRED, mode or epoch changed before the end of the mode change swap");
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(
        !last_rdata[15] && last_rdata[STATUS_MODE_BIT] == 1'(mode_to)
          && last_rdata[6:4] == 3'(l_to) && last_rdata[3:0] == 4'((epoch + 1) % 16),
        "ACQUIRED, mode, L or epoch wrong after the mode change swap");
    wait_idle();

    check_counts(1);
    check_operation(0, KIND_L_CHANGE, serve, (epoch + 1) % 16, l_to);
    check(swap_modes.size() == 1 && swap_modes[0] == mode_to, "mode change swapped another mode");
    check_l_change_writes(0, serve, expected);
    check_mode_signals(serve, mode_to);
    model_mode_change(mode_to, l_to, expected);
    check_tables();
  endtask

  task automatic test_mode_change();
    int modes[$];
    int ls   [$];
    int pam4_l;

    check_reset_forms();
    check(exp_mode == NRZ, "mode tests start in NRZ");

    // every reset table, each entered from the other mode with ACQUIRED set
    pam4_l = PAM4_LONGEST;
    /*verilator unroll_disable*/
    for (int l = L_MIN; l <= L_MAX; l++) begin
      modes.push_back(PAM4);
      ls.push_back(pam4_l);
      modes.push_back(NRZ);
      ls.push_back(l);
      pam4_l = (pam4_l == PAM4_SHORTEST) ? PAM4_LONGEST : pam4_l - 1;
    end
    modes.push_back(PAM4);
    ls.push_back(PAM4_SHORTEST);
    modes.push_back(NRZ);
    ls.push_back(L_MAX);
    foreach (modes[i]) begin
      load_random_table();
      check(exp_acquired, "no acquired table before the mode change");
      mode_change_idle(modes[i], ls[i]);
    end
    check(exp_mode == NRZ && exp_l == L_MAX, "mode sequence did not end in NRZ at L_MAX");

    // same-mode PAM4 changes collapse and expand by the pattern width
    mode_change_idle(PAM4, PAM4_LONGEST);
    /*verilator unroll_disable*/
    for (int l_from = PAM4_SHORTEST; l_from <= PAM4_LONGEST; l_from++) begin
      /*verilator unroll_disable*/
      for (int l_to = PAM4_SHORTEST; l_to <= PAM4_LONGEST; l_to++) begin
        if (exp_l != l_from) l_change_idle(l_from);
        load_random_table();
        l_change_idle(l_to);
        check(exp_acquired, "same-mode L change cleared ACQUIRED");
        check_tables();
      end
    end
    mode_change_idle(NRZ, L_MAX);
  endtask

  task automatic test_mode_pending();
    int unsigned serve;
    int unsigned unlock;
    int          epoch;
    int          mode_to;
    int          l_to;
    entry_t      expected[PATTERNS];

    // COMMIT written with L_CHANGE: the mode change is served and the commit
    // cancelled
    load_random_table();
    mode_to = 1 - exp_mode;
    l_to = (mode_to == PAM4) ? PAM4_LONGEST : L_MIN;
    write_reg(ADDR_L_NEXT, 32'(mode_to << 8 | l_to));
    reset_table_of(mode_to, l_to, expected);
    epoch = exp_epoch;
    clear_logs();
    write_reg(ADDR_CTRL, BIT_COMMIT | BIT_L_CHANGE);
    serve = last_access + 1;
    transfer(1'b0, ADDR_STATUS, '0, 4'h0);
    check(last_access == serve + 1, "STATUS read after the mode change serve misplaced");
    check(last_rdata[8] && !last_rdata[9] && !last_rdata[10],
          "BUSY low, or a commit or L change pending, after the mode change serve");
    wait_idle();
    check_counts(1);
    check_operation(0, KIND_L_CHANGE, serve, (epoch + 1) % 16, l_to);
    check_l_change_writes(0, serve, expected);
    check_mode_signals(serve, mode_to);
    model_mode_change(mode_to, l_to, expected);
    check_tables();

    // COMMIT pending behind a tracker commit's drain is cancelled by the
    // mode change served at the unlock
    load_random_table();
    mode_to = 1 - exp_mode;
    l_to = (mode_to == PAM4) ? PAM4_SHORTEST : L_MAX;
    write_reg(ADDR_L_NEXT, 32'(mode_to << 8 | l_to));
    reset_table_of(mode_to, l_to, expected);
    epoch = exp_epoch;
    clear_logs();
    serve = cycle + 1;
    track_pulse[serve] = 1'b1;
    unlock = serve + COMMIT_CYCLES;
    wait_until_end_of(serve);
    write_reg(ADDR_CTRL, BIT_COMMIT);
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    expect_reg(ADDR_STATUS,
               32'(exp_mode << STATUS_MODE_BIT | 1 << 15 | 1 << 10 | 1 << 9 | 1 << 8
                                | exp_l << 4 | (epoch + 1) % 16));
    wait_idle();
    check_counts(2);
    check_operation(0, KIND_TRACK, serve, (epoch + 1) % 16, exp_l);
    model_track_commit();
    check_operation(1, KIND_L_CHANGE, unlock, (epoch + 2) % 16, l_to);
    check_l_change_writes(0, unlock, expected);
    check_mode_signals(unlock, mode_to);
    model_mode_change(mode_to, l_to, expected);
    check_tables();

    // COMMIT reaching the sequencer in the serve cycle is cancelled, one
    // reaching it a cycle later is served after the unlock and acquires
    /*verilator unroll_disable*/
    for (int late = 0; late < 2; late++) begin
      load_random_table();
      mode_to = 1 - exp_mode;
      l_to = (mode_to == PAM4) ? PAM4_LONGEST : L_MAX - late;
      write_reg(ADDR_L_NEXT, 32'(mode_to << 8 | l_to));
      reset_table_of(mode_to, l_to, expected);
      epoch = exp_epoch;
      clear_logs();
      write_reg(ADDR_CTRL, BIT_COMMIT);
      serve  = last_access + 1;
      unlock = serve + COMMIT_CYCLES;
      write_reg(ADDR_CTRL, BIT_L_CHANGE);
      wait_until_end_of(unlock - 3 + late);
      write_reg(ADDR_CTRL, BIT_COMMIT);
      check(last_access == unlock - 1 + late, "COMMIT around the mode change serve misplaced");
      transfer(1'b0, ADDR_STATUS, '0, 4'h0);
      check(last_rdata[9] == 1'(late), $sformatf(
            "PEND_COMMIT %0d in %0d after a COMMIT reaching the mode change serve cycle %s",
            last_rdata[9],
            last_access,
            late != 0 ? "plus one" : ""
            ));
      wait_idle();
      check_counts(2 + late);
      check_operation(0, KIND_COMMIT, serve, (epoch + 1) % 16, exp_l);
      model_commit();
      check_operation(1, KIND_L_CHANGE, unlock, (epoch + 2) % 16, l_to);
      check_l_change_writes(0, unlock, expected);
      check_mode_signals(unlock, mode_to);
      model_mode_change(mode_to, l_to, expected);
      if (late == 1) begin
        check_operation(2, KIND_COMMIT, unlock + L_CHANGE_CYCLES, (epoch + 3) % 16, l_to);
        check(swap_modes.size() == 3 && swap_modes[2] == mode_to,
              "commit after a mode change changed mode");
        model_commit();
      end
      check_tables();
    end

    // host staging is lost to a mode change, which raises STAGING_LOST and
    // its interrupt at the end of the serve cycle
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    write_shadow(2, random_entry());
    write_shadow(PATTERNS - 1, random_entry());
    expect_status();
    mode_to = 1 - exp_mode;
    l_to = (mode_to == PAM4) ? PAM4_SHORTEST : L_MIN;
    write_reg(ADDR_L_NEXT, 32'(mode_to << 8 | l_to));
    reset_table_of(mode_to, l_to, expected);
    epoch = exp_epoch;
    clear_logs();
    write_reg(ADDR_CTRL, BIT_L_CHANGE);
    serve = last_access + 1;
    wait_idle();
    check(lost_cycles.size() == 1 && lost_cycles[0] == serve,
          "STAGING_LOST not raised in the serve cycle");
    check_counts(1);
    check_operation(0, KIND_L_CHANGE, serve, (epoch + 1) % 16, l_to);
    check_l_change_writes(0, serve, expected);
    model_mode_change(mode_to, l_to, expected);
    check(exp_staging_lost, "model lost no staging");
    expect_reg(ADDR_IRQ_STATUS, 32'(1 << IRQ_STAGING_LOST | 1 << IRQ_L_CHANGE_DONE));
    check_tables();
    write_reg(ADDR_CTRL, BIT_STAGING_CLEAR);
    exp_staging_lost = 1'b0;
    write_reg(ADDR_IRQ_STATUS, IRQ_ALL);
    if (exp_mode != NRZ) mode_change_idle(NRZ, L_MAX);
    else if (exp_l != L_MAX) l_change_idle(L_MAX);
    check_tables();
  endtask

  task automatic test_reset_in_operation();
    int unsigned request;
    write_reg(ADDR_L_NEXT, 32'(L_MIN));
    write_reg(ADDR_IRQ_ENABLE, IRQ_ALL);
    tb_events = irq_t'(1 << IRQ_LOS);
    @(negedge clk);
    tb_events = '0;
    write_reg(ADDR_CTRL, BIT_L_CHANGE | 32'h3);
    repeat (20) @(negedge clk);
    check(status.busy && irq, "no operation in progress before reset");

    // an access phase held through reset gets no answer
    rst_n = 1'b0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ADDR_ID;
    repeat (4) begin
      @(posedge clk);
      check(!pready && !pslverr && prdata == '0 && !irq, "outputs active in reset");
      check(table_write == '0 && !table_ctrl.swap && !table_ctrl.copy, "table access in reset");
      @(negedge clk);
      penable = 1'b1;
    end
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    @(negedge clk);
    model_reset();
    expect_reg(ADDR_L_NEXT, 32'(L_MAX));
    check(last_waits == 0, "first access after reset waited");
    test_reset_values();

    // an L change and a tracker commit leave ACQUIRED low, a load sets it
    l_change_idle(L_MIN);
    expect_status();
    check_tables();
    track_idle();
    check_tables();
    load_idle();
    expect_status();

    // reset in the drain of an install
    prepare_load();
    clear_logs();
    request = cycle + 1;
    load_raise[request] = 1'b1;
    wait_until_end_of(request + 20);
    check(status.busy && install_cycles.size() == 1, "no install in progress before reset");
    rst_n = 1'b0;
    @(negedge clk);
    repeat (3) begin
      @(posedge clk);
      check(
          table_write == '0 && !table_ctrl.swap && !table_ctrl.copy && !load_grant && !reconf_serve
              && !track_applied,
          "sequencer active in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    @(negedge clk);
    model_reset();
    test_reset_values();
    check(grant_cycles.size() == 1 && !load_request, "install request survived reset");
    check(copy_cycles.size() == 0 && done_cycles.size() == 0, "install copied or done after reset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    seed = plusarg_seed();
    seed_urandom(seed);
    errors             = 0;
    cycle              = 0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pstrb              = '0;
    pprot              = '0;
    tb_events          = '0;
    ingress_los        = 1'b0;
    ingress_stuck      = 1'b0;
    ingress_level_fail = 1'b0;
    train_status       = '0;
    mon_counters       = '0;
    mon_locked         = 1'b0;
    load_request       = 1'b0;
    train_granted      = 1'b0;
    train_entries      = '{default: '0};
    train_counted      = '{default: 1'b0};
    train_level        = '0;
    burst_enable       = 1'b0;
    burst_level        = 1'b0;
    burst_save         = 1'b0;
    profile_level      = '0;
    profile_request    = '0;
    flag               = 1'b0;
    burst_profile      = '0;
    profile_status     = '0;
    level              = '0;
    prefetch_table     = '0;
    rst_n              = 1'b0;

    if (SYMBOLS == 128) begin
      check(
          D_DRAIN == DRAIN && COMMIT_BOUND == 42 && L_CHANGE_BOUND == 106
            && LOCK_BOUND == HOST_WAIT_MAX,
          "package bounds differ from the specification");
    end
    check(INSTALL_BOUND == COMMIT_CYCLES && FIT_BOUND == FIT_CYCLES,
          "install or fit bound differs from the specification");

    apply_reset(4);
    $display("tb_reconf: reset values");
    test_reset_values();
    $display("tb_reconf: read and write");
    test_read_write();
    $display("tb_reconf: burst and profile fields");
    test_profile_fields();
    $display("tb_reconf: errors");
    test_errors();
    $display("tb_reconf: interrupts");
    test_interrupts();
    $display("tb_reconf: commit timing");
    test_commit_timing();
    $display("tb_reconf: L change for every pair");
    test_l_change_pairs();
    $display("tb_reconf: pending requests");
    test_pending();
    $display("tb_reconf: staging");
    test_staging();
    $display("tb_reconf: wait bound");
    test_wait_bound();
    $display("tb_reconf: trainer and monitor status");
    test_unit_status();
    $display("tb_reconf: training loads");
    test_load();
    $display("tb_reconf: tracker commits and candidates");
    test_track();
    $display("tb_reconf: mode changes");
    test_mode_change();
    $display("tb_reconf: mode changes and pending requests");
    test_mode_pending();
    $display("tb_reconf: reset in operation");
    test_reset_in_operation();
    apply_reset(2);
    $display("tb_reconf: burst switch");
    test_switch();
    $display("tb_reconf: burst switch against other operations");
    test_switch_abandon();
    $display("tb_reconf: level fit");
    test_level_fit();
    $display("tb_reconf: host profile operations");
    test_profile_ops();
    $display("tb_reconf: save rule and refined bit");
    test_save_rule();
    $display("tb_reconf: training install in burst mode and fitted bit");
    test_install_burst();

    if (errors != 0) $fatal(1, "tb_reconf: %0d errors", errors);
    $display("PASS tb_reconf (%0d cycles, seed %0d)", cycle, seed);
    $finish;
  end

endmodule
