// =============================================================================
// eru_profile.sv : burst profile store and prefetch bank
// =============================================================================

module eru_profile
  import eru_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Only the burst fields of the configuration are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                  i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_announce_valid,
    input  profile_t              i_announce_profile,
    input  logic                  i_flag,
    input  logic                  i_switch,
    input  logic                  i_save,
    input  logic                  i_save_valid,
    input  profile_cmd_t          i_cmd,
    input  table_t          [1:0] i_banks,
    // verilator lint_off UNUSEDSIGNAL
    input  table_info_t           i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    output profile_tag_t          o_burst_profile,
    output table_t                o_prefetch,
    output profile_status_t       o_status,
    output table_write_t          o_write,
    output logic                  o_done
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  typedef logic [RAM_DATA_W-1:0] row_t;
  typedef logic [ROW_W-1:0] row_index_t;

  localparam int MODES = 2;
  localparam int L_CODES = 2 ** L_W;
  localparam int KINDS = MODES * L_CODES;
  localparam int HOST_COUNT_W = $clog2(PROFILE_LOAD_BOUND + 1);
  localparam row_index_t LAST_ROW = row_index_t'(PROFILE_ROWS - 1);

  // Reset tables and their level references by mode and L. Codes that no
  // register accepts hold the NRZ table at L_MAX.
  typedef level_t [KINDS-1:0] reset_levels_t;

  function automatic reset_levels_t build_reset_levels();
    reset_levels_t levels;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (l_allowed(mode_t'(kind / L_CODES), l_t'(kind % L_CODES))) begin
        levels[kind] = reset_level(mode_t'(kind / L_CODES), l_t'(kind % L_CODES));
      end else begin
        levels[kind] = reset_level(MODE_NRZ, l_t'(L_MAX));
      end
    end
    return levels;
  endfunction

  localparam table_t [MODES-1:0][L_CODES-1:0] RESET_TABLES = reset_tables(
      reset_table(MODE_NRZ, l_t'(L_MAX))
  );
  localparam reset_levels_t RESET_LEVELS = build_reset_levels();

  localparam profile_meta_t RESET_META = '{
      valid: 1'b0,
      mode: MODE_NRZ,
      l: l_t'(L_MAX),
      level: reset_level(MODE_NRZ, l_t'(L_MAX))
  };

  function automatic row_t table_row(input table_t entries, input row_index_t row);
    return entries[2*row+:2];
  endfunction

  function automatic row_t reset_row(input mode_t mode, input l_t l, input row_index_t row);
    return table_row(RESET_TABLES[mode][l], row);
  endfunction

  // What a prefetch or a LOAD takes as the profile's metadata: an invalid
  // profile reads as its mode's reset table at its L.
  function automatic profile_meta_t fetched_meta(input profile_meta_t meta);
    profile_meta_t result;
    result = meta;
    if (!meta.valid) result.level = RESET_LEVELS[{meta.mode, meta.l}];
    return result;
  endfunction

  // ===========================================================================
  // Metadata
  // ===========================================================================

  profile_meta_t [PROFILES-1:0] meta_r;
  profile_meta_t [PROFILES-1:0] meta_nxt;
  logic                         meta_write;
  profile_t                     meta_write_index;
  profile_meta_t                meta_write_value;

  always_comb begin
    meta_nxt = meta_r;
    if (meta_write) meta_nxt[meta_write_index] = meta_write_value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) meta_r <= {PROFILES{RESET_META}};
    else meta_r <= meta_nxt;
  end

  // ===========================================================================
  // Announcement delay
  // ===========================================================================

  logic     [ANNOUNCE_LAT-1:0] announce_valid_r;
  profile_t [ANNOUNCE_LAT-1:0] announce_profile_r;
  logic                        drop;
  logic                        arrival;
  profile_t                    arrival_profile;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cfg.burst_enable) begin
      announce_valid_r <= '0;
    end else begin
      announce_valid_r <= {announce_valid_r[ANNOUNCE_LAT-2:0], i_announce_valid};
    end
    announce_profile_r <= {announce_profile_r[ANNOUNCE_LAT-2:0], i_announce_profile};
  end

  assign drop            = !i_cfg.burst_enable;
  assign arrival         = announce_valid_r[ANNOUNCE_LAT-1];
  assign arrival_profile = announce_profile_r[ANNOUNCE_LAT-1];

  // ===========================================================================
  // Next burst, pending switch and queue
  // ===========================================================================

  // next_r is the profile that the next flag takes. While a switch is
  // pending, an announcement waits there with queued_r set. The switch's
  // serve releases it, and in the following cycle it is handled as an
  // arrival, unless a flag takes it first.
  profile_tag_t next_r;
  profile_tag_t next_nxt;
  logic         queued_r;
  logic         queued_nxt;
  logic         release_r;
  logic         release_nxt;
  logic         pending_r;
  logic         pending_nxt;
  profile_tag_t switch_profile_r;
  profile_tag_t switch_profile_nxt;
  logic         pending_flagged;
  logic         swapped;
  logic         start_request;
  logic         start_arrival;
  profile_t     start_profile;

  // Prefetch request of this cycle, worked out from registers for either
  // value of the flag, so that a flag reaches the RAM pins through one
  // multiplexer
  logic         plain_request;
  logic         plain_arrival;
  logic         flagged_request;
  logic         flagged_arrival;

  assign plain_arrival   = arrival && !pending_r;
  assign plain_request   = plain_arrival || (release_r && queued_r);
  assign flagged_arrival = arrival && !next_r.valid;
  assign flagged_request = flagged_arrival || queued_r;

  assign start_arrival   = i_flag ? flagged_arrival : plain_arrival;
  assign start_request   = (i_flag ? flagged_request : plain_request) && !drop;
  assign start_profile   = start_arrival ? arrival_profile : next_r.index;

  always_comb begin
    next_nxt           = next_r;
    queued_nxt         = queued_r;
    pending_nxt        = pending_r;
    switch_profile_nxt = switch_profile_r;
    release_nxt        = 1'b0;
    swapped            = 1'b0;

    // Flag first
    if (i_flag) begin
      pending_nxt        = next_r.valid;
      switch_profile_nxt = next_r;
      next_nxt.valid     = 1'b0;
      queued_nxt         = 1'b0;
    end else if (release_r && queued_r) begin
      queued_nxt = 1'b0;
    end
    pending_flagged = pending_nxt;

    // Then the announcement, which replaces a released one
    if (arrival) begin
      next_nxt   = '{valid: 1'b1, index: arrival_profile};
      queued_nxt = pending_flagged;
    end

    // Then the switch. One served without a flag is late and swaps, even
    // when its profile has become active since its flag.
    if (i_switch) begin
      swapped     = !i_flag || switch_profile_nxt != i_table_info.active_profile;
      pending_nxt = 1'b0;
      release_nxt = queued_nxt;
    end

    // BURST_STATUS.NEXT keeps the index of a taken or dropped announcement.
    if (drop) begin
      next_nxt.valid = 1'b0;
      queued_nxt = 1'b0;
      release_nxt = 1'b0;
      pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r           <= '0;
      queued_r         <= 1'b0;
      release_r        <= 1'b0;
      pending_r        <= 1'b0;
      switch_profile_r <= '0;
    end else begin
      next_r           <= next_nxt;
      queued_r         <= queued_nxt;
      release_r        <= release_nxt;
      pending_r        <= pending_nxt;
      switch_profile_r <= switch_profile_nxt;
    end
  end

  assign o_burst_profile = next_r;

  // ===========================================================================
  // Host operations
  // ===========================================================================

  // The count runs from 1 in h + 1 to the last busy cycle, h + bound - 1.
  logic                           host_busy_r;
  profile_op_t                    host_op_r;
  logic        [HOST_COUNT_W-1:0] host_count_r;
  logic        [HOST_COUNT_W-1:0] host_bound;
  logic                           host_served;
  logic                           host_done;
  logic                           host_port;
  profile_t                       host_index_r;

  assign host_served = i_cmd.op != PROFILE_NONE;

  always_comb begin
    case (host_op_r)
      PROFILE_LOAD: host_bound = HOST_COUNT_W'(PROFILE_LOAD_BOUND - 1);
      PROFILE_SAVE: host_bound = HOST_COUNT_W'(PROFILE_SAVE_BOUND - 1);
      default:      host_bound = HOST_COUNT_W'(PROFILE_SET_BOUND - 1);
    endcase
  end

  assign host_done = host_busy_r && host_count_r == host_bound;

  // A LOAD leaves the port after its last row read, and its last two
  // patterns come from the RAM output and a register.
  assign host_port = host_busy_r
      && (host_op_r != PROFILE_LOAD || host_count_r <= HOST_COUNT_W'(2 * PROFILE_ROWS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_busy_r  <= 1'b0;
      host_op_r    <= PROFILE_NONE;
      host_count_r <= '0;
    end else if (host_served) begin
      host_busy_r  <= 1'b1;
      host_op_r    <= i_cmd.op;
      host_count_r <= HOST_COUNT_W'(1);
      host_index_r <= i_cmd.index;
    end else if (host_done) begin
      host_busy_r <= 1'b0;
      host_op_r   <= PROFILE_NONE;
    end else if (host_busy_r) begin
      host_count_r <= host_count_r + 1'b1;
    end
  end

  assign o_done = host_done;

  // Profile and metadata of the operation, for the shadow after a LOAD. The
  // metadata is read in h + 1 from the registered index, which cuts the
  // path from the request, and no write reaches it before the end of h + 1.
  profile_tag_t  op_profile_r;
  profile_meta_t op_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_profile_r <= '0;
      op_meta_r    <= RESET_META;
    end else begin
      if (host_served) op_profile_r <= '{valid: 1'b1, index: i_cmd.index};
      if (host_busy_r && host_count_r == HOST_COUNT_W'(1)) begin
        op_meta_r <= fetched_meta(meta_r[host_index_r]);
      end
    end
  end

  // SET
  logic     set_r;
  profile_t set_index_r;
  mode_t    set_mode_r;
  l_t       set_l_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) set_r <= 1'b0;
    else set_r <= i_cmd.op == PROFILE_SET;
    if (i_cmd.op == PROFILE_SET) begin
      set_index_r <= i_cmd.index;
      set_mode_r  <= i_cmd.mode;
      set_l_r     <= i_cmd.l;
    end
  end

  // ===========================================================================
  // Row writer: switch save and host SAVE
  // ===========================================================================

  // Row i goes to the RAM in cycle start + 1 + i, from a register loaded from
  // the bank in the cycle before. In a switch's serve cycle the outgoing bank
  // is still the active one, and from the next cycle on it is the shadow, so
  // the bank index is taken once.
  logic          writer_r;
  logic          writer_bank_r;
  row_index_t    writer_row_r;
  profile_t      writer_index_r;
  profile_meta_t writer_meta_r;
  row_t          writer_data_r;
  logic          writer_last_r;
  logic          writer_last;
  logic          save_start;
  logic          host_save_start;
  logic          writer_start;
  logic          writer_start_bank;
  row_index_t    writer_read_row;
  logic          writer_read_bank;
  profile_meta_t save_meta;
  profile_meta_t host_save_meta;

  assign save_meta = '{
          valid: i_save_valid,
          mode: i_table_info.active_mode,
          l: i_table_info.active_l,
          level: i_table_info.active_level
      };
  assign host_save_meta = '{
          valid: 1'b1,
          mode: i_table_info.shadow_mode,
          l: i_table_info.shadow_l,
          level: i_cmd.level
      };

  assign save_start = i_switch && i_save;
  assign host_save_start = i_cmd.op == PROFILE_SAVE;
  assign writer_start = save_start || host_save_start;
  assign writer_start_bank = save_start ? i_table_info.bank : !i_table_info.bank;
  assign writer_last = writer_last_r;
  assign writer_read_row = writer_start ? '0 : writer_row_r + 1'b1;
  assign writer_read_bank = writer_start ? writer_start_bank : writer_bank_r;

  // The last row is known a cycle ahead, so the metadata write enables of
  // every profile start at a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_r      <= 1'b0;
      writer_last_r <= 1'b0;
    end else begin
      writer_last_r <= writer_r && writer_row_r == LAST_ROW - 1'b1;
      if (writer_start) writer_r <= 1'b1;
      else if (writer_last) writer_r <= 1'b0;
    end
    if (writer_start) begin
      writer_bank_r  <= writer_start_bank;
      writer_row_r   <= '0;
      writer_index_r <= save_start ? i_table_info.active_profile.index : i_cmd.index;
      writer_meta_r  <= save_start ? save_meta : host_save_meta;
    end else if (writer_r) begin
      writer_row_r <= writer_row_r + 1'b1;
    end
    if (writer_start || writer_r) begin
      writer_data_r <= table_row(i_banks[writer_read_bank], writer_read_row);
    end
  end

  // Metadata port: a writer's last row or a SET, never both
  always_comb begin
    meta_write       = 1'b0;
    meta_write_index = writer_index_r;
    meta_write_value = writer_meta_r;
    if (writer_last) begin
      meta_write = 1'b1;
    end else if (set_r) begin
      meta_write = 1'b1;
      meta_write_index = set_index_r;
      meta_write_value = '{
          valid: 1'b0,
          mode: set_mode_r,
          l: set_l_r,
          level: RESET_LEVELS[{set_mode_r, set_l_r}]
      };
    end
  end

  // ===========================================================================
  // Prefetch
  // ===========================================================================

  // A prefetch reads row i in cycle p + i, registers it in p + i + 1 and
  // writes it into the bank in p + i + 2, so the bank is complete from
  // p + PREFETCH_LAT. An invalid profile holds the port for as long but
  // takes its reset table, and the RAM is not read.
  logic          fetch_r;
  logic          fetch_nxt;
  logic          fetch_wait_r;
  logic          fetch_wait_nxt;
  logic          fetch_reset_r;
  profile_tag_t  target_r;
  profile_tag_t  target_nxt;
  logic          complete_r;
  logic          complete_nxt;
  profile_meta_t fetch_meta_r;
  row_index_t    fetch_row_r;
  logic          fetch_last;
  logic          port_free;
  logic          fetch_start;
  profile_t      fetch_start_index;
  logic          fetch_start_valid;
  logic          fetch_first_r;
  profile_meta_t target_meta;
  logic          restart;
  logic          abandon;
  logic          taken_r;

  // Read and fill stages
  logic          read_valid_r;
  logic          read_last_r;
  row_index_t    read_row_r;
  logic          fill_valid_r;
  logic          fill_last_r;
  row_index_t    fill_row_r;
  row_t          fill_data_r;
  row_t          ram_rdata;
  table_t        bank_r;

  assign fetch_last = fetch_r && fetch_row_r == LAST_ROW;

  // A host operation is served only while no prefetch wants the port, and a
  // switch with a save only while the prefetch is complete, so neither
  // serve is needed here and the RAM pins do not wait for the sequencer.
  assign port_free = !writer_r && !host_port;

  // A host SAVE or SET of the target, unless a switch has taken the bank,
  // restarts the prefetch in the cycle after its last busy cycle, and the
  // bank stays complete until then.
  assign restart = host_done && (host_op_r == PROFILE_SAVE || host_op_r == PROFILE_SET)
      && target_r.valid && !taken_r && target_r.index == host_index_r;

  always_comb begin
    fetch_start       = 1'b0;
    fetch_start_index = target_r.index;
    fetch_wait_nxt    = fetch_wait_r;
    target_nxt        = target_r;
    complete_nxt      = complete_r || (fill_valid_r && fill_last_r);
    abandon           = 1'b0;
    if (start_request) begin
      abandon           = 1'b1;
      target_nxt        = '{valid: 1'b1, index: start_profile};
      fetch_start_index = start_profile;
      fetch_start       = port_free;
      fetch_wait_nxt    = !port_free;
    end else if (restart) begin
      abandon        = 1'b1;
      fetch_wait_nxt = 1'b1;
    end else if (fetch_wait_r && port_free) begin
      fetch_start    = 1'b1;
      fetch_wait_nxt = 1'b0;
    end
    if (abandon) complete_nxt = 1'b0;
    if (drop) begin
      abandon        = 1'b1;
      fetch_start    = 1'b0;
      fetch_wait_nxt = 1'b0;
      target_nxt     = '0;
      complete_nxt   = 1'b0;
    end
  end

  // Only the valid bit is read in the start cycle, for the RAM enable, and
  // it is read for each registered candidate before a flag picks one. No
  // metadata write can meet a prefetch, so the rest is read from the
  // registered target in the cycles after.
  assign target_meta = meta_r[target_r.index];
  assign fetch_start_valid = !start_request ? target_meta.valid :
      start_arrival ? meta_r[arrival_profile].valid : meta_r[next_r.index].valid;

  always_comb begin
    fetch_nxt = fetch_r && !fetch_last && !abandon;
    if (fetch_start) fetch_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r      <= 1'b0;
      fetch_wait_r <= 1'b0;
      target_r     <= '0;
      complete_r   <= 1'b0;
      fetch_meta_r <= RESET_META;
      taken_r      <= 1'b0;
    end else begin
      taken_r      <= (taken_r || (i_switch && swapped)) && !abandon;
      fetch_r      <= fetch_nxt;
      fetch_wait_r <= fetch_wait_nxt;
      target_r     <= target_nxt;
      complete_r   <= complete_nxt;
      if (fetch_first_r) fetch_meta_r <= fetched_meta(target_meta);
    end
    if (fetch_start) begin
      fetch_row_r   <= row_index_t'(1);
      fetch_reset_r <= !fetch_start_valid;
    end else if (fetch_r) begin
      fetch_row_r <= fetch_row_r + 1'b1;
    end
  end

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      fetch_first_r <= 1'b0;
    end else begin
      read_valid_r  <= fetch_start || (fetch_r && !abandon);
      fetch_first_r <= fetch_start;
    end
    if (fetch_start) begin
      read_last_r <= 1'b0;
      read_row_r  <= '0;
    end else if (fetch_r) begin
      read_last_r <= fetch_last;
      read_row_r  <= fetch_row_r;
    end
  end

  // Fill stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= read_valid_r && !abandon;
    end
    if (read_valid_r) begin
      fill_last_r <= read_last_r;
      fill_row_r <= read_row_r;
      fill_data_r <= fetch_reset_r ? reset_row(
          target_meta.mode, target_meta.l, read_row_r
      ) : ram_rdata;
    end
  end

  // Bank
  always_ff @(posedge i_clk) begin
    if (fill_valid_r) bank_r[2*fill_row_r+:2] <= fill_data_r;
  end

  assign o_prefetch = bank_r;

  // ===========================================================================
  // LOAD
  // ===========================================================================

  // Step k is cycle h + 1 + k. Even steps below 2 PROFILE_ROWS read row
  // k / 2. Odd steps present pattern k - 1 from the RAM output and keep the
  // row, and the even step after presents its other pattern.
  localparam int LOAD_STEP_W = ROW_W + 2;
  localparam logic [LOAD_STEP_W-1:0] LOAD_LAST_STEP = LOAD_STEP_W'(PATTERNS);

  logic                         load_r;
  logic       [LOAD_STEP_W-1:0] load_step_r;
  logic                         load_reset_r;
  profile_t                     load_index_r;
  mode_t                        load_mode_r;
  l_t                           load_l_r;
  entry_t                       load_high_r;
  row_t                         load_row;
  logic                         load_read;
  logic                         load_odd;
  row_index_t                   load_row_index;
  logic                         load_valid;
  mode_t                        load_mode;
  l_t                           load_l;

  assign load_valid = meta_r[i_cmd.index].valid;
  assign load_mode  = meta_r[i_cmd.index].mode;
  assign load_l     = meta_r[i_cmd.index].l;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else if (i_cmd.op == PROFILE_LOAD) begin
      load_r <= 1'b1;
    end else if (load_r && load_step_r == LOAD_LAST_STEP) begin
      load_r <= 1'b0;
    end
    if (i_cmd.op == PROFILE_LOAD) begin
      load_step_r  <= '0;
      load_reset_r <= !load_valid;
      load_index_r <= i_cmd.index;
      load_mode_r  <= load_mode;
      load_l_r     <= load_l;
    end else if (load_r) begin
      load_step_r <= load_step_r + 1'b1;
    end
  end

  assign load_odd = load_step_r[0];
  assign load_read = load_r && !load_odd && load_step_r < LOAD_LAST_STEP;
  assign load_row_index = row_index_t'(load_step_r >> 1);
  assign load_row = load_reset_r ? reset_row(load_mode_r, load_l_r, load_row_index) : ram_rdata;

  always_ff @(posedge i_clk) begin
    if (load_r && load_odd) load_high_r <= load_row[PHASES*REP_W+:PHASES*REP_W];
  end

  always_comb begin
    o_write = '0;
    if (load_r && load_step_r != '0) begin
      o_write.valid   = 1'b1;
      o_write.src     = SRC_SEQUENCER;
      o_write.pattern = pattern_t'(load_step_r - 1'b1);
      o_write.entry   = load_odd ? load_row[0+:PHASES*REP_W] : load_high_r;
    end
  end

  // ===========================================================================
  // RAM port
  // ===========================================================================

  logic                  ram_enable;
  logic                  ram_write;
  logic [RAM_ADDR_W-1:0] ram_addr;

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = {writer_index_r, writer_row_r};
    if (writer_r) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
    end else if (fetch_start) begin
      ram_enable = fetch_start_valid;
      ram_addr   = {fetch_start_index, row_index_t'(0)};
    end else if (fetch_r) begin
      ram_enable = !fetch_reset_r;
      ram_addr   = {target_r.index, fetch_row_r};
    end else if (load_read) begin
      ram_enable = !load_reset_r;
      ram_addr   = {load_index_r, load_row_index};
    end
  end

  eru_ram #(
      .ROWS (RAM_ROWS),
      .WIDTH(RAM_DATA_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (ram_write),
      .i_addr  (ram_addr),
      .i_wdata (writer_data_r),
      .o_rdata (ram_rdata)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  // A host operation may be served only while no save, prefetch or host
  // operation holds or waits for the port. A prefetch counts until its bank
  // is complete. An announcement that arrives with no switch pending, a
  // flag that takes a queued one and a released queue want the port in
  // their own cycle.
  logic          ram_busy;
  logic          complete;
  profile_meta_t selected_r;

  assign ram_busy = (target_r.valid && !complete_r) || writer_r || host_busy_r
      || (!drop && ((release_r && queued_r) || (arrival && !pending_flagged) || (i_flag && queued_r)));

  // A flag that takes a queued announcement restarts the prefetch, so the
  // bank no longer counts as complete for its switch.
  assign complete = complete_r && !(i_flag && queued_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) selected_r <= RESET_META;
    else selected_r <= fetched_meta(meta_r[i_cfg.profile_select]);
  end

  assign o_status = '{
          prefetch: '{complete: complete, target: target_r, meta: fetch_meta_r},
          queued: queued_r,
          queued_profile: queued_r ? next_r : '0,
          announced: next_r,
          ram_busy: ram_busy,
          selected: selected_r,
          op_profile: op_profile_r,
          op_meta: op_meta_r
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The save must end before the copy of its switch's drain rewrites the
  // bank that it reads.
  if (D_DRAIN <= SAVE_LAT) begin : g_save_fits_drain
    $error(
        "eru_profile: the save of %0d rows does not end within D_DRAIN = %0d", SAVE_LAT, D_DRAIN
    );
  end

`ifndef SYNTHESIS

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

`ifndef FORMAL

  default clocking @(posedge i_clk);
  endclocking

  // Rows written since reset, for the read check
  logic [RAM_ROWS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) written_r <= '0;
    else if (ram_enable && ram_write) written_r[ram_addr] <= 1'b1;
  end

  // One user of the port at a time
  a_port_one_user :
  assert property (disable iff (in_reset) $onehot0({writer_r, fetch_start || fetch_r, load_read}));

  a_port_known :
  assert property (disable iff (in_reset) !$isunknown({ram_enable, ram_write}));

  a_port_address_known :
  assert property (disable iff (in_reset) ram_enable |-> !$isunknown({ram_addr, ram_write}));

  a_write_data_known :
  assert property (disable iff (in_reset) ram_enable && ram_write |-> !$isunknown(writer_data_r));

  a_host_served_free :
  assert property (disable iff (in_reset) host_served |-> !ram_busy && !host_busy_r);

  a_host_served_no_start :
  assert property (disable iff (in_reset) host_served |-> !start_request && !fetch_wait_r);

  a_save_no_start :
  assert property (disable iff (in_reset) save_start |-> !start_request && !fetch_wait_r);

  a_save_port_free :
  assert property (disable iff (in_reset) save_start |-> !writer_r && !host_busy_r && !fetch_r);

  // A prefetch writes nothing but the prefetch bank.
  a_prefetch_no_ram_write :
  assert property (disable iff (in_reset) fetch_start || fetch_r |-> !ram_write);

  a_prefetch_no_shadow_write :
  assert property (disable iff (in_reset) o_write.valid |-> load_r);

  a_prefetch_no_meta_write :
  assert property (disable iff (in_reset) meta_write |-> !fetch_r && (writer_last || set_r));

  a_meta_one_writer :
  assert property (disable iff (in_reset) !(writer_last && set_r));

  // The bank that a switch saves stays as it was until the save ends, so
  // the save ends before the copy.
  table_t saved_bank_r;
  table_t saving_bank;

  assign saving_bank = i_banks[writer_bank_r];

  always_ff @(posedge i_clk) begin
    if (writer_start) saved_bank_r <= i_banks[writer_start_bank];
  end

  a_saved_bank_stable :
  assert property (disable iff (in_reset) writer_r |-> saving_bank == saved_bank_r);

  // No row is read before it was written, and an invalid profile is not
  // read at all.
  a_read_written :
  assert property (disable iff (in_reset) ram_enable && !ram_write |-> written_r[ram_addr]);

  a_read_valid_profile :
  assert property (disable iff (in_reset)
      ram_enable && !ram_write |-> meta_r[ram_addr[RAM_ADDR_W-1:ROW_W]].valid);

  a_read_data_known :
  assert property (disable iff (in_reset)
      read_valid_r && !fetch_reset_r && !abandon |-> !$isunknown(
      ram_rdata
  ));

  a_load_data_known :
  assert property (disable iff (in_reset) load_r && load_odd && !load_reset_r |-> !$isunknown(
      ram_rdata
  ));

  // Queue rules
  a_queue_holds_next :
  assert property (disable iff (in_reset) queued_r |-> next_r.valid);

  a_queue_behind_switch :
  assert property (disable iff (in_reset) queued_r |-> pending_r || release_r);

  a_queue_one_release :
  assert property (disable iff (in_reset) release_r && !i_switch |=> !release_r);

  a_switch_pending :
  assert property (disable iff (in_reset) i_switch |-> pending_r || (i_flag && next_r.valid));

  a_switch_takes_complete :
  assert property (disable iff (in_reset)
      i_switch && swapped |-> complete && target_r == switch_profile_nxt);

  a_save_with_switch :
  assert property (disable iff (in_reset)
      i_save |-> i_switch && swapped && i_table_info.active_profile.valid
      && i_table_info.active_refined);

  a_arrival_queued :
  assert property (disable iff (in_reset) arrival && pending_flagged && !drop |=> queued_r);

  a_complete_settles :
  assert property (disable iff (in_reset) complete_r |-> !fetch_r && !fetch_wait_r && !read_valid_r);

`endif
`endif

endmodule
