// =============================================================================
// tb_ops.svh : commit, L change, staging and trainer timeout tests
// =============================================================================

class tb_ops extends tb_regs;

  function new(virtual tb_if bus);
    super.new(bus, "ops");
  endfunction

  // ===========================================================================
  // Sequencer operation checks
  // ===========================================================================

  localparam longint SWAP_COMMIT = 0;
  localparam longint SWAP_L_CHANGE = 64;

  // Reads STATUS back to back from the cycle after the serve cycle until BUSY
  // has read 0 once, and checks BUSY, EPOCH and L against the cycle of each
  // read. The shadow unlocks bound cycles after the serve cycle.
  task watch_operation(input longint serve, input longint bound, input longint swap_offset,
                       input int new_l, input string what);
    data_t  rdata;
    bit     error;
    longint access_cycle;
    int     old_epoch;
    int     new_epoch;
    int     expected_epoch;
    int     expected_l;
    bit     expected_busy;
    old_epoch = active_epoch_model;
    new_epoch = (old_epoch + 1) % 16;
    epoch_changes.push_back('{serve + swap_offset + 1, new_epoch});
    do begin
      apb_read(ADDR_STATUS, rdata, error);
      access_cycle = apb_done_cycle;
      expected_busy = access_cycle < serve + bound;
      expected_epoch = (access_cycle > serve + swap_offset) ? new_epoch : old_epoch;
      expected_l = (access_cycle > serve + swap_offset) ? new_l : active_l_model;
      if (error || rdata[STATUS_BUSY] != expected_busy || int'(rdata[3:0]) != expected_epoch ||
          int'(rdata[6:4]) != expected_l || rdata[12:9] != 4'b0000) begin
        fail($sformatf(
             "%s: STATUS %08h in cycle %0d, serve cycle %0d, expected busy %0d epoch %0d L %0d",
             what,
             rdata,
             access_cycle,
             serve,
             expected_busy,
             expected_epoch,
             expected_l
             ));
      end
    end while (access_cycle < serve + bound);
  endtask

  // Model of a served operation after its unlock: swap, then copy.
  function void model_swap(table_t next_active, int next_l, bit from_host);
    active_model = next_active;
    active_l_model = next_l;
    active_epoch_model = (active_epoch_model + 1) % 16;
    burst_status_model[BURST_STATUS_REFINED] = 1'b1;
    bank_model = !bank_model;
    shadow_model = active_model;
    shadow_l_model = l_t'(active_l_model);
    shadow_epoch_model = epoch_t'(active_epoch_model);
    if (from_host) acquired_model = 1'b1;
  endfunction

  task host_commit(input string what);
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, what);
    watch_operation(apb_done_cycle + 1, COMMIT_CYCLES, SWAP_COMMIT, active_l_model, what);
    model_swap(shadow_model, active_l_model, 1'b1);
    staging_model = 1'b0;
    irq_model[IRQ_COMMIT_DONE] = 1'b1;
  endtask

  task l_change(input int l_new, input string what);
    table_t next_active;
    write_model(ADDR_L_NEXT, data_t'(l_new), 4'b1111, what);
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0200, 4'b1111, what);
    watch_operation(apb_done_cycle + 1, L_CHANGE_CYCLES, SWAP_L_CHANGE, l_new, what);
    l_change_table(active_model, active_l_model, l_new, next_active);
    model_swap(next_active, l_new, 1'b0);
    if (staging_model) begin
      staging_model = 1'b0;
      staging_lost_model = 1'b1;
      irq_model[IRQ_STAGING_LOST] = 1'b1;
    end
    irq_model[IRQ_L_CHANGE_DONE] = 1'b1;
  endtask

  task stage_table(input int count, input string what);
    repeat (count) begin
      write_model(random_table_addr(1'b1), rng_next(), 4'b1111, what);
    end
  endtask

  // ===========================================================================
  // Commit details
  // ===========================================================================

  // A shadow write issued right behind a commit waits for the unlock and then
  // lands on top of the copy.
  task check_waiting_write();
    longint serve;
    addr_t  addr;
    data_t  data;
    data_t  rdata;
    bit     error;
    int     waits;
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, "commit before write");
    serve = apb_done_cycle + 1;
    addr  = random_table_addr(1'b1);
    data  = rng_next();
    epoch_changes.push_back('{serve + 1, (active_epoch_model + 1) % 16});
    apb_access(1'b1, addr, data, 4'b1111, rdata, error, waits);
    if (error || waits == 0 || apb_done_cycle != serve + COMMIT_CYCLES) begin
      fail($sformatf(
           "shadow write behind a commit completed in cycle %0d after %0d waits with pslverr %0d, expected cycle %0d",
           apb_done_cycle,
           waits,
           error,
           serve + COMMIT_CYCLES
           ));
    end
    model_swap(shadow_model, active_l_model, 1'b1);
    irq_model[IRQ_COMMIT_DONE] = 1'b1;
    model_write(addr, data);
    check_all("after waiting write");
  endtask

  // Two further requests while busy: the first stays pending, the second merges.
  task check_pending_commits();
    data_t rdata;
    bit    error;
    longint reads;
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, "first commit");
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, "pending commit");
    read_expect(ADDR_STATUS,
                (status_model() & ~32'hF) | 32'(1 << STATUS_BUSY) |
                32'(1 << STATUS_PEND_COMMIT) | 32'((active_epoch_model + 1) % 16),
                1'b0, "commit pending");
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0100, 4'b1111, "merged commit");
    reads = 0;
    do begin
      apb_read(ADDR_STATUS, rdata, error);
      reads++;
    end while (!error && (rdata[STATUS_BUSY] || rdata[STATUS_PEND_COMMIT]) &&
               reads < COMMIT_CYCLES);
    if (error || rdata[STATUS_BUSY] || rdata[STATUS_PEND_COMMIT]) begin
      fail($sformatf("pending commit: STATUS %08h after %0d reads", rdata, reads));
    end
    model_swap(shadow_model, active_l_model, 1'b1);
    model_swap(shadow_model, active_l_model, 1'b1);
    staging_model = 1'b0;
    irq_model[IRQ_COMMIT_DONE] = 1'b1;
    check_all("after merged commits");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task run();
    data_t rdata;
    bit    error;

    model_reset();
    traffic_on = 1'b0;
    reset_block(4, 1'b0);
    check_all("reset");

    // Commits with the input idle
    stage_table(PATTERNS, "stage");
    check_all("staged");
    host_commit("first commit");
    expect_all_squelched = 1'b0;
    check_all("after first commit");
    check_waiting_write();
    host_commit("second commit");
    check_pending_commits();

    // L changes and lost staging
    stage_table(5, "stage before L change");
    l_change(3, "collapse to L 3");
    check_all("after collapse");
    write_model(random_table_addr(1'b1), rng_next(), 4'b1111, "shadow write while staging lost");
    write_model(ADDR_CTRL, 32'h0000_0101, 4'b1111, "COMMIT while staging lost");
    read_model(ADDR_STATUS, "staging lost");
    write_model(ADDR_CTRL, 32'h0000_1000, 4'b1111, "STAGING_CLEAR");
    read_model(ADDR_STATUS, "staging cleared");
    l_change(5, "expand to L 5");
    check_all("after expand");
    l_change(5, "equal L");
    check_all("after equal L change");
    write_model(ADDR_IRQ_ENABLE, 32'h0000_0083, 4'b1111, "enables");
    expect_irq(1'b1, "operation events");
    write_model(ADDR_IRQ_STATUS, 32'h0000_01FF, 4'b1111, "W1C all");
    expect_irq(1'b0, "events cleared");

    // Operations under traffic
    traffic_on = 1'b1;
    traffic_gap_percent = 15;
    write_model(ADDR_CTRL, 32'h0000_0001, 4'b1111, "enable");
    idle_cycles(30);
    stage_table(8, "stage in traffic");
    host_commit("commit in traffic");
    idle_cycles(20);
    l_change(4, "collapse in traffic");
    idle_cycles(20);
    l_change(5, "expand in traffic");
    check_all("after traffic operations");

    // Trainer timeout
    write_model(ADDR_TRAIN_TIMEOUT, 32'd3, 4'b1111, "timeout");
    write_model(ADDR_CTRL, reg_model[ADDR_CTRL] | 32'h0000_0400, 4'b1111, "RETRAIN");
    poll(ADDR_TRAIN_STATUS, 32'h0000_0030, 32'h0000_0010, 60, "training fails");
    apb_read(ADDR_TRAIN_STATUS, rdata, error);
    if (error) fail("TRAIN_STATUS read refused");
    reg_model[ADDR_TRAIN_STATUS] = rdata;
    irq_model[IRQ_TRAIN_FAIL] = 1'b1;
    read_model(ADDR_IRQ_STATUS, "TRAIN_FAIL event");

    write_model(ADDR_CTRL, 32'h0000_0000, 4'b1111, "disable");
    wait_drained("disable");
    traffic_on = 1'b0;
    check_all("end");
    finish(monitor_words, latency_min, latency_max, $sformatf(
           " accepted=%0d accesses=%0d", accept_total, apb_accesses));
  endtask

endclass
