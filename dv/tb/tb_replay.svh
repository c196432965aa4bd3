// =============================================================================
// tb_replay.svh : replay of case generator stimulus and expected words
// =============================================================================

class tb_replay extends tb_base;

  function new(virtual tb_if bus);
    super.new(bus, "replay");
  endfunction

  // The case files drive every input themselves.
  virtual function void traffic_step();
  endfunction

  virtual function void monitor_step();
  endfunction

  // ===========================================================================
  // Case file reading
  // ===========================================================================

  string stim_path;
  string exp_path;
  int    stim_fd;
  int    stim_line = 0;
  longint stim_idle_left = 0;

  function void format_error(string path, int line, string message);
    $fatal(1, "%s:%0d: %s", path, line, message);
  endfunction

  function void parse_apb(string text, int line, output apb_op_t op);
    string     parts [$];
    adc_data_t value;
    op = '{default: 0};
    op.line = line;
    if (text == "-") return;
    split(text, ":", parts);
    if (parts.size() == 5 && parts[0] == "W") op.write = 1'b1;
    else if (parts.size() inside {4, 5} && parts[0] == "R") op.write = 1'b0;
    else format_error(stim_path, line, $sformatf("bad APB field '%s'", text));
    op.valid = 1'b1;
    if (!parse_hex(parts[1], 3, value)) format_error(stim_path, line, "bad APB address");
    op.addr = addr_t'(value);
    if (op.write) begin
      if (parts[2].len() != 8 || !parse_hex(parts[2], 8, value)) begin
        format_error(stim_path, line, "bad APB write data");
      end
      op.data = data_t'(value);
      if (!parse_hex(parts[3], 1, value)) format_error(stim_path, line, "bad PSTRB");
      op.strb = 4'(value);
      if (!parse_bit(parts[4], op.error)) format_error(stim_path, line, "bad PSLVERR");
    end else begin
      op.check_data = parts[2] != "x";
      if (op.check_data) begin
        if (parts[2].len() != 8 || !parse_hex(parts[2], 8, value)) begin
          format_error(stim_path, line, "bad APB read data");
        end
        op.data = data_t'(value);
      end
      if (!parse_bit(parts[3], op.error)) format_error(stim_path, line, "bad PSLVERR");
      if (parts.size() == 5) begin
        if (!op.check_data || parts[4].len() != 8 || !parse_hex(parts[4], 8, value)) begin
          format_error(stim_path, line, "bad APB read free bits");
        end
        op.free = data_t'(value);
      end
    end
  endfunction

  // Gives the stimulus of the next cycle, or ended = 1 after the line E.
  task next_stim(output stim_cycle_t stim, output bit ended);
    string text;
    string fields[$];
    longint count;
    adc_data_t value;
    stim = '{default: 0};
    stim.rst_n = 1'b1;
    ended = 1'b0;
    if (stim_idle_left > 0) begin
      stim_idle_left--;
      return;
    end
    forever begin
      if ($fgets(text, stim_fd) == 0) format_error(stim_path, stim_line, "file ends without E");
      stim_line++;
      text = strip_eol(text);
      if (text.len() > 0 && text.getc(0) == "#") continue;
      split(text, " ", fields);
      if (fields.size() == 1 && fields[0] == "E") begin
        ended = 1'b1;
        return;
      end
      if (fields.size() == 2 && fields[0] == "I") begin
        if (!parse_dec(fields[1], count)) format_error(stim_path, stim_line, "bad idle count");
        if (count == 0) continue;
        stim_idle_left = count - 1;
        return;
      end
      if (fields.size() != 5 && fields.size() != 7)
        format_error(stim_path, stim_line, $sformatf("cannot parse '%s'", text));
      if (!parse_bit(
              fields[0], stim.rst_n
          ) || !parse_bit(
              fields[1], stim.valid
          ) || !parse_bit(
              fields[2], stim.los
          )) begin
        format_error(stim_path, stim_line, "bad control field");
      end
      if (fields[3] != "-") begin
        if (fields[3].len() != DATA_DIGITS || !parse_hex(fields[3], DATA_DIGITS, value)) begin
          format_error(stim_path, stim_line, $sformatf("data is not %0d hex digits", DATA_DIGITS));
        end
        stim.data = value;
      end
      parse_apb(fields[4], stim_line, stim.apb);
      if (fields.size() == 7) parse_burst(fields[5], fields[6], stim_line, stim);
      return;
    end
  endtask

  // Burst flag of the cycle's word, then the announced profile or '-'
  function void parse_burst(string flag, string next, int line, ref stim_cycle_t stim);
    adc_data_t value;
    if (!parse_bit(flag, stim.burst)) format_error(stim_path, line, "bad burst flag");
    if (next == "-") return;
    if (!parse_hex(next, 2, value) || value >= PROFILES) begin
      format_error(stim_path, line, $sformatf("bad announced profile '%s'", next));
    end
    stim.next_valid   = 1'b1;
    stim.next_profile = profile_t'(value);
  endfunction

  task load_expected(ref exp_word_t words[$]);
    int        fd;
    int        line;
    string     text;
    string     fields  [$];
    exp_word_t word;
    adc_data_t value;
    bit        squelch;
    fd = $fopen(exp_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", exp_path);
    line = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line++;
      text = strip_eol(text);
      if (text.len() > 0 && text.getc(0) == "#") continue;
      split(text, " ", fields);
      if (fields.size() != 5 && fields.size() != 6) begin
        format_error(exp_path, line, $sformatf("cannot parse '%s'", text));
      end
      word.line  = line;
      word.burst = 1'b0;
      if (fields.size() == 6 && !parse_bit(fields[5], word.burst)) begin
        format_error(exp_path, line, "bad burst flag");
      end
      if (!parse_dec(fields[0], word.cycle) || !parse_dec(fields[1], word.accept)) begin
        format_error(exp_path, line, "bad cycle");
      end
      if (!parse_bit(fields[2], squelch)) format_error(exp_path, line, "bad squelch");
      word.squelch = squelch;
      if (!parse_hex(fields[3], 8, value) || value >= (1 << EPOCH_W)) begin
        format_error(exp_path, line, "bad epoch");
      end
      word.epoch = epoch_t'(value);
      if (fields[4].len() != WORD_DIGITS || !parse_hex(fields[4], WORD_DIGITS, value)) begin
        format_error(exp_path, line, $sformatf("data is not %0d hex digits", WORD_DIGITS));
      end
      word.data = dec_data_t'(value);
      if (words.size() > 0 && word.cycle <= words[$].cycle) begin
        format_error(exp_path, line, "cycles are not increasing");
      end
      words.push_back(word);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Replay
  // ===========================================================================

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_t;

  function void check_apb_completion(apb_op_t op);
    if (vif.pslverr != op.error) begin
      fail($sformatf(
           "stimulus line %0d: %0s %03h pslverr %0d, expected %0d",
           op.line,
           op.write ? "write" : "read",
           op.addr,
           vif.pslverr,
           op.error
           ));
    end
    if (!op.write && op.check_data && (vif.prdata & ~op.free) != (op.data & ~op.free)) begin
      fail($sformatf(
           "stimulus line %0d: read %03h gave %08h, expected %08h",
           op.line,
           op.addr,
           vif.prdata,
           op.data
           ));
    end
  endfunction

  function void check_word(exp_word_t word);
    if (vif.dec_squelch != word.squelch || vif.dec_epoch != word.epoch || vif.dec_data != word.data
        || vif.dec_burst != word.burst) begin
      fail($sformatf(
           "expected line %0d, cycle %0d: got squelch %0d epoch %h burst %0d data %032h",
           word.line,
           word.cycle,
           vif.dec_squelch,
           vif.dec_epoch,
           vif.dec_burst,
           vif.dec_data
           ));
      fail($sformatf(
           "expected line %0d, cycle %0d: exp squelch %0d epoch %h burst %0d data %032h",
           word.line,
           word.cycle,
           word.squelch,
           word.epoch,
           word.burst,
           word.data
           ));
    end
    if (word.cycle - word.accept > LATENCY_LIMIT || word.cycle < word.accept) begin
      fail($sformatf(
           "expected line %0d: latency %0d outside 0..%0d",
           word.line,
           word.cycle - word.accept,
           LATENCY_LIMIT
           ));
    end
  endfunction

  virtual task run();
    exp_word_t   expected           [$];
    stim_cycle_t stim;
    bit          ended;
    int          idle_after_end;
    longint      last_valid_cycle;
    apb_phase_t  phase;
    apb_op_t     op;
    longint      words;
    longint      latency;
    longint      replay_latency_min;
    longint      replay_latency_max;
    longint      total_words;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "replay needs +stim=FILE");
    if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "replay needs +exp=FILE");
    load_expected(expected);
    total_words = longint'(expected.size());
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);

    ended = 1'b0;
    idle_after_end = 0;
    last_valid_cycle = -1;
    phase = APB_IDLE;
    op = '{default: 0};
    words = 0;
    replay_latency_min = 0;
    replay_latency_max = 0;

    forever begin
      if (!ended) next_stim(stim, ended);
      if (ended) begin
        stim = '{default: 0};
        stim.rst_n = 1'b1;
      end

      // Drive the cycle
      vif.rst_n = stim.rst_n;
      vif.adc_valid = stim.valid;
      vif.adc_los = stim.los;
      vif.adc_data = stim.data;
      vif.adc_burst = stim.burst;
      vif.burst_next_valid = stim.next_valid;
      vif.burst_next_profile = stim.next_profile;
      if (stim.rst_n && stim.valid) last_valid_cycle = vif.cycle;
      if (phase == APB_SETUP) begin
        phase = APB_ACCESS;
        vif.penable = 1'b1;
      end
      if (stim.apb.valid) begin
        if (phase != APB_IDLE) begin
          $fatal(1,
                 "stimulus line %0d: APB schedule overrun, the transfer of line %0d is still open",
                 stim.apb.line, op.line);
        end
        op = stim.apb;
        phase = APB_SETUP;
        vif.psel = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite = op.write;
        vif.paddr = op.addr;
        vif.pwdata = op.write ? op.data : '0;
        vif.pstrb = op.write ? op.strb : 4'b0000;
      end else if (phase == APB_IDLE) begin
        vif.psel = 1'b0;
        vif.penable = 1'b0;
      end

      // Sample the cycle
      @(posedge vif.clk);
      if (expected.size() > 0 && expected[0].cycle == vif.cycle) begin
        if (!vif.dec_valid) begin
          fail($sformatf("expected line %0d: no word in cycle %0d", expected[0].line, vif.cycle));
        end else begin
          check_word(expected[0]);
          latency = expected[0].cycle - expected[0].accept;
          if (words == 0 || latency < replay_latency_min) replay_latency_min = latency;
          if (words == 0 || latency > replay_latency_max) replay_latency_max = latency;
          words++;
        end
        void'(expected.pop_front());
      end else if (vif.dec_valid && reset_seen) begin
        fail($sformatf(
             "unexpected word in cycle %0d: squelch %0d epoch %h burst %0d data %032h",
             vif.cycle,
             vif.dec_squelch,
             vif.dec_epoch,
             vif.dec_burst,
             vif.dec_data
             ));
      end
      if (phase == APB_ACCESS && vif.pready) begin
        check_apb_completion(op);
        phase = APB_IDLE;
      end
      if (!vif.rst_n) reset_seen = 1'b1;
      if (errors > 1000) $fatal(1, "FAIL replay stopped after %0d errors", errors);

      // Drain after the line E
      if (ended) begin
        idle_after_end++;
        if (expected.size() == 0 && phase == APB_IDLE && vif.cycle >= last_valid_cycle + LATENCY_LIMIT) begin
          break;
        end
        if (idle_after_end >= IDLE_LIMIT) begin
          if (phase != APB_IDLE)
            fail($sformatf("stimulus line %0d: APB transfer never completed", op.line));
          if (expected.size() > 0) begin
            fail($sformatf(
                 "%0d expected words never seen, first at line %0d",
                 expected.size(),
                 expected[0].line
                 ));
          end
          break;
        end
      end
      @(negedge vif.clk);
    end

    $fclose(stim_fd);
    @(negedge vif.clk);
    finish(words, replay_latency_min, replay_latency_max, $sformatf(" expected=%0d", total_words));
  endtask

endclass
