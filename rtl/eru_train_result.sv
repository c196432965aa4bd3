// =============================================================================
// eru_train_result.sv : merge, divide and result buffer of a training run
// =============================================================================

module eru_train_result
  import eru_pkg::*;
(
    input  logic                                                                     i_clk,
    input  logic                                                                     i_rst_n,
    input  logic                                                                     i_start,
    input  logic                                                                     i_stop,
    input  mode_t                                                                    i_mode,
    input  l_t                                                                       i_l,
    input  logic signed   [        PATTERNS-1:0][       PHASES-1:0][TRAIN_SUM_W-1:0] i_sums,
    input  logic          [        PATTERNS-1:0][TRAIN_COUNT_W-1:0]                  i_counts,
    input  logic signed   [TRAIN_MEAN_SUM_W-1:0]                                     i_mean_sum,
    input  logic          [ TRAIN_DEV_SUM_W-1:0]                                     i_dev_sum,
    input  logic          [   TRAIN_COUNT_W-1:0]                                     i_count,
    output train_result_t                                                            o_result
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SPAN_MAX = L_MAX - L_MIN;
  localparam int SLOT_W = PATTERN_W + 1;
  localparam int POSITION_W = $clog2(TRAIN_SLOT);
  localparam int MERGE_FIRST = 1;
  localparam int DIVIDE_START = TRAIN_SLOT - 1;

  localparam logic [POSITION_W-1:0] POSITION_FIRST = POSITION_W'(MERGE_FIRST);
  localparam logic [POSITION_W-1:0] POSITION_DIVIDE = POSITION_W'(DIVIDE_START);
  localparam logic [POSITION_W-1:0] POSITION_LAST = POSITION_W'(TRAIN_SLOT - 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(PATTERNS);
  localparam pattern_t PATTERN_LAST = PATTERN_W'(PATTERNS - 1);

  // ===========================================================================
  // Merge
  // ===========================================================================

  // Slot q (12 cycles from d + 12q) merges pattern q, the next slot divides
  // it, and the write follows at the start of slot q + 2. Position 0 of slot
  // 0 is the start cycle itself. Each merge read is planned a cycle ahead and
  // added a cycle after, so the sum mux runs from register to register.
  logic                                             loading_r;
  logic                                             loading_nxt;
  l_t                                               width_r;
  l_t                                               width_nxt;
  logic        [       SLOT_W-1:0]                  slot_r;
  logic        [       SLOT_W-1:0]                  slot_nxt;
  logic        [   POSITION_W-1:0]                  position_r;
  logic        [   POSITION_W-1:0]                  position_nxt;
  logic                                             merge_read_r;
  logic                                             merge_read_nxt;
  logic                                             merge_first_r;
  logic                                             merge_first_nxt;
  pattern_t                                         merge_pattern_r;
  pattern_t                                         merge_pattern_nxt;
  logic                                             merge_add_r;
  logic                                             merge_add_first_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_read_sums_r;
  logic        [TRAIN_COUNT_W-1:0]                  merge_read_count_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_sums_r;
  logic signed [       PHASES-1:0][TRAIN_SUM_W-1:0] merge_sums_nxt;
  logic        [TRAIN_COUNT_W-1:0]                  merge_count_r;
  logic        [TRAIN_COUNT_W-1:0]                  merge_count_nxt;

  l_t                                               span;
  logic        [   POSITION_W-1:0]                  merge_offset;
  logic                                             slot_end;
  logic                                             start;

  assign start = i_start && !i_stop;
  assign span = l_t'(PATTERN_W) - width_r;
  assign merge_offset = position_r - POSITION_FIRST;
  assign merge_read_nxt = loading_r && slot_r < SLOT_LAST && position_r >= POSITION_FIRST
      && {{(SPAN_MAX + 1) {1'b0}}, merge_offset} < (POSITION_W + SPAN_MAX + 1)'(1) << span;
  assign merge_first_nxt = position_r == POSITION_FIRST;
  assign merge_pattern_nxt = PATTERN_W'(slot_r << span) | PATTERN_W'(merge_offset);
  assign slot_end = position_r == POSITION_LAST;

  always_comb begin
    loading_nxt     = loading_r;
    width_nxt       = width_r;
    slot_nxt        = slot_r;
    position_nxt    = position_r;
    merge_sums_nxt  = merge_sums_r;
    merge_count_nxt = merge_count_r;

    if (start) begin
      loading_nxt  = 1'b1;
      width_nxt    = pattern_width(i_mode, i_l);
      slot_nxt     = '0;
      position_nxt = POSITION_FIRST;
    end else if (loading_r) begin
      position_nxt = slot_end ? '0 : position_r + 1'b1;
      slot_nxt     = slot_end ? slot_r + 1'b1 : slot_r;
      if (slot_end && slot_r == SLOT_LAST) loading_nxt = 1'b0;
    end

    if (merge_add_r) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        merge_sums_nxt[phase] = merge_read_sums_r[phase]
            + (merge_add_first_r ? '0 : merge_sums_r[phase]);
      end
      merge_count_nxt = merge_read_count_r + (merge_add_first_r ? '0 : merge_count_r);
    end

    if (i_stop) loading_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (merge_read_r) begin
      merge_read_sums_r  <= i_sums[merge_pattern_r];
      merge_read_count_r <= i_counts[merge_pattern_r];
    end
  end

  // ===========================================================================
  // Divide
  // ===========================================================================

  logic                     divide_start;
  logic                     level_start;
  pattern_t                 divide_pattern_r;
  logic                     divide_keep_r;
  rep_t        [PHASES-1:0] divide_entry;
  logic        [PHASES-1:0] divide_valid;
  rep_t                     mean;
  logic                     mean_valid;
  logic signed [ DEV_W : 0] dev;
  logic                     dev_valid;

  assign divide_start = loading_r && position_r == POSITION_DIVIDE && slot_r < SLOT_LAST;
  assign level_start  = divide_start && slot_r == '0;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_divide
    eru_train_divide u_divide (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(divide_start),
        .i_sum  (merge_sums_r[phase]),
        .i_count(merge_count_r),
        .o_entry(divide_entry[phase]),
        .o_valid(divide_valid[phase])
    );
  end

  // level references, rounded as floor((2 S + C) / (2 C))
  eru_train_divide #(
      .SUM_W(TRAIN_MEAN_SUM_W),
      .SHIFT(1),
      .OUT_W(REP_W)
  ) u_mean (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(level_start),
      .i_sum  (i_mean_sum),
      .i_count(i_count),
      .o_entry(mean),
      .o_valid(mean_valid)
  );

  eru_train_divide #(
      .SUM_W(TRAIN_DEV_SUM_W + 1),
      .SHIFT(1),
      .OUT_W(DEV_W + 1)
  ) u_dev (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(level_start),
      .i_sum  ({1'b0, i_dev_sum}),
      .i_count(i_count),
      .o_entry(dev),
      .o_valid(dev_valid)
  );

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      divide_pattern_r <= slot_r[PATTERN_W-1:0];
      divide_keep_r    <= merge_count_r == '0 || (slot_r >> width_r) != '0;
    end
  end

  // ===========================================================================
  // Result buffer
  // ===========================================================================

  logic          write_due;
  logic          write_r;
  pattern_t      write_pattern_r;
  logic          write_counted_r;
  entry_t        write_entry_r;
  logic          complete;

  train_result_t result_r;

  assign write_due = loading_r && !i_stop && position_r == POSITION_DIVIDE && slot_r != '0;
  assign complete  = write_r && write_pattern_r == PATTERN_LAST;

  always_ff @(posedge i_clk) begin
    if (write_due) begin
      write_pattern_r <= divide_pattern_r;
      write_counted_r <= !divide_keep_r;
      write_entry_r   <= divide_keep_r ? '0 : divide_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
    end else begin
      if (start) begin
        result_r.valid <= 1'b0;
        result_r.mode  <= i_mode;
        result_r.l     <= i_l;
      end else if (write_r && !i_stop) begin
        result_r.counted[write_pattern_r] <= write_counted_r;
        result_r.entries[write_pattern_r] <= write_entry_r;
        if (complete) begin
          result_r.valid      <= 1'b1;
          result_r.level.mean <= mean;
          result_r.level.dev  <= dev_t'(dev);
        end
      end
      if (i_stop) result_r.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r    <= 1'b0;
      merge_read_r <= 1'b0;
      merge_add_r  <= 1'b0;
      write_r      <= 1'b0;
    end else begin
      loading_r    <= loading_nxt;
      merge_read_r <= merge_read_nxt;
      merge_add_r  <= merge_read_r;
      write_r      <= write_due;
    end
  end

  // The merge datapath is read only while a divide runs, and a start sets
  // its slot and position, so it takes no reset.
  always_ff @(posedge i_clk) begin
    width_r           <= width_nxt;
    slot_r            <= slot_nxt;
    position_r        <= position_nxt;
    merge_first_r     <= merge_first_nxt;
    merge_add_first_r <= merge_first_r;
    merge_pattern_r   <= merge_pattern_nxt;
    merge_sums_r      <= merge_sums_nxt;
    merge_count_r     <= merge_count_nxt;
  end

  assign o_result = result_r;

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

  // patterns whose merged count is nonzero at the result's width
  function automatic logic [PATTERNS-1:0] count_mask();
    logic [PATTERNS-1:0] mask;
    mask = '0;
    for (int q = 0; q < PATTERNS; q++) begin
      for (int member = 0; member < PATTERNS; member++) begin
        if ((member >> (PATTERN_W - int'(width_r))) == q && i_counts[member] != '0) mask[q] = 1'b1;
      end
    end
    return mask;
  endfunction

  // A function call in a property reads the values after the clock edge in
  // some simulators, so the mask is a signal that the property samples.
  logic [PATTERNS-1:0] counts_present;
  assign counts_present = count_mask();

  localparam int AGE_W = $clog2(TRAIN_DIVIDE_LAT + 1);

  logic [AGE_W-1:0] age_r;
  logic [SLOT_W-1:0] writes_r;
  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      running_r <= 1'b0;
      age_r     <= '0;
      writes_r  <= '0;
    end else if (start) begin
      running_r <= 1'b1;
      age_r     <= AGE_W'(1);
      writes_r  <= '0;
    end else if (running_r) begin
      age_r    <= age_r + 1'b1;
      writes_r <= writes_r + SLOT_W'(write_r);
      if (complete) running_r <= 1'b0;
    end
  end

  initial begin
    a_schedule_fits :
    assert (TRAIN_FIRST_WRITE == 2 * TRAIN_SLOT && MERGE_FIRST + 2 ** SPAN_MAX + 1 < DIVIDE_START);
  end

  a_write_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset)
      write_r && !i_stop |-> running_r && age_r == AGE_W'(
      TRAIN_FIRST_WRITE + TRAIN_SLOT * int'(write_pattern_r)
  ));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      write_r && running_r |-> SLOT_W'(write_pattern_r) == writes_r);

  a_complete_at_length :
  assert property (@(posedge i_clk) disable iff (in_reset) $rose(
      o_result.valid
  ) |-> age_r == AGE_W'(TRAIN_DIVIDE_LAT));

  a_divide_ready :
  assert property (@(posedge i_clk) disable iff (in_reset) write_due |-> &divide_valid);

  a_level_ready :
  assert property (@(posedge i_clk) disable iff (in_reset) complete |-> mean_valid && dev_valid);

  a_dev_range :
  assert property (@(posedge i_clk) disable iff (in_reset) complete |-> dev >= 0);

  a_not_counted_above_width :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_result.valid |-> (o_result.counted >> (1 << width_r)) == '0);

  a_uncounted_zero :
  assert property (@(posedge i_clk) disable iff (in_reset)
      write_r |-> write_counted_r || write_entry_r == '0);

  a_counted_has_taps :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_result.valid |-> (o_result.counted & ~counts_present) == '0);

  a_stable_complete :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_result.valid && !start && !i_stop |=> $stable(
      o_result
  ));

  a_stop_drops :
  assert property (@(posedge i_clk) disable iff (in_reset) i_stop |=> !o_result.valid && !loading_r);

  a_start_while_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) start |-> !loading_r && !write_r);
`endif

endmodule
