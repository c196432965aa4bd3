// =============================================================================
// tb_base.svh : bus driver, register model, traffic and word monitor
// =============================================================================

class tb_base;

  virtual tb_if vif;
  string        name;
  int           errors     = 0;

  // Outputs are undefined until a clock edge has sampled reset, because
  // every flop starts random.
  bit           reset_seen = 1'b0;

  function new(virtual tb_if bus, string test_name);
    vif  = bus;
    name = test_name;
  endfunction

  virtual task run();
    $fatal(1, "test %s has no body", name);
  endtask

  // ===========================================================================
  // Reporting
  // ===========================================================================

  function void fail(string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", vif.cycle, message);
    if (errors == ERROR_PRINT_LIMIT) $display("ERROR further errors are counted only");
  endfunction

  function void finish(longint words, longint low, longint high, string extra);
    string range;
    range = (words > 0) ? $sformatf("%0d..%0d", low, high) : "none";
    if (errors > 0) $fatal(1, "FAIL %s errors=%0d cycles=%0d", name, errors, vif.cycle);
    $display("PASS %s words=%0d latency=%s cycles=%0d%s", name, words, range, vif.cycle, extra);
  endfunction

  task idle_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // ===========================================================================
  // Host register model
  // ===========================================================================

  reg_spec_t     specs              [       $];
  data_t         reg_model          [  addr_t];

  // Tables and status
  table_t        active_model;
  table_t        shadow_model;
  int            active_epoch_model;
  int            active_l_model;
  epoch_t        shadow_epoch_model;
  l_t            shadow_l_model;
  bit            bank_model;
  bit            staging_model;
  bit            staging_lost_model;
  bit            acquired_model;
  bit            los_model;
  bit            stuck_model;
  irq_t          irq_model;

  // Profile metadata and the burst status
  profile_meta_t profile_model      [PROFILES];
  data_t         burst_status_model;
  bit            pend_profile_model;

  function void model_reset();
    reg_specs(specs);
    reg_model.delete();
    foreach (specs[i]) reg_model[specs[i].addr] = specs[i].reset;
    for (int p = 0; p < PATTERNS; p++) begin
      active_model[p] = reset_entry(p);
      shadow_model[p] = reset_entry(p);
    end
    active_epoch_model = 0;
    active_l_model = L_RESET;
    shadow_epoch_model = '0;
    shadow_l_model = l_t'(L_RESET);
    bank_model = 1'b0;
    staging_model = 1'b0;
    staging_lost_model = 1'b0;
    acquired_model = 1'b0;
    los_model = 1'b0;
    stuck_model = 1'b0;
    irq_model = '0;
    for (int p = 0; p < PROFILES; p++) profile_model[p] = profile_reset();
    burst_status_model = '0;
    burst_status_mask  = '1;
    pend_profile_model = 1'b0;
  endfunction

  // References of the reset tables, from the table of Section 15.1
  function level_t table_level(int mode, int l);
    level_t level;
    level.mean = '0;
    if (mode != 0) level.dev = dev_t'(LEVEL_DEV_PAM4);
    else if (l == 2) level.dev = dev_t'(LEVEL_DEV_NRZ_2);
    else level.dev = dev_t'(LEVEL_DEV_NRZ);
    return level;
  endfunction

  function profile_meta_t profile_reset();
    profile_meta_t meta;
    meta.valid = 1'b0;
    meta.mode  = MODE_NRZ;
    meta.l     = l_t'(L_RESET);
    meta.level = table_level(0, L_RESET);
    return meta;
  endfunction

  function data_t profile_info(profile_meta_t meta);
    data_t value;
    value = '0;
    value[PROFILE_INFO_VALID] = meta.valid;
    value[PROFILE_INFO_MODE] = meta.mode == MODE_PAM4;
    value[PROFILE_INFO_L_LSB+:3] = meta.l;
    value[PROFILE_INFO_MEAN_LSB+:REP_W] = meta.level.mean;
    value[PROFILE_INFO_DEV_LSB+:DEV_W] = meta.level.dev;
    return value;
  endfunction

  function data_t status_model();
    data_t value;
    value = '0;
    value[3:0] = 4'(active_epoch_model);
    value[6:4] = 3'(active_l_model);
    value[STATUS_STAGING] = staging_model;
    value[STATUS_STAGING_LOST] = staging_lost_model;
    value[STATUS_ACQUIRED] = acquired_model;
    value[STATUS_LOS] = los_model;
    value[STATUS_STUCK] = stuck_model;
    value[STATUS_PEND_PROFILE] = pend_profile_model;
    return value;
  endfunction

  function int spec_index(addr_t addr);
    foreach (specs[i]) if (specs[i].addr == addr) return i;
    return -1;
  endfunction

  // Read value with the sequencer idle.
  function data_t model_read(addr_t addr);
    if (!is_mapped(addr)) return '0;
    if (is_table(addr)) begin
      return table_word(addr[8] ? shadow_model[addr[7:2]] : active_model[addr[7:2]]);
    end
    case (addr)
      ADDR_STATUS: return status_model();
      ADDR_IRQ_STATUS: return data_t'(irq_model);
      ADDR_BURST_STATUS: return burst_status_model;
      ADDR_PROFILE_INFO:
      return profile_info(
          profile_model[reg_model[ADDR_PROFILE_CMD][PROFILE_CMD_PROFILE_LSB+:PROFILE_W]]
      );
      ADDR_ACTIVE_INFO:
      return {23'd0, bank_model, 1'b0, 3'(active_l_model), 4'(active_epoch_model)};
      ADDR_SHADOW_INFO: return {23'd0, !bank_model, 1'b0, shadow_l_model, shadow_epoch_model};
      default: return reg_model[addr];
    endcase
  endfunction

  // PSLVERR under the access rules of Section 11.1
  function bit model_refuses(bit write, addr_t addr, data_t data, logic [3:0] strb);
    if (!is_mapped(addr)) return 1;
    if (!write) return 0;
    if (strb != 4'b1111) return 1;
    if (is_table(addr)) return !addr[8] || staging_lost_model;
    if (specs[spec_index(addr)].access == ACCESS_RO) return 1;
    if (addr == ADDR_CTRL && data[CTRL_COMMIT] && staging_lost_model) return 1;
    if (addr == ADDR_PROFILE_CMD) return profile_cmd_refused(data);
    return !write_in_range(addr, data);
  endfunction

  // A nonzero OP is refused while PEND_PROFILE, a SET with a pair that
  // L_NEXT refuses, and a SAVE while STAGING_LOST.
  function bit profile_cmd_refused(data_t data);
    int op;
    op = int'(data[PROFILE_CMD_OP_LSB+:2]);
    if (op == 0) return 0;
    if (pend_profile_model) return 1;
    if (op == int'(PROFILE_SET)) begin
      return !l_next_allowed(int'(data[PROFILE_CMD_MODE_LSB+:2]), int'(data[PROFILE_CMD_L_LSB+:3]));
    end
    if (op == int'(PROFILE_SAVE)) return staging_lost_model;
    return 0;
  endfunction

  // Effect of an accepted write. CTRL requests other than STAGING_CLEAR are
  // modelled by the test that issues them.
  function void model_write(addr_t addr, data_t data);
    reg_spec_t spec;
    if (is_table(addr)) begin
      shadow_model[addr[7:2]] = table_entry(data);
      staging_model = 1'b1;
      return;
    end
    spec = specs[spec_index(addr)];
    case (spec.access)
      ACCESS_RW: reg_model[addr] = data & spec.mask;
      ACCESS_W1C: irq_model &= ~irq_t'(data);
      ACCESS_PROFILE_CMD: reg_model[addr] = data & spec.mask;
      ACCESS_CTRL: begin
        if (reg_model[addr][CTRL_ENABLE] && !data[CTRL_ENABLE]) disables.push_back(apb_done_cycle);
        reg_model[addr] = data & spec.mask;
        if (data[CTRL_STAGING_CLEAR]) staging_lost_model = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================

  longint apb_done_cycle;
  longint apb_accesses = 0;

  // Called at a falling edge, with the setup phase in the current cycle.
  // Returns at the falling edge after completion with the bus idle, so a
  // following call makes the transfers back to back.
  task apb_access(bit write, addr_t addr, data_t wdata, logic [3:0] strb, output data_t rdata,
                  output bit error, output int waits);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : data_t'(rng_next());
    vif.pstrb = write ? strb : 4'b0000;
    vif.pprot = 3'(rng_next());
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      waits++;
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    apb_done_cycle = vif.cycle;
    apb_accesses++;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endtask

  task apb_read(addr_t addr, output data_t rdata, output bit error);
    int waits;
    apb_access(1'b0, addr, '0, 4'b0000, rdata, error, waits);
    if (waits != 0) fail($sformatf("read of %03h waited %0d cycles", addr, waits));
  endtask

  task read_expect(addr_t addr, data_t expected, bit expected_error, string what);
    data_t rdata;
    bit    error;
    apb_read(addr, rdata, error);
    if (error != expected_error || rdata != expected) begin
      fail($sformatf(
           "%s: read %03h gave %08h pslverr %0d, expected %08h pslverr %0d",
           what,
           addr,
           rdata,
           error,
           expected,
           expected_error
           ));
    end
  endtask

  // The NEXT field of BURST_STATUS is left out once no announcement holds.
  data_t burst_status_mask = '1;

  task read_masked(addr_t addr, data_t mask, data_t expected, string what);
    data_t rdata;
    bit    error;
    apb_read(addr, rdata, error);
    if (error || (rdata & mask) != (expected & mask)) begin
      fail($sformatf(
           "%s: read %03h gave %08h pslverr %0d, expected %08h under mask %08h",
           what,
           addr,
           rdata,
           error,
           expected,
           mask
           ));
    end
  endtask

  task read_model(addr_t addr, string what);
    if (addr == ADDR_BURST_STATUS) read_masked(addr, burst_status_mask, model_read(addr), what);
    else read_expect(addr, model_read(addr), !is_mapped(addr), what);
  endtask

  // Checks PSLVERR against the model, then updates the model.
  task write_model(addr_t addr, data_t data, logic [3:0] strb, string what);
    data_t rdata;
    bit    error;
    bit    expected_error;
    int    waits;
    expected_error = model_refuses(1'b1, addr, data, strb);
    apb_access(1'b1, addr, data, strb, rdata, error, waits);
    if (waits != 0) fail($sformatf("%s: write %03h waited %0d cycles", what, addr, waits));
    if (error != expected_error) begin
      fail($sformatf(
           "%s: write %03h data %08h strb %04b gave pslverr %0d, expected %0d",
           what,
           addr,
           data,
           strb,
           error,
           expected_error
           ));
    end
    if (!expected_error) model_write(addr, data);
  endtask

  task check_all(string what);
    foreach (specs[i]) read_model(specs[i].addr, $sformatf("%s %s", what, specs[i].name));
    for (int p = 0; p < PATTERNS; p++) begin
      read_model(ADDR_ACTIVE_TABLE + addr_t'(4 * p), $sformatf("%s ACTIVE_TABLE[%0d]", what, p));
    end
    for (int p = 0; p < PATTERNS; p++) begin
      read_model(ADDR_SHADOW_TABLE + addr_t'(4 * p), $sformatf("%s SHADOW_TABLE[%0d]", what, p));
    end
  endtask

  // Polls until the masked bits of a register read as expected.
  task poll(addr_t addr, data_t mask, data_t expected, int reads, string what);
    data_t rdata;
    bit    error;
    for (int i = 0; i < reads; i++) begin
      apb_read(addr, rdata, error);
      if (!error && (rdata & mask) == expected) return;
    end
    fail($sformatf(
         "%s: %03h read %08h after %0d reads, expected %08h under mask %08h",
         what,
         addr,
         rdata,
         reads,
         expected,
         mask
         ));
  endtask

  // Samples o_irq at the end of the current cycle.
  task expect_irq(bit expected, string what);
    @(posedge vif.clk);
    if (vif.irq !== expected)
      fail($sformatf("%s: o_irq %0b, expected %0b", what, vif.irq, expected));
    @(negedge vif.clk);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Holds reset for the given cycles, optionally with an APB access that must
  // not complete, and returns at the start of the first cycle in which an APB
  // setup may begin.
  task reset_block(int cycles, bit with_access);
    vif.rst_n = 1'b0;
    if (with_access) begin
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = ADDR_ID;
      vif.pstrb = 4'b0000;
    end
    for (int i = 0; i < cycles; i++) begin
      @(negedge vif.clk);
      if (i == 0) begin
        model_reset();
        clip_total = 0;
        squelch_total = 0;
      end
      if (with_access) begin
        vif.psel = (i + 1 < cycles - 1);
        vif.penable = (i + 1 < cycles - 1);
      end
    end
    vif.rst_n = 1'b1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    @(negedge vif.clk);
  endtask

  // ===========================================================================
  // ADC traffic
  // ===========================================================================

  bit traffic_on = 1'b0;
  bit traffic_los = 1'b0;
  bit traffic_railed = 1'b0;
  bit traffic_flags = 1'b1;
  bit traffic_flag_request = 1'b0;
  longint flag_cycle = -1;
  int traffic_gap_percent = 0;
  int traffic_gap_left = 0;

  function int pick_gap();
    int gaps[7] = '{1, 2, 5, int'(HOLD_LIMIT) - 1, int'(HOLD_LIMIT), int'(HOLD_LIMIT) + 1, 40};
    return gaps[rng_below(7)];
  endfunction

  // Called at every falling edge. Data and LOS carry random values while
  // i_adc_valid is low, as they must be ignored then.
  virtual function void traffic_step();
    if (traffic_on && traffic_gap_left == 0) begin
      vif.adc_valid = 1'b1;
      vif.adc_data = traffic_railed ? '0 : rng_adc_data();
      vif.adc_los = traffic_los;
      vif.adc_burst = traffic_flag_request || (traffic_flags && rng_below(8) == 0);
      traffic_flag_request = 1'b0;
      if (rng_below(100) < traffic_gap_percent) traffic_gap_left = pick_gap();
    end else begin
      vif.adc_valid = 1'b0;
      vif.adc_data  = rng_adc_data();
      vif.adc_los   = rng_below(2) == 0;
      vif.adc_burst = rng_below(2) == 0;
      if (traffic_gap_left > 0) traffic_gap_left--;
    end
  endfunction

  // ===========================================================================
  // Word monitor
  // ===========================================================================

  typedef struct {
    longint cycle;
    bit     los;
    bit     burst;
  } accepted_t;

  typedef struct {
    longint from;
    int           epoch;
  } epoch_change_t;

  bit            expect_all_squelched     = 1'b1;
  accepted_t     accepted            [$];
  longint        disables            [$];
  epoch_change_t epoch_changes       [$];

  // Totals since reset
  longint        monitor_words            = 0;
  longint        latency_min              = 0;
  longint        latency_max              = 0;
  longint        clip_total               = 0;
  longint        squelch_total            = 0;
  longint        accept_total             = 0;

  // Release rules of Section 5.1, as a latency from acceptance to output
  function longint expected_latency(accepted_t word, bit has_next, accepted_t next);
    longint flush;
    flush = -1;
    foreach (disables[i]) begin
      if (disables[i] >= word.cycle) begin
        flush = disables[i];
        break;
      end
    end
    if (has_next && next.cycle <= word.cycle + 1 + HOLD_LIMIT &&
        (flush < 0 || next.cycle <= flush)) begin
      return next.cycle + LATENCY_CONTINUOUS - 1 - word.cycle;
    end
    if (flush >= 0 && flush < word.cycle + HOLD_LIMIT)
      return flush + LATENCY_CONTINUOUS - word.cycle;
    return HOLD_LIMIT + LATENCY_CONTINUOUS;
  endfunction

  // Active epoch in a cycle. A word carries the epoch of the cycle before its
  // release, which is LATENCY_CONTINUOUS - 3 cycles before its output.
  function int epoch_at(longint when);
    int epoch;
    epoch = 0;
    foreach (epoch_changes[i]) if (epoch_changes[i].from <= when) epoch = epoch_changes[i].epoch;
    return epoch;
  endfunction

  function void monitor_output();
    accepted_t word;
    accepted_t next;
    longint    latency;
    longint    expected;
    if (accepted.size() == 0) begin
      fail("output word with no accepted word left");
      return;
    end
    word = accepted.pop_front();
    next = (accepted.size() > 0) ? accepted[0] : '{0, 1'b0, 1'b0};
    latency = vif.cycle - word.cycle;
    expected = expected_latency(word, accepted.size() > 0, next);
    if (latency != expected) begin
      fail($sformatf(
           "word accepted in cycle %0d left after %0d cycles, expected %0d",
           word.cycle,
           latency,
           expected
           ));
    end
    if (latency > LATENCY_LIMIT) fail($sformatf("latency %0d above the limit", latency));
    if (vif.dec_burst != word.burst) begin
      fail($sformatf(
           "word accepted in cycle %0d has o_dec_burst %0b, expected %0b",
           word.cycle,
           vif.dec_burst,
           word.burst
           ));
    end
    if (expect_all_squelched && !vif.dec_squelch) fail("unsquelched word before any commit");
    if (int'(vif.dec_epoch) != epoch_at(vif.cycle - (LATENCY_CONTINUOUS - 3))) begin
      fail($sformatf(
           "word accepted in cycle %0d has epoch %0d, expected %0d",
           word.cycle,
           vif.dec_epoch,
           epoch_at(
               vif.cycle - (LATENCY_CONTINUOUS - 3)
           )
           ));
    end
    if (monitor_words == 0 || latency < latency_min) latency_min = latency;
    if (monitor_words == 0 || latency > latency_max) latency_max = latency;
    monitor_words++;
    if (vif.dec_squelch) squelch_total++;
  endfunction

  // Called at every rising edge.
  virtual function void monitor_step();
    if (reset_seen && vif.dec_valid) monitor_output();
    if (vif.rst_n && vif.adc_valid && reg_model[ADDR_CTRL][CTRL_ENABLE]) begin
      accepted.push_back('{vif.cycle, vif.adc_los, vif.adc_burst});
      if (vif.adc_burst) flag_cycle = vif.cycle;
      accept_total++;
      clip_total += longint'(clip_count(
          vif.adc_data,
          reg_model[ADDR_IN_CTRL][0],
          reg_model[ADDR_IN_OFFSET][6:0],
          reg_model[ADDR_IN_CLIP][5:0]
      ));
    end
    if (!vif.rst_n) begin
      reset_seen = 1'b1;
      accepted.delete();
      disables.delete();
      epoch_changes = '{'{vif.cycle + 1, 0}};
    end
  endfunction

  task wait_drained(string what);
    longint count;
    count = 0;
    while (accepted.size() > 0 && count < 2 * LATENCY_LIMIT) begin
      @(negedge vif.clk);
      count++;
    end
    if (accepted.size() > 0) begin
      fail($sformatf("%s: %0d accepted words never left", what, accepted.size()));
    end
    idle_cycles(int'(LATENCY_LIMIT));
  endtask

endclass
