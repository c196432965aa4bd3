// =============================================================================
// eru_track.sv : decision-directed shadow table tracker
// =============================================================================

module eru_track
  import eru_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Only the tracker fields and burst enable of the configuration, the tap
    // samples, pattern and tag, and the active epoch are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t               i_cfg,
    input  tap_t               i_tap,
    input  table_info_t        i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               i_train_hold,
    input  logic               i_reload,
    input  table_t       [1:0] i_banks,
    input  logic               i_staging,
    input  logic               i_serve,
    input  table_write_t       i_table_write,
    output table_write_t       o_write,
    input  logic               i_applied,
    output logic               o_commit_request
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SAMPLE_SHIFT = TRACK_W - SAMPLE_W;  // 1024 x
  localparam int ERROR_W = TRACK_W + 1;
  localparam int INTERVAL_W = $bits(i_cfg.track_interval);
  localparam int SHIFT_MIN = 1;
  localparam int SHIFT_MAX = 12;

  typedef logic [PHASES-1:0][TRACK_W-1:0] estimate_pair_t;

  function automatic estimate_pair_t [PATTERNS-1:0] reset_estimates();
    estimate_pair_t [PATTERNS-1:0] result;
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        result[pattern][phase] = {
          reset_table_entry(MODE_NRZ, l_t'(L_MAX), pattern, phase), TRACK_FRACTION_W'(0)
        };
      end
    end
    return result;
  endfunction

  localparam estimate_pair_t [PATTERNS-1:0] RESET_ESTIMATES = reset_estimates();

  // ===========================================================================
  // Estimate array
  // ===========================================================================

  estimate_pair_t [PATTERNS-1:0] estimate_r;

  logic                          apply;
  logic                          other_write;
  logic                          write_valid;
  pattern_t                      write_pattern;
  estimate_pair_t                write_value;
  estimate_pair_t                updated;
  estimate_pair_t                written;
  pattern_t                      pattern_r;

  assign apply = o_write.valid && i_applied;
  assign other_write = i_table_write.valid && i_table_write.src != SRC_TRACK;

  // In burst mode an estimate set from an entry starts at the middle of the
  // entry's step, because every switch and fit sets the estimates again from
  // the entries, and a fraction of zero would round every saved entry down.
  logic [TRACK_FRACTION_W-1:0] fraction;

  assign fraction = {i_cfg.burst_enable, (TRACK_FRACTION_W - 1)'(0)};

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      written[phase] = {i_table_write.entry[phase], fraction};
    end
  end

  assign write_valid   = apply || other_write;
  assign write_pattern = apply ? pattern_r : i_table_write.pattern;
  assign write_value   = apply ? updated : written;

  // The array is written one cycle after the port, so that the update adder
  // does not drive the data pins of every row. A reload replaces the whole
  // array and drops a write still in flight.
  logic           pending_r;
  pattern_t       pending_pattern_r;
  estimate_pair_t pending_value_r;
  table_t         active_bank;

  assign active_bank = i_banks[i_table_info.bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= 1'b0;
    else pending_r <= write_valid && !i_reload;
  end

  always_ff @(posedge i_clk) begin
    if (write_valid) begin
      pending_pattern_r <= write_pattern;
      pending_value_r   <= write_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_r <= RESET_ESTIMATES;
    end else if (i_reload) begin
      for (int p = 0; p < PATTERNS; p++) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          estimate_r[p][phase] <= {active_bank[p][phase], fraction};
        end
      end
    end else if (pending_r) begin
      estimate_r[pending_pattern_r] <= pending_value_r;
    end
  end

  // ===========================================================================
  // Read stage, cycle o(N)
  // ===========================================================================

  logic           candidate;
  logic           tap_used;
  pattern_t       pattern;
  estimate_pair_t estimate_nxt;

  logic           candidate_r;
  epoch_t         epoch_r;
  estimate_pair_t target_r;
  estimate_pair_t estimate_in_r;

  assign candidate = i_tap.valid && i_cfg.track_enable && i_tap.tag.squelch == '0;
  assign tap_used = candidate && !i_tap.tag.tap_unused;
  assign pattern = i_tap.pattern >> (l_t'(PATTERN_W) - pattern_width(i_tap.tag.mode, i_tap.tag.l));

  // The write of the cycle before is not yet in the array, so it is
  // forwarded into the stage register. A word read in the reload cycle takes
  // the reloaded value.
  always_comb begin
    if (i_reload) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        estimate_nxt[phase] = {active_bank[pattern][phase], fraction};
      end
    end else if (pending_r && pending_pattern_r == pattern) begin
      estimate_nxt = pending_value_r;
    end else begin
      estimate_nxt = estimate_r[pattern];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) candidate_r <= 1'b0;
    else candidate_r <= tap_used;
  end

  always_ff @(posedge i_clk) begin
    if (tap_used) begin
      pattern_r     <= pattern;
      epoch_r       <= i_tap.tag.epoch;
      estimate_in_r <= estimate_nxt;
      for (int phase = 0; phase < PHASES; phase++) begin
        target_r[phase] <= {i_tap.tag.tap_samples[phase], SAMPLE_SHIFT'(0)};
      end
    end
  end

  // ===========================================================================
  // Update stage, cycle o(N)+1
  // ===========================================================================

  logic                                     tracking;
  logic                                     read_cycle_write;
  estimate_pair_t                           estimate_in;
  logic           [PHASES-1:0][ERROR_W-1:0] error;
  logic           [PHASES-1:0][ERROR_W-1:0] step;
  entry_t                                   entry;

  // A word of the reload cycle is still offered. The reload comes with the
  // copy, which the shadow is locked for, so the sequencer discards the
  // offer, and the offer does not wait for the burst switch that decides the
  // reload.
  assign tracking = candidate_r && epoch_r == i_table_info.active_epoch && !i_train_hold;

  // A port write in the word's read cycle is taken here from the pending
  // register rather than forwarded into the stage register, because the
  // sequencer decides that write only after the tracker's own offer and the
  // burst switch, and that round trip leaves no time for the estimate mux.
  assign read_cycle_write = pending_r && pending_pattern_r == pattern_r;
  assign estimate_in = read_cycle_write ? pending_value_r : estimate_in_r;

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      error[phase] = ERROR_W'($signed(target_r[phase])) - ERROR_W'($signed(estimate_in[phase]));
      step[phase] = $signed(error[phase]) >>> i_cfg.track_shift;
      updated[phase] = TRACK_W'($signed(estimate_in[phase]) + $signed(step[phase]));
      entry[phase] = updated[phase][TRACK_W-1-:REP_W];
    end
  end

  always_comb begin
    o_write = '0;
    if (tracking) begin
      o_write.valid   = 1'b1;
      o_write.src     = SRC_TRACK;
      o_write.pattern = pattern_r;
      o_write.entry   = entry;
    end
  end

  // ===========================================================================
  // Commit requests
  // ===========================================================================

  logic [INTERVAL_W-1:0] count_r;
  logic [INTERVAL_W-1:0] count_nxt;
  logic                  interval_end;
  logic                  interval_end_r;
  logic                  request_due_r;
  logic                  updated_r;
  logic                  updated_nxt;

  // The count compares as reached or passed, so that an INTERVAL written
  // below the running count ends the interval on the next word.
  assign interval_end = i_tap.valid && i_cfg.track_enable
      && {1'b0, count_r} + 1'b1 >= {1'b0, i_cfg.track_interval};

  always_comb begin
    count_nxt = count_r;
    if (!i_cfg.track_enable || interval_end) count_nxt = '0;
    else if (i_tap.valid) count_nxt = count_r + 1'b1;
  end

  // An update applied since the last serve
  assign updated_nxt = !i_serve && (updated_r || apply);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      interval_end_r <= 1'b0;
      request_due_r  <= 1'b0;
      updated_r      <= 1'b0;
    end else begin
      count_r        <= count_nxt;
      interval_end_r <= interval_end;
      request_due_r  <= interval_end_r;
      updated_r      <= updated_nxt;
    end
  end

  assign o_commit_request = request_due_r && updated_r && !i_staging && !i_train_hold;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  default clocking @(posedge i_clk);
  endclocking

  a_applied_offered :
  assert property (disable iff (in_reset) i_applied |-> o_write.valid);

  a_one_write :
  assert property (disable iff (in_reset) apply |-> !other_write);

  a_port_matches_candidate :
  assert property (disable iff (in_reset)
      i_table_write.valid && i_table_write.src == SRC_TRACK |-> apply && i_table_write == o_write);

  a_control_known :
  assert property (disable iff (in_reset) !$isunknown(
      {o_write.valid, o_commit_request, write_valid}
  ));

  a_write_known :
  assert property (disable iff (in_reset) o_write.valid |-> !$isunknown(o_write));

  a_idle_write_zero :
  assert property (disable iff (in_reset) !o_write.valid |-> o_write == '0);

  a_shift_range :
  assert property (disable iff (in_reset)
      o_write.valid |-> int'(i_cfg.track_shift) inside {[SHIFT_MIN : SHIFT_MAX]});

  a_tap_l_range :
  assert property (disable iff (in_reset) candidate |-> l_allowed(i_tap.tag.mode, i_tap.tag.l));

  // Every update moves the estimate towards the sample and never past it.
  logic [PHASES-1:0] step_inside;

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      if (!error[phase][ERROR_W-1]) begin
        step_inside[phase] = $signed(updated[phase]) >= $signed(estimate_in[phase]) &&
            $signed(updated[phase]) <= $signed(target_r[phase]);
      end else begin
        step_inside[phase] = $signed(updated[phase]) < $signed(estimate_in[phase]) &&
            $signed(updated[phase]) >= $signed(target_r[phase]);
      end
    end
  end

  a_step_bounded :
  assert property (disable iff (in_reset) o_write.valid |-> &step_inside);

  a_count_held :
  assert property (disable iff (in_reset) !i_cfg.track_enable |=> count_r == '0);

  a_request_source :
  assert property (disable iff (in_reset) o_commit_request |-> $past(interval_end, 2) && updated_r);

  a_no_update_in_serve :
  assert property (disable iff (in_reset) !(apply && i_serve));

  // port write of the read cycle, taken one cycle late
  a_read_cycle_write :
  assert property (disable iff (in_reset) tap_used |=> read_cycle_write == $past(
      write_valid && write_pattern == pattern && !i_reload
  ));

  // burst switch reload
  logic                        reloaded;
  logic [TRACK_FRACTION_W-1:0] fraction_r;

  always_ff @(posedge i_clk) fraction_r <= fraction;

  always_comb begin
    reloaded = 1'b1;
    for (int p = 0; p < PATTERNS; p++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (estimate_r[p][phase] != {active_bank[p][phase], fraction_r}) reloaded = 1'b0;
      end
    end
  end

  a_reload_takes_active :
  assert property (disable iff (in_reset) i_reload |=> reloaded && !pending_r);

  a_reload_alone :
  assert property (disable iff (in_reset) i_reload |-> !other_write);

  logic [TRACK_FRACTION_W-1:0] pending_fraction;

  assign pending_fraction = pending_value_r[0][TRACK_FRACTION_W-1:0];

  a_written_fraction :
  assert property (disable iff (in_reset)
      other_write && !i_reload |=> pending_fraction == fraction_r);
`endif

endmodule
