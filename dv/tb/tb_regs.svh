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
        12'h084,
        12'h088,
        12'h08C,
        12'h098,
        12'h09C,
        12'h0A8,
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
        '{ADDR_MON_CTRL, 32'd65535, 0}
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
  // Port events and interrupts
  // ===========================================================================

  task set_defaults();
    write_model(ADDR_IN_CTRL, 32'd0, 4'b1111, "defaults");
    write_model(ADDR_IN_OFFSET, 32'd0, 4'b1111, "defaults");
    write_model(ADDR_IN_CLIP, 32'd63, 4'b1111, "defaults");
    write_model(ADDR_STUCK_WORDS, 32'd8, 4'b1111, "defaults");
    write_model(ADDR_LOS_HOLDOFF, 32'd16, 4'b1111, "defaults");
    write_model(ADDR_IRQ_ENABLE, 32'd0, 4'b1111, "defaults");
  endtask

  task check_port_events();
    set_defaults();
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
    write_model(ADDR_IRQ_ENABLE, 32'h0000_01FF, 4'b1111, "all enables");
    expect_irq(1'b1, "enable follows");
    write_model(ADDR_IRQ_ENABLE, 32'h0000_01EF, 4'b1111, "LOS enable off");
    expect_irq(1'b0, "enable off follows");
    write_model(ADDR_IRQ_STATUS, 32'h0000_01FF, 4'b1111, "W1C all");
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
    check_random_rw(12);
    check_ctrl();
    check_all("after CTRL writes");
    check_port_events();
    check_reset_in_traffic();
    finish(monitor_words, latency_min, latency_max, $sformatf(
           " accepted=%0d accesses=%0d", accept_total, apb_accesses));
  endtask

endclass
