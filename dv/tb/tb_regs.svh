// =============================================================================
// tb_regs.svh : register access, reset and interrupt tests
// =============================================================================

class tb_regs extends tb_base;

  bit active_pam4_model = 1'b0;

  function new(virtual tb_if bus, string test_name = "regs");
    super.new(bus, test_name);
  endfunction

  // ===========================================================================
  // Access checks
  // ===========================================================================

  function data_t random_in_range(addr_t addr);
    data_t value;
    value = rng_next();
    case (addr)
      ADDR_L_NEXT: begin
        value[9:8] = 2'(rng_below(2));
        value[2:0] = value[8] ? 3'(PAM4_L_LOW + rng_below(PAM4_L_HIGH - PAM4_L_LOW + 1)) :
            3'(NRZ_L_LOW + rng_below(L_RESET - NRZ_L_LOW + 1));
      end
      ADDR_LOS_HOLDOFF:   value[6:0] = 7'(rng_below(65));
      ADDR_TRAIN_COUNT:   value[18:0] = 19'(1 + rng_below(262144));
      ADDR_TRAIN_LOCK:    value[7:0] = 8'(1 + rng_below(255));
      ADDR_TRAIN_TIMEOUT: value[15:0] = 16'(1 + rng_below(65535));
      ADDR_TRACK_CTRL: begin
        value[3:0]   = 4'(1 + rng_below(12));
        value[31:16] = 16'(1 + rng_below(65535));
      end
      ADDR_MON_CTRL:      value[15:0] = 16'(1 + rng_below(65535));
      ADDR_BURST_CTRL:    value[14:8] = 7'(4 << rng_below(5));
      default:            ;
    endcase
    return value;
  endfunction

  function data_t random_value(addr_t addr, data_t mask);
    int kind;
    kind = rng_below(3);
    if (kind == 0) return rng_next();
    if (kind == 1) return rng_next() & mask;
    return random_in_range(addr);
  endfunction

  function addr_t random_table_addr(bit shadow);
    return (shadow ? ADDR_SHADOW_TABLE : ADDR_ACTIVE_TABLE) + addr_t'(4 * rng_below(PATTERNS));
  endfunction

  task check_read_only();
    foreach (specs[i]) begin
      if (specs[i].access == ACCESS_RO) begin
        write_model(specs[i].addr, rng_next(), 4'b1111, {"read-only ", specs[i].name});
        read_model(specs[i].addr, {"read-only ", specs[i].name});
      end
    end
    repeat (8) begin
      addr_t addr;
      addr = random_table_addr(1'b0);
      write_model(addr, rng_next(), 4'b1111, "read-only ACTIVE_TABLE");
      read_model(addr, "read-only ACTIVE_TABLE");
    end
  endtask

  task check_version(string what);
    data_t    rdata;
    bit       error;
    version_t version;
    apb_read(ADDR_VERSION, rdata, error);
    version = version_t'(rdata);
    if (error) fail($sformatf("%s: VERSION read gave pslverr", what));
    if (version.major != VERSION_MAJOR) begin
      fail($sformatf("%s: VERSION.MAJOR %0d, expected %0d", what, version.major, VERSION_MAJOR));
    end
    if (version.minor != VERSION_MINOR) begin
      fail($sformatf("%s: VERSION.MINOR %0d, expected %0d", what, version.minor, VERSION_MINOR));
    end
  endtask

  task check_unmapped();
    addr_t addresses[$];
    addresses = '{
        12'h00C,
        12'h01C,
        12'h034,
        12'h038,
        12'h03C,
        12'h054,
        12'h058,
        12'h05C,
        12'h08C,
        12'h098,
        12'h09C,
        12'h0A8,
        12'h0AC,
        12'h0BC,
        12'h0CC,
        12'h0D0,
        12'h0FC,
        12'h100,
        12'h3FC,
        12'h600,
        12'h7FC,
        12'h800,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h011,
        12'h012,
        12'h013,
        12'h019,
        12'h091,
        12'h095,
        12'h401,
        12'h4FE,
        12'h501,
        12'h502,
        12'h5FF
    };
    repeat (24) begin
      addr_t addr;
      addr = addr_t'(rng_next());
      if (!is_mapped(addr)) addresses.push_back(addr);
    end
    foreach (addresses[i]) begin
      if (is_mapped(addresses[i])) $fatal(1, "testbench lists %03h as unmapped", addresses[i]);
      read_model(addresses[i], "unmapped");
      write_model(addresses[i], rng_next(), 4'b1111, "unmapped");
    end
    check_all("after unmapped writes");
  endtask

  task check_strobes();
    logic [3:0] strobes[$];
    strobes = '{4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0111, 4'b1011, 4'b1101, 4'b1110};
    foreach (specs[i]) begin
      if (specs[i].access != ACCESS_RO) begin
        foreach (strobes[k]) begin
          data_t value;
          value = (specs[i].access == ACCESS_CTRL) ? data_t'(rng_below(4)) :
              random_in_range(specs[i].addr);
          write_model(specs[i].addr, value, strobes[k], {"strobe ", specs[i].name});
        end
      end
    end
    foreach (strobes[k])
      write_model(random_table_addr(1'b1), rng_next(), strobes[k], "strobe table");
    check_all("after strobe writes");
  endtask

  typedef struct {
    addr_t addr;
    data_t data;
    bit    refused;
  } range_case_t;

  task check_ranges();
    range_case_t cases[$];
    cases = '{
        '{ADDR_L_NEXT, 32'd0, 1},
        '{ADDR_L_NEXT, 32'd1, 1},
        '{ADDR_L_NEXT, 32'd6, 1},
        '{ADDR_L_NEXT, 32'd7, 1},
        '{ADDR_L_NEXT, 32'd2, 0},
        '{ADDR_L_NEXT, 32'hFFFF_FFFD, 1},
        '{ADDR_L_NEXT, 32'hFFFF_FCFD, L_RESET < 5},
        '{ADDR_L_NEXT, 32'hFFFF_FDF9, 0},
        '{ADDR_L_NEXT, 32'h0000_0101, 0},
        '{ADDR_L_NEXT, 32'h0000_0100, 1},
        '{ADDR_L_NEXT, 32'h0000_0105, 1},
        '{ADDR_LOS_HOLDOFF, 32'd65, 1},
        '{ADDR_LOS_HOLDOFF, 32'd127, 1},
        '{ADDR_LOS_HOLDOFF, 32'd64, 0},
        '{ADDR_LOS_HOLDOFF, 32'd0, 0},
        '{ADDR_TRAIN_COUNT, 32'd0, 1},
        '{ADDR_TRAIN_COUNT, 32'd262145, 1},
        '{ADDR_TRAIN_COUNT, 32'h0007_FFFF, 1},
        '{ADDR_TRAIN_COUNT, 32'd1, 0},
        '{ADDR_TRAIN_COUNT, 32'hFFF8_0000 | 32'd262144, 0},
        '{ADDR_TRAIN_LOCK, 32'h1234_5600, 1},
        '{ADDR_TRAIN_LOCK, 32'h0000_0001, 0},
        '{ADDR_TRAIN_LOCK, 32'hFFFF_FFFF, 0},
        '{ADDR_TRAIN_TIMEOUT, 32'd0, 1},
        '{ADDR_TRAIN_TIMEOUT, 32'hFFFF_0000, 1},
        '{ADDR_TRAIN_TIMEOUT, 32'd1, 0},
        '{ADDR_TRAIN_TIMEOUT, 32'd65535, 0},
        '{ADDR_TRACK_CTRL, 32'h0100_0000, 1},
        '{ADDR_TRACK_CTRL, 32'h0100_000D, 1},
        '{ADDR_TRACK_CTRL, 32'h0100_000F, 1},
        '{ADDR_TRACK_CTRL, 32'h0000_0006, 1},
        '{ADDR_TRACK_CTRL, 32'h0001_0001, 0},
        '{ADDR_TRACK_CTRL, 32'hFFFF_FFFC, 0},
        '{ADDR_MON_CTRL, 32'd0, 1},
        '{ADDR_MON_CTRL, 32'hFFFF_0000, 1},
        '{ADDR_MON_CTRL, 32'd1, 0},
        '{ADDR_MON_CTRL, 32'd65535, 0},
        '{ADDR_BURST_CTRL, 32'h0000_0007, 1},
        '{ADDR_BURST_CTRL, 32'h0000_0307, 1},
        '{ADDR_BURST_CTRL, 32'h0000_0C00, 1},
        '{ADDR_BURST_CTRL, 32'h0000_4100, 1},
        '{ADDR_BURST_CTRL, 32'h0000_4000, 0},
        '{ADDR_BURST_CTRL, 32'hFFFF_84F8, 0},
        '{ADDR_BURST_CTRL, 32'h0000_0403, 0}
    };
    foreach (cases[i]) begin
      if (model_refuses(1'b1, cases[i].addr, cases[i].data, 4'b1111) != cases[i].refused) begin
        $fatal(1, "testbench range model disagrees on %03h %08h", cases[i].addr, cases[i].data);
      end
      // Move the register off the value the case would write, so a refused
      // write that is taken anyway shows.
      write_model(cases[i].addr, random_in_range(cases[i].addr), 4'b1111, "range setup");
      write_model(cases[i].addr, cases[i].data, 4'b1111, $sformatf("range %08h", cases[i].data));
      read_model(cases[i].addr, $sformatf("range %08h", cases[i].data));
    end
  endtask

  // Every mode and L pair, each written over a different allowed pair so
  // that a refused write which is taken anyway shows in the read back.
  task check_l_next_pairs();
    data_t allowed[$];
    for (int mode = 0; mode < 2; mode++) begin
      for (int l = 0; l < 8; l++) begin
        if (l_next_allowed(mode, l)) allowed.push_back(data_t'(mode << L_NEXT_MODE_POSITION | l));
      end
    end
    if (allowed.size() != L_RESET - NRZ_L_LOW + 1 + PAM4_L_HIGH - PAM4_L_LOW + 1) begin
      $fatal(1, "testbench lists %0d allowed L_NEXT pairs", allowed.size());
    end
    for (int mode = 0; mode < 4; mode++) begin
      for (int l = 0; l < 8; l++) begin
        data_t value;
        data_t setup_value;
        string what;
        value = (rng_next() & ~L_NEXT_MASK) | data_t'(mode << L_NEXT_MODE_POSITION | l);
        do
        setup_value = allowed[rng_below(allowed.size())];
        while (setup_value == (value & L_NEXT_MASK));
        what = $sformatf("L_NEXT mode %0d L %0d", mode, l);
        if (model_refuses(1'b1, ADDR_L_NEXT, value, 4'b1111) == l_next_allowed(mode, l)) begin
          $fatal(1, "testbench L_NEXT rule disagrees on %s", what);
        end
        write_model(ADDR_L_NEXT, setup_value, 4'b1111, {what, " setup"});
        write_model(ADDR_L_NEXT, value, 4'b1111, what);
        read_model(ADDR_L_NEXT, what);
      end
    end
    write_model(ADDR_L_NEXT, data_t'(L_RESET), 4'b1111, "L_NEXT restore");
  endtask

  task check_random_rw(input int rounds);
    repeat (rounds) begin
      foreach (specs[i]) begin
        if (specs[i].access == ACCESS_RW) begin
          write_model(specs[i].addr, random_value(specs[i].addr, specs[i].mask), (rng_below(8
                      ) == 0) ? 4'(rng_next()) : 4'b1111, {"random ", specs[i].name});
          read_model(specs[i].addr, {"random ", specs[i].name});
        end
      end
    end
    for (int p = 0; p < PATTERNS; p++) begin
      write_model(ADDR_SHADOW_TABLE + addr_t'(4 * p), rng_next(), 4'b1111, "random SHADOW_TABLE");
    end
    check_all("after random writes");
    expect_irq(1'b0, "no events");
  endtask

  task check_ctrl();
    repeat (8) begin
      data_t value;
      value = rng_next() & ~32'h0000_0F00;
      write_model(ADDR_CTRL, value, 4'b1111, "CTRL");
      read_model(ADDR_CTRL, "CTRL");
    end
    write_model(ADDR_CTRL, 32'h0000_1003, 4'b1111, "CTRL STAGING_CLEAR");
    read_model(ADDR_CTRL, "CTRL write-pulse bit");
  endtask

  // ===========================================================================
  // Mode fields
  // ===========================================================================

  // Active and shadow tables against R(mode, L), both phases.
  task check_mode_tables(bit pam4, int l, string what);
    for (int p = 0; p < PATTERNS; p++) begin
      data_t expected;
      expected = table_word(mode_reset_entry(pam4, l, p));
      read_expect(ADDR_ACTIVE_TABLE + addr_t'(4 * p), expected, 1'b0, $sformatf(
                  "%s ACTIVE_TABLE[%0d]", what, p));
      read_expect(ADDR_SHADOW_TABLE + addr_t'(4 * p), expected, 1'b0, $sformatf(
                  "%s SHADOW_TABLE[%0d]", what, p));
    end
  endtask

  // Writes L_NEXT and CTRL.L_CHANGE (with COMMIT when asked), then reads
  // STATUS back to back until BUSY reads 0. The swap is PATTERNS cycles after
  // the serve cycle and the unlock the L change's bound after it. A mode change
  // clears ACQUIRED at its swap and cancels the commit, so no PEND bit and no
  // second operation may show.
  task mode_change(bit pam4, int l, bit with_commit, string what);
    data_t  rdata;
    bit     error;
    longint serve;
    longint access_cycle;
    int     new_epoch;
    bit     swapped;
    bit     changes_mode;
    data_t  expected;
    changes_mode = pam4 != active_pam4_model;
    new_epoch = (active_epoch_model + 1) % 16;
    write_model(ADDR_L_NEXT, data_t'(int'(pam4) << L_NEXT_MODE_POSITION | l), 4'b1111, what);
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0200 | (with_commit ? 32'h0000_0100 : 0),
                4'b1111, what);
    serve = apb_done_cycle + 1;
    epoch_changes.push_back('{serve + PATTERNS + 1, new_epoch});
    do begin
      apb_read(ADDR_STATUS, rdata, error);
      access_cycle = apb_done_cycle;
      swapped = access_cycle > serve + PATTERNS;
      expected = status_model();
      expected[STATUS_BUSY] = access_cycle < serve + L_CHANGE_CYCLES;
      expected[MODE_FIELD_BIT] = active_pam4_model;
      if (swapped) begin
        expected[3:0] = 4'(new_epoch);
        expected[6:4] = 3'(l);
        expected[MODE_FIELD_BIT] = pam4;
        if (changes_mode) expected[STATUS_ACQUIRED] = 1'b0;
      end
      if (error || rdata != expected) begin
        fail($sformatf(
             "%s: STATUS %08h in cycle %0d, serve cycle %0d, expected %08h",
             what,
             rdata,
             access_cycle,
             serve,
             expected
             ));
      end
    end while (access_cycle < serve + L_CHANGE_CYCLES);
    repeat (4) read_expect(ADDR_STATUS, expected, 1'b0, {what, " after the unlock"});

    active_pam4_model = pam4;
    active_l_model = l;
    active_epoch_model = new_epoch;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    bank_model = !bank_model;
    shadow_l_model = l_t'(l);
    shadow_epoch_model = epoch_t'(new_epoch);
    if (changes_mode) acquired_model = 1'b0;
    irq_model[IRQ_L_CHANGE_DONE] = 1'b1;
    read_expect(ADDR_ACTIVE_INFO, model_read(ADDR_ACTIVE_INFO) | data_t'(pam4) << MODE_FIELD_BIT,
                1'b0, {what, " ACTIVE_INFO"});
    read_expect(ADDR_SHADOW_INFO, model_read(ADDR_SHADOW_INFO) | data_t'(pam4) << MODE_FIELD_BIT,
                1'b0, {what, " SHADOW_INFO"});
    read_expect(ADDR_IRQ_STATUS, data_t'(irq_model), 1'b0, {what, " IRQ_STATUS"});
    read_expect(ADDR_L_NEXT, data_t'(int'(pam4) << L_NEXT_MODE_POSITION | l), 1'b0, {what, " L_NEXT"
                });
    check_mode_tables(pam4, l, what);
  endtask

  // NRZ to PAM4 with a commit in the same write, a PAM4 L change, then back
  // to NRZ at the reset L. Runs with ENABLE low, so no word carries a tag.
  task check_mode_fields();
    longint serve;
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111,
                "commit before mode change");
    serve = apb_done_cycle + 1;
    poll(ADDR_STATUS, 32'h0000_0100, 32'h0000_0000, int'(COMMIT_CYCLES),
         "commit before mode change");
    epoch_changes.push_back('{serve + 1, (active_epoch_model + 1) % 16});
    active_epoch_model = (active_epoch_model + 1) % 16;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    bank_model = !bank_model;
    shadow_epoch_model = epoch_t'(active_epoch_model);
    acquired_model = 1'b1;
    irq_model[IRQ_COMMIT_DONE] = 1'b1;
    read_model(ADDR_STATUS, "commit before mode change");

    mode_change(1'b1, PAM4_L_HIGH, 1'b1, "NRZ to PAM4 with COMMIT");
    mode_change(1'b1, PAM4_L_LOW, 1'b0, "PAM4 L change");
    mode_change(1'b0, L_RESET, 1'b0, "PAM4 to NRZ");
    write_model(ADDR_IRQ_STATUS, 32'h0000_0003, 4'b1111, "W1C operation events");
    write_model(ADDR_L_NEXT, data_t'(L_RESET), 4'b1111, "L_NEXT restore");
    check_all("after mode changes");
  endtask

  // ===========================================================================
  // Burst registers
  // ===========================================================================

  // L of the profile that the burst tests store, below the reset L
  localparam int L_SHORT = (L_RESET - 2 < NRZ_L_LOW) ? NRZ_L_LOW : L_RESET - 2;

  function data_t profile_cmd_data(int op, int profile, int mode, int l);
    return data_t'(op) << PROFILE_CMD_OP_LSB | data_t'(mode) << PROFILE_CMD_MODE_LSB |
        data_t'(l) << PROFILE_CMD_L_LSB | data_t'(profile) << PROFILE_CMD_PROFILE_LSB;
  endfunction

  function int other_profile(int profile);
    return (profile + 1 + rng_below(PROFILES - 1)) % PROFILES;
  endfunction

  // Every LEVEL_WORDS value, each written over a different allowed one
  task check_level_words();
    int allowed[5] = '{4, 8, 16, 32, 64};
    for (int words = 0; words < 128; words++) begin
      data_t value;
      data_t setup_value;
      string what;
      what = $sformatf("BURST_CTRL LEVEL_WORDS %0d", words);
      value = (rng_next() & ~(data_t'(7'h7F) << BURST_CTRL_LEVEL_WORDS_LSB) & ~32'h7) |
          data_t'(words) << BURST_CTRL_LEVEL_WORDS_LSB;
      do
      setup_value = data_t'(allowed[rng_below(5)]) << BURST_CTRL_LEVEL_WORDS_LSB;
      while (setup_value == (value & BURST_CTRL_MASK));
      if (model_refuses(1'b1, ADDR_BURST_CTRL, value, 4'b1111) == level_words_allowed(words)) begin
        $fatal(1, "testbench LEVEL_WORDS rule disagrees on %s", what);
      end
      write_model(ADDR_BURST_CTRL, setup_value, 4'b1111, {what, " setup"});
      write_model(ADDR_BURST_CTRL, value, 4'b1111, what);
      read_model(ADDR_BURST_CTRL, what);
    end
    write_model(ADDR_BURST_CTRL, BURST_CTRL_RESET, 4'b1111, "BURST_CTRL restore");
  endtask

  // Writes PROFILE_CMD with an operation and reads STATUS back to back until
  // the operation has ended. PEND_PROFILE and BUSY read 1 up to the last
  // busy cycle, w + bound for an access in w, and STAGING is left out while
  // a LOAD runs. Refused commands are tried while it runs.
  task profile_op(int op, int profile, int mode, int l, string what);
    longint bound;
    longint access;
    longint written;
    data_t  rdata;
    data_t  expected;
    data_t  mask;
    bit     error;
    int     tries;
    bound = (op == int'(PROFILE_LOAD)) ? PROFILE_LOAD_CYCLES :
        (op == int'(PROFILE_SAVE)) ? PROFILE_SAVE_CYCLES : PROFILE_SET_CYCLES;
    write_model(ADDR_PROFILE_CMD, profile_cmd_data(op, profile, mode, l), 4'b1111, what);
    written = apb_done_cycle;
    pend_profile_model = 1'b1;
    tries = 0;
    do begin
      if (tries < 3 && vif.cycle + 3 <= written + bound) begin
        // nonzero OP while PEND_PROFILE
        write_model(ADDR_PROFILE_CMD, profile_cmd_data(3 - tries, profile, 0, L_RESET), 4'b1111,
                    $sformatf("%s, OP %0d while pending", what, 3 - tries));
        tries++;
      end
      apb_read(ADDR_STATUS, rdata, error);
      access = apb_done_cycle;
      pend_profile_model = access <= written + bound;
      expected = status_model();
      expected[STATUS_BUSY] = access <= written + bound;
      expected[STATUS_MODE] = active_pam4_model;
      mask = '1;
      if (op == int'(PROFILE_LOAD)) mask[STATUS_STAGING] = 1'b0;
      if (error || (rdata & mask) != (expected & mask)) begin
        fail($sformatf(
             "%s: STATUS %08h in cycle %0d, PROFILE_CMD written in %0d, expected %08h",
             what,
             rdata,
             access,
             written,
             expected
             ));
      end
    end while (access <= written + bound);
    pend_profile_model = 1'b0;
    irq_model[IRQ_PROFILE_DONE] = 1'b1;
  endtask

  task check_profile_info(int profile, string what);
    write_model(ADDR_PROFILE_CMD, profile_cmd_data(0, profile, rng_below(4), rng_below(8)), 4'b1111,
                {what, " select"});
    read_model(ADDR_PROFILE_INFO, {what, " PROFILE_INFO"});
    read_model(ADDR_PROFILE_CMD, {what, " PROFILE_CMD"});
  endtask

  // SET with every mode and L pair. A refused SET leaves the profile as it
  // was, and an accepted one gives it the pair, valid 0 and the references
  // of R(mode, L).
  task check_profile_set();
    for (int mode = 0; mode < 4; mode++) begin
      for (int l = 0; l < 8; l++) begin
        int    profile;
        string what;
        profile = rng_below(PROFILES);
        what = $sformatf("SET profile %0d mode %0d L %0d", profile, mode, l);
        if (l_next_allowed(mode, l)) begin
          profile_op(int'(PROFILE_SET), profile, mode, l, what);
          profile_model[profile].valid = 1'b0;
          profile_model[profile].mode = mode_t'(mode);
          profile_model[profile].l = l_t'(l);
          profile_model[profile].level = table_level(mode, l);
        end else begin
          write_model(ADDR_PROFILE_CMD, profile_cmd_data(int'(PROFILE_SET), profile, mode, l),
                      4'b1111, what);
          read_model(ADDR_STATUS, what);
        end
        check_profile_info(profile, what);
      end
    end
    read_model(ADDR_IRQ_STATUS, "after SET");
    write_model(ADDR_IRQ_STATUS, IRQ_MASK, 4'b1111, "W1C after SET");
    for (int p = 0; p < PROFILES; p++) begin
      profile_op(int'(PROFILE_SET), p, 0, L_RESET, "SET back");
      profile_model[p] = profile_reset();
    end
    write_model(ADDR_IRQ_STATUS, IRQ_MASK, 4'b1111, "W1C after SET back");
  endtask

  // Host commit with ENABLE low; the shadow bank's mode, L and profile tag
  // become active.
  task host_commit(string what);
    longint serve;
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, what);
    serve = apb_done_cycle + 1;
    poll(ADDR_STATUS, 32'h0000_0300, 32'h0000_0000, int'(COMMIT_CYCLES), what);
    active_epoch_model = (active_epoch_model + 1) % 16;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    epoch_changes.push_back('{serve + 1, active_epoch_model});
    active_model = shadow_model;
    active_l_model = int'(shadow_l_model);
    bank_model = !bank_model;
    shadow_epoch_model = epoch_t'(active_epoch_model);
    acquired_model = 1'b1;
    staging_model = 1'b0;
    irq_model[IRQ_COMMIT_DONE] = 1'b1;
  endtask

  // L change to the same L with ENABLE low: a commit with a new epoch that
  // discards host staging.
  task equal_l_change(string what);
    longint serve;
    write_model(ADDR_L_NEXT, data_t'(active_l_model), 4'b1111, what);
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0200, 4'b1111, what);
    serve = apb_done_cycle + 1;
    poll(ADDR_STATUS, 32'h0000_0700, 32'h0000_0000, int'(L_CHANGE_CYCLES), what);
    active_epoch_model = (active_epoch_model + 1) % 16;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    epoch_changes.push_back('{serve + PATTERNS + 1, active_epoch_model});
    shadow_model = active_model;
    bank_model = !bank_model;
    shadow_epoch_model = epoch_t'(active_epoch_model);
    if (staging_model) begin
      staging_lost_model = 1'b1;
      irq_model[IRQ_STAGING_LOST] = 1'b1;
    end
    staging_model = 1'b0;
    irq_model[IRQ_L_CHANGE_DONE] = 1'b1;
  endtask

  // SET, LOAD, SAVE and COMMIT with ENABLE low. Profile A is set to NRZ at
  // L = 3 and loaded, which stages R(NRZ, 3). The staged table is saved into
  // profile B with the references of PROFILE_LEVEL, committed, and B is
  // loaded back and committed over an altered active table.
  task check_profile_ops(output int profile_a, output int profile_b, output level_t level_b);
    int     l_short;
    data_t  level_word;
    table_t saved;
    l_short   = L_SHORT;
    profile_a = rng_below(PROFILES);
    profile_b = other_profile(profile_a);

    profile_op(int'(PROFILE_SET), profile_a, 0, l_short, "SET A");
    profile_model[profile_a].l = l_t'(l_short);
    profile_model[profile_a].level = table_level(0, l_short);
    check_profile_info(profile_a, "SET A");

    profile_op(int'(PROFILE_LOAD), profile_a, 3, 7, "LOAD A");
    for (int p = 0; p < PATTERNS; p++) shadow_model[p] = mode_reset_entry(1'b0, l_short, p);
    shadow_l_model = l_t'(l_short);
    staging_model  = 1'b1;
    check_all("LOAD A");

    level_word   = rng_next() & PROFILE_LEVEL_MASK;
    level_b.mean = rep_t'(level_word[PROFILE_LEVEL_MEAN_LSB+:REP_W]);
    level_b.dev  = dev_t'(level_word[PROFILE_LEVEL_DEV_LSB+:DEV_W]);
    write_model(ADDR_PROFILE_LEVEL, level_word, 4'b1111, "PROFILE_LEVEL for SAVE B");
    profile_op(int'(PROFILE_SAVE), profile_b, 3, 0, "SAVE B");
    profile_model[profile_b] = '{1'b1, MODE_NRZ, l_t'(l_short), level_b};
    saved = shadow_model;
    check_profile_info(profile_b, "SAVE B");
    check_profile_info(profile_a, "A after SAVE B");

    host_commit("COMMIT after LOAD A");
    burst_status_model = data_t'(profile_a) | 32'h0000_0040;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    check_all("COMMIT after LOAD A");

    // SAVE while STAGING_LOST
    write_model(ADDR_SHADOW_TABLE, 32'h0001_01FF, 4'b1111, "staging before the L change");
    equal_l_change("L change over staging");
    write_model(ADDR_PROFILE_CMD, profile_cmd_data(int'(PROFILE_SAVE), profile_b, 0, 0), 4'b1111,
                "SAVE while STAGING_LOST");
    read_model(ADDR_STATUS, "SAVE while STAGING_LOST");
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_1000, 4'b1111, "STAGING_CLEAR");
    check_all("after STAGING_LOST");

    // B back over a changed active table
    write_model(ADDR_SHADOW_TABLE + 4, 32'h0055_01AA, 4'b1111, "shadow write before COMMIT");
    host_commit("COMMIT of a written table");
    profile_op(int'(PROFILE_LOAD), profile_b, 0, 0, "LOAD B");
    shadow_model   = saved;
    shadow_l_model = l_t'(l_short);
    staging_model  = 1'b1;
    check_all("LOAD B");
    host_commit("COMMIT after LOAD B");
    burst_status_model = data_t'(profile_b) | 32'h0000_0040;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    check_all("COMMIT after LOAD B");
    write_model(ADDR_IRQ_STATUS, IRQ_MASK, 4'b1111, "W1C profile events");
  endtask

  // Announcement driven for one cycle from the current falling edge
  task announce(int profile);
    vif.burst_next_valid   = 1'b1;
    vif.burst_next_profile = profile_t'(profile);
    @(negedge vif.clk);
    vif.burst_next_valid   = 1'b0;
    vif.burst_next_profile = profile_t'(rng_next());
  endtask

  task flag_word(string what);
    longint previous;
    previous = flag_cycle;
    traffic_flag_request = 1'b1;
    for (int i = 0; i < 64 && flag_cycle == previous; i++) @(negedge vif.clk);
    if (flag_cycle == previous) fail({what, ": no flagged word accepted"});
  endtask

  // In burst mode with continuous words: a flag without announcement, then
  // an announcement of profile A (NRZ at L = 3, invalid) and its flag well
  // after the prefetch. The switch is served in the flag's arrival cycle,
  // saves the outgoing profile B with ACQUIRED as its valid bit, and leaves
  // R(NRZ, 3) active with ACQUIRED 0. A late switch to a third profile
  // follows.
  task check_burst_switch(int profile_a, int profile_b, level_t level_b);
    data_t expected;
    longint switch_cycle;
    longint announce_cycle;
    int profile_c;
    traffic_flags = 1'b0;
    traffic_gap_percent = 0;
    write_model(ADDR_BURST_CTRL, BURST_CTRL_RESET | 32'h0000_0005, 4'b1111, "burst mode on");
    write_model(ADDR_CTRL, 32'h0000_0001, 4'b1111, "enable in burst mode");
    idle_cycles(8);

    flag_word("flag without announcement");
    idle_cycles(4);
    irq_model[IRQ_BURST_LATE] = 1'b1;
    read_model(ADDR_IRQ_STATUS, "flag without announcement");
    read_model(ADDR_BURST_STATUS, "flag without announcement");

    announce(profile_a);
    idle_cycles(int'(PREFETCH_CYCLES) + 8);
    burst_status_model[BURST_STATUS_PREFETCH_LSB+:6] = 6'(profile_a);
    burst_status_model[BURST_STATUS_PREFETCH_HELD] = 1'b1;
    burst_status_model[BURST_STATUS_PREFETCH_DONE] = 1'b1;
    burst_status_model[BURST_STATUS_ANNOUNCED] = 1'b1;
    burst_status_model[BURST_STATUS_NEXT_LSB+:6] = 6'(profile_a);
    read_model(ADDR_BURST_STATUS, "prefetch complete");

    flag_word("flag of profile A");
    switch_cycle = flag_cycle + 2;
    active_epoch_model = (active_epoch_model + 1) % 16;
    epoch_changes.push_back('{switch_cycle + 1, active_epoch_model});
    idle_cycles(int'(COMMIT_CYCLES) + 4);
    for (int p = 0; p < PATTERNS; p++) active_model[p] = mode_reset_entry(1'b0, L_SHORT, p);
    shadow_model = active_model;
    active_l_model = L_SHORT;
    shadow_l_model = l_t'(L_SHORT);
    bank_model = !bank_model;
    shadow_epoch_model = epoch_t'(active_epoch_model);
    profile_model[profile_b] = '{1'b1, MODE_NRZ, l_t'(L_SHORT), level_b};
    acquired_model = 1'b0;

    // PREFETCH, its flags and NEXT are not given after the switch
    burst_status_model = data_t'(profile_a) | 32'h0000_0040;
    burst_status_mask = 32'h0003_007F;
    read_model(ADDR_BURST_STATUS, "after the switch");
    read_model(ADDR_STATUS, "after the switch");
    read_model(ADDR_IRQ_STATUS, "after the switch");
    check_profile_info(profile_b, "saved B");
    check_profile_info(profile_a, "A after the switch");

    // Late switch to profile C, still in its reset state: PEND_SWITCH while
    // its prefetch runs, and A saved with ACQUIRED 0 as its valid bit
    profile_c = other_profile(profile_a);
    if (profile_c == profile_b) profile_c = other_profile(profile_b);
    announce_cycle = vif.cycle;
    announce(profile_c);
    idle_cycles(2);
    flag_word("late flag of C");
    idle_cycles(4);
    read_masked(ADDR_STATUS, 32'h0010_0000, 32'h0010_0000, "PEND_SWITCH of a late switch");
    active_epoch_model = (active_epoch_model + 1) % 16;
    epoch_changes.push_back('{announce_cycle + 2 + PREFETCH_CYCLES + 1, active_epoch_model});
    idle_cycles(int'(PREFETCH_CYCLES + COMMIT_CYCLES) + 4);
    for (int p = 0; p < PATTERNS; p++) active_model[p] = reset_entry(p);
    shadow_model = active_model;
    active_l_model = L_RESET;
    shadow_l_model = l_t'(L_RESET);
    bank_model = !bank_model;
    shadow_epoch_model = epoch_t'(active_epoch_model);
    profile_model[profile_a] = '{1'b0, MODE_NRZ, l_t'(L_SHORT), table_level(0, L_SHORT)};
    burst_status_model = data_t'(profile_c) | 32'h0000_0040;
    read_model(ADDR_BURST_STATUS, "after the late switch");
    read_model(ADDR_STATUS, "after the late switch");
    read_model(ADDR_IRQ_STATUS, "after the late switch");
    check_profile_info(profile_a, "A saved at the late switch");

    write_model(ADDR_CTRL, 32'h0000_0000, 4'b1111, "disable in burst mode");
    wait_drained("burst switch");
    write_model(ADDR_CTRL, 32'h0000_0800, 4'b1111, "SNAPSHOT after bursts");
    reg_model[ADDR_MON_CLIPPED] = data_t'(clip_total);
    reg_model[ADDR_MON_SQUELCHED] = data_t'(squelch_total);
    reg_model[ADDR_MON_BURSTS] = 32'd3;
    reg_model[ADDR_MON_LATE_BURSTS] = 32'd2;
    clip_total = 0;
    squelch_total = 0;
    check_all("after bursts");

    write_model(ADDR_BURST_CTRL, BURST_CTRL_RESET, 4'b1111, "burst mode off");
    burst_status_mask = 32'h0003_C07F;
    check_all("burst mode off");
    write_model(ADDR_CTRL, 32'h0000_0800, 4'b1111, "second SNAPSHOT after bursts");
    reg_model[ADDR_MON_CLIPPED] = '0;
    reg_model[ADDR_MON_SQUELCHED] = '0;
    reg_model[ADDR_MON_BURSTS] = '0;
    reg_model[ADDR_MON_LATE_BURSTS] = '0;
    write_model(ADDR_IRQ_STATUS, IRQ_MASK, 4'b1111, "W1C burst events");
    check_all("after burst events");
  endtask

  task check_burst_registers();
    int     profile_a;
    int     profile_b;
    level_t level_b;
    check_level_words();
    repeat (16) begin
      data_t value;
      value = profile_cmd_data(0, rng_below(PROFILES), rng_below(4), rng_below(8)) |
          (rng_next() & ~PROFILE_CMD_MASK & ~PROFILE_CMD_OP_MASK);
      write_model(ADDR_PROFILE_CMD, value, 4'b1111, "PROFILE_CMD fields");
      read_model(ADDR_PROFILE_CMD, "PROFILE_CMD fields");
      read_model(ADDR_PROFILE_INFO, "PROFILE_INFO of a reset profile");
    end
    check_profile_set();
    check_profile_ops(profile_a, profile_b, level_b);
    check_burst_switch(profile_a, profile_b, level_b);
  endtask

  // The first access after reset goes to a burst register.
  task check_burst_first_access();
    int profile;
    traffic_on = 1'b0;
    reset_block(2, 1'b0);
    write_model(ADDR_BURST_CTRL, 32'h0000_0406, 4'b1111, "BURST_CTRL first after reset");
    read_model(ADDR_BURST_CTRL, "BURST_CTRL first after reset");
    reset_block(1, 1'b0);
    profile = rng_below(PROFILES);
    profile_op(int'(PROFILE_SET), profile, 1, PAM4_L_LOW, "SET first after reset");
    profile_model[profile] = '{1'b0, MODE_PAM4, l_t'(PAM4_L_LOW), table_level(1, PAM4_L_LOW)};
    check_profile_info(profile, "SET first after reset");
    reset_block(1, 1'b0);
    read_model(ADDR_PROFILE_INFO, "PROFILE_INFO first after reset");
    check_all("after the burst resets");
  endtask

  // ===========================================================================
  // Port events and interrupts
  // ===========================================================================

  task set_defaults();
    write_model(ADDR_IN_CTRL, 32'd0, 4'b1111, "defaults");
    write_model(ADDR_IN_OFFSET, 32'd0, 4'b1111, "defaults");
    write_model(ADDR_IN_CLIP, 32'd63, 4'b1111, "defaults");
    write_model(ADDR_STUCK_WORDS, 32'd8, 4'b1111, "defaults");
    write_model(ADDR_LOS_HOLDOFF, 32'd16, 4'b1111, "defaults");
    write_model(ADDR_IRQ_ENABLE, 32'd0, 4'b1111, "defaults");
    write_model(ADDR_BURST_CTRL, BURST_CTRL_RESET, 4'b1111, "defaults");
  endtask

  task check_port_events();
    set_defaults();
    traffic_flags = 1'b1;
    write_model(ADDR_IN_CLIP, 32'd40, 4'b1111, "clip level");
    write_model(ADDR_IN_OFFSET, 32'h0000_0075, 4'b1111, "offset");
    write_model(ADDR_IRQ_ENABLE, 32'h0000_0010, 4'b1111, "LOS enable");
    traffic_gap_percent = 0;
    traffic_los = 1'b0;
    write_model(ADDR_CTRL, 32'h0000_0001, 4'b1111, "enable");
    idle_cycles(12);

    // LOS event, with its enable set
    traffic_los = 1'b1;
    poll(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0000_0010, 16, "LOS event");
    poll(ADDR_STATUS, 32'h0001_0000, 32'h0001_0000, 4, "STATUS.LOS");
    irq_model[IRQ_LOS] = 1'b1;
    los_model = 1'b1;
    expect_irq(1'b1, "LOS event enabled");
    write_model(ADDR_IRQ_STATUS, 32'hFFFF_FFEF, 4'b1111, "W1C other bits");
    read_model(ADDR_IRQ_STATUS, "W1C other bits");
    write_model(ADDR_IRQ_STATUS, 32'h0000_0000, 4'b1111, "W1C zero");
    read_model(ADDR_IRQ_STATUS, "W1C zero");
    traffic_los = 1'b0;
    poll(ADDR_STATUS, 32'h0001_0000, 32'h0000_0000, 8, "STATUS.LOS clears");
    los_model = 1'b0;
    write_model(ADDR_IRQ_STATUS, 32'h0000_0010, 4'b1111, "W1C LOS");
    expect_irq(1'b0, "LOS cleared");
    read_model(ADDR_IRQ_STATUS, "W1C LOS");

    // LOS event, enable set afterwards
    write_model(ADDR_IRQ_ENABLE, 32'h0000_0000, 4'b1111, "LOS disable");
    idle_cycles(4);
    traffic_los = 1'b1;
    idle_cycles(3);
    traffic_los = 1'b0;
    poll(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0000_0010, 16, "second LOS event");
    irq_model[IRQ_LOS] = 1'b1;
    expect_irq(1'b0, "LOS event masked");
    write_model(ADDR_IRQ_ENABLE, IRQ_MASK, 4'b1111, "all enables");
    expect_irq(1'b1, "enable follows");
    write_model(ADDR_IRQ_ENABLE, IRQ_MASK & ~32'h0000_0010, 4'b1111, "LOS enable off");
    expect_irq(1'b0, "enable off follows");
    write_model(ADDR_IRQ_STATUS, IRQ_MASK, 4'b1111, "W1C all");
    read_model(ADDR_IRQ_STATUS, "W1C all");

    // Stuck ADC
    traffic_railed = 1'b1;
    poll(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0000_0020, 24, "STUCK event");
    poll(ADDR_STATUS, 32'h0002_0000, 32'h0002_0000, 4, "STATUS.STUCK");
    irq_model[IRQ_STUCK] = 1'b1;
    expect_irq(1'b1, "STUCK event");
    traffic_railed = 1'b0;
    poll(ADDR_STATUS, 32'h0002_0000, 32'h0000_0000, 8, "STATUS.STUCK clears");
    write_model(ADDR_IRQ_STATUS, 32'h0000_0020, 4'b1111, "W1C STUCK");
    expect_irq(1'b0, "STUCK cleared");

    // Counters after a flush and drain
    traffic_gap_percent = 25;
    idle_cycles(200);
    write_model(ADDR_CTRL, 32'h0000_0000, 4'b1111, "disable");
    wait_drained("disable");
    if (accept_total == 0 || squelch_total == 0) fail("no squelched word reached the output");
    write_model(ADDR_CTRL, 32'h0000_0800, 4'b1111, "SNAPSHOT");
    reg_model[ADDR_MON_CLIPPED] = data_t'(clip_total);
    reg_model[ADDR_MON_SQUELCHED] = data_t'(squelch_total);
    clip_total = 0;
    squelch_total = 0;
    check_all("after snapshot");
    write_model(ADDR_CTRL, 32'h0000_0800, 4'b1111, "second SNAPSHOT");
    reg_model[ADDR_MON_CLIPPED]   = '0;
    reg_model[ADDR_MON_SQUELCHED] = '0;
    check_all("after second snapshot");
  endtask

  // ===========================================================================
  // Reset in traffic
  // ===========================================================================

  task check_reset_in_traffic();
    write_model(ADDR_IRQ_ENABLE, 32'h0000_0155, 4'b1111, "before reset");
    write_model(ADDR_L_NEXT, 32'd3, 4'b1111, "before reset");
    write_model(ADDR_SHADOW_TABLE + 12'h014, 32'h0055_01AA, 4'b1111, "before reset");
    traffic_gap_percent = 10;
    write_model(ADDR_CTRL, 32'h0000_0003, 4'b1111, "enable before reset");
    idle_cycles(60 + rng_below(20));
    reset_block(1, 1'b0);
    check_all("reset in traffic");
    idle_cycles(int'(2 * LATENCY_LIMIT));
    traffic_on = 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task run();
    model_reset();
    traffic_on = 1'b1;
    traffic_flags = 1'b0;
    traffic_gap_percent = 20;
    reset_block(6, 1'b1);
    check_all("reset");
    check_version("reset");
    check_read_only();
    check_version("after read-only writes");
    check_unmapped();
    check_strobes();
    check_ranges();
    check_l_next_pairs();
    check_mode_fields();
    check_burst_registers();
    check_random_rw(12);
    check_ctrl();
    check_all("after CTRL writes");
    check_port_events();
    check_reset_in_traffic();
    check_burst_first_access();
    finish(monitor_words, latency_min, latency_max, $sformatf(
           " accepted=%0d accesses=%0d", accept_total, apb_accesses));
  endtask

endclass
