// =============================================================================
// eru_bmu_step.sv : branch metrics of one radix-4 step position
// =============================================================================

module eru_bmu_step
  import eru_pkg::*;
(
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_test_en,
    input  table_t          [       1:0]                              i_banks,
    input  epoch_t          [       1:0]                              i_epochs,
    input  logic                                                      i_valid,
    input  logic                                                      i_bank,
    input  mode_t                                                     i_mode,
    input  l_t                                                        i_l,
    input  symbol_samples_t [BLOCKS-1:0][DIRECTIONS-1:0][        1:0] i_samples,
    output bm4_t            [BLOCKS-1:0][DIRECTIONS-1:0][WINDOWS-1:0] o_bm,
    output step_tag_t                                                 o_tag
);

  // ===========================================================================
  // Group bounds
  // ===========================================================================

  // Pattern groups, one a width
  function automatic int group_first(int group);
    return (group == 0) ? 0 : 2 ** (L_MIN + group);
  endfunction

  function automatic int group_last(int group);
    return 2 ** (L_MIN + group + 1) - 1;
  endfunction

  function automatic logic group_on(logic valid, l_t width, int group);
    return valid && (width > l_t'(L_MIN + group));
  endfunction

  // Pattern widths of the older and newer symbol
  function automatic l_t low_width(mode_t mode, l_t l);
    return pattern_width(mode, l);
  endfunction

  function automatic l_t high_width(mode_t mode, l_t l);
    return trellis_l(mode, l) + l_t'(1);
  endfunction

  // ===========================================================================
  // Symbol metric
  // ===========================================================================

  function automatic bm_t symbol_metric(symbol_samples_t samples, entry_t entry);
    logic signed [  DIFF_W-1:0] scaled;
    logic signed [  DIFF_W-1:0] diff;
    logic signed [2*DIFF_W-1:0] product;
    logic        [  SQUARE_W:0] sum;
    sum = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      scaled  = DIFF_W'($signed({samples[phase], 2'b00}));
      diff    = scaled - DIFF_W'(entry[phase]);
      product = diff * diff;
      sum     = sum + (SQUARE_W + 1)'(product >> 8);
    end
    return sum[SQUARE_W] ? bm_t'(BM_MAX) : sum[BM_W-1:0];
  endfunction

  // ===========================================================================
  // Step tags
  // ===========================================================================

  step_tag_t load_tag;
  step_tag_t metric_tag_r;
  step_tag_t pair_tag_r;
  step_tag_t out_tag_r;
  l_t        pair_width_r;

  always_comb begin
    load_tag.valid = i_valid;
    load_tag.bank  = i_bank;
    load_tag.epoch = i_epochs[i_bank];
    load_tag.mode  = i_mode;
    load_tag.l     = i_l;
  end

  // The pattern width of the pair stage is decoded a stage early, so that the
  // older metric select is driven straight from a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_tag_r <= '0;
      pair_tag_r   <= '0;
      out_tag_r    <= '0;
      pair_width_r <= '0;
    end else begin
      metric_tag_r <= load_tag;
      pair_tag_r   <= metric_tag_r;
      out_tag_r    <= pair_tag_r;
      pair_width_r <= low_width(metric_tag_r.mode, metric_tag_r.l);
    end
  end

  assign o_tag = out_tag_r;

  // ===========================================================================
  // Sample register
  // ===========================================================================

  // The last stage of the skew line sits in the step, so that the samples
  // fan out to the subtractors from registers placed with them.
  symbol_samples_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0] samples_r;
  logic                                              sample_clk;

  eru_clock_gate u_sample_gate (
      .i_clk    (i_clk),
      .i_enable (i_valid),
      .i_test_en(i_test_en),
      .o_gclk   (sample_clk)
  );

  always_ff @(posedge sample_clk) samples_r <= i_samples;

  // ===========================================================================
  // Bank mux register
  // ===========================================================================

  table_t              selected;
  table_t              entries;
  logic   [GROUPS-1:0] load_on;

  assign selected = i_banks[i_bank];

  for (genvar group = 0; group < GROUPS; group++) begin : g_bank_group
    localparam int FIRST = group_first(group);
    localparam int LAST = group_last(group);
    logic load_clk;
    entry_t [LAST-FIRST:0] entry_r;

    assign load_on[group] = group_on(i_valid, low_width(i_mode, i_l), group);

    eru_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_enable (load_on[group]),
        .i_test_en(i_test_en),
        .o_gclk   (load_clk)
    );

    always_ff @(posedge load_clk) entry_r <= selected[LAST:FIRST];

    assign entries[LAST:FIRST] = entry_r;
  end

  // ===========================================================================
  // Subtract, square and phase sum
  // ===========================================================================

  bm_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0][PATTERNS-1:0] metric_nxt;
  bm_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0][PATTERNS-1:0] metrics;

  // One loop runs over both symbols, so that the simulator does not unroll
  // 2 x PATTERNS copies of the metric.
  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      for (int direction = 0; direction < DIRECTIONS; direction++) begin
        for (int row = 0; row < 2 * PATTERNS; row++) begin
          metric_nxt[block][direction][row>>PATTERN_W][row[PATTERN_W-1:0]] = symbol_metric(
              samples_r[block][direction][row>>PATTERN_W], entries[row[PATTERN_W-1:0]]);
        end
      end
    end
  end

  // A PAM4 step has no newer-symbol metric. Its registers load zero instead
  // of holding an earlier NRZ word's metric, so the pair sum needs no select.
  // Groups that no PAM4 window reads are built without the clear.
  logic high_clear;

  assign high_clear = metric_tag_r.mode == MODE_PAM4;

  for (genvar group = 0; group < GROUPS; group++) begin : g_metric_group
    localparam int FIRST = group_first(group);
    localparam int LAST = group_last(group);
    localparam bit CLEARED = L_MIN + group < 2 * PAM4_L_MAX + 1;
    logic low_on;
    logic high_on;
    logic low_clk;
    logic high_clk;

    assign low_on = group_on(
        metric_tag_r.valid, low_width(metric_tag_r.mode, metric_tag_r.l), group
    );
    assign high_on = group_on(
        metric_tag_r.valid, high_width(metric_tag_r.mode, metric_tag_r.l), group
    );

    eru_clock_gate u_low_gate (
        .i_clk    (i_clk),
        .i_enable (low_on),
        .i_test_en(i_test_en),
        .o_gclk   (low_clk)
    );

    eru_clock_gate u_high_gate (
        .i_clk    (i_clk),
        .i_enable (high_on),
        .i_test_en(i_test_en),
        .o_gclk   (high_clk)
    );

    for (genvar block = 0; block < BLOCKS; block++) begin : g_block
      bm_t [DIRECTIONS-1:0][LAST-FIRST:0] low_r;
      bm_t [DIRECTIONS-1:0][LAST-FIRST:0] high_r;

      always_ff @(posedge low_clk) begin
        for (int direction = 0; direction < DIRECTIONS; direction++) begin
          low_r[direction] <= metric_nxt[block][direction][0][LAST:FIRST];
        end
      end

      always_ff @(posedge high_clk) begin
        for (int direction = 0; direction < DIRECTIONS; direction++) begin
          if (CLEARED && high_clear) high_r[direction] <= '0;
          else high_r[direction] <= metric_nxt[block][direction][1][LAST:FIRST];
        end
      end

      for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
        assign metrics[block][direction][0][LAST:FIRST] = low_r[direction];
        assign metrics[block][direction][1][LAST:FIRST] = high_r[direction];
      end
    end
  end

  // ===========================================================================
  // Radix-4 pair sum
  // ===========================================================================

  // The older metric is chosen among reads at constant indexes, one a
  // pattern width, so that no read passes the end of the table.
  bm4_t [BLOCKS-1:0][DIRECTIONS-1:0][WINDOWS-1:0] bm_nxt;
  bm_t                                            older_metric;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      for (int direction = 0; direction < DIRECTIONS; direction++) begin
        for (int window = 0; window < WINDOWS; window++) begin
          older_metric = metrics[block][direction][0][window%PATTERNS];
          for (int width = L_MIN + 1; width <= L_MAX; width++) begin
            if (pair_width_r == l_t'(width)) begin
              older_metric = metrics[block][direction][0][window%(2**width)];
            end
          end
          bm_nxt[block][direction][window] =
              BM4_W'(metrics[block][direction][1][window>>1]) + BM4_W'(older_metric);
        end
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_window_group
    localparam int FIRST = 2 * group_first(group);
    localparam int LAST = 2 * group_last(group) + 1;
    logic pair_clk;

    eru_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_enable (group_on(pair_tag_r.valid, high_width(pair_tag_r.mode, pair_tag_r.l), group)),
        .i_test_en(i_test_en),
        .o_gclk   (pair_clk)
    );

    for (genvar block = 0; block < BLOCKS; block++) begin : g_block
      bm4_t [DIRECTIONS-1:0][LAST-FIRST:0] bm_r;

      always_ff @(posedge pair_clk) begin
        for (int direction = 0; direction < DIRECTIONS; direction++) begin
          bm_r[direction] <= bm_nxt[block][direction][LAST:FIRST];
        end
      end

      for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_direction
        assign o_bm[block][direction][LAST:FIRST] = bm_r[direction];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The proof front end takes no implication or delay, so these run in the
  // simulators only.
`ifndef FORMAL

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  default clocking @(posedge i_clk);
  endclocking

  a_valid_known :
  assert property (disable iff (in_reset) !$isunknown(i_valid));

  a_load_known :
  assert property (disable iff (in_reset) i_valid |-> !$isunknown({i_bank, i_mode, i_l}));

  a_load_l_range :
  assert property (disable iff (in_reset) i_valid |-> l_allowed(i_mode, i_l));

  // verilog_format: off
  a_metric_l_range :
  assert property (disable iff (in_reset)
      metric_tag_r.valid |-> l_allowed(metric_tag_r.mode, metric_tag_r.l));

  a_pair_l_range :
  assert property (disable iff (in_reset)
      pair_tag_r.valid |-> l_allowed(pair_tag_r.mode, pair_tag_r.l));

  a_pair_width :
  assert property (disable iff (in_reset)
      pair_tag_r.valid |-> pair_width_r == pattern_width(pair_tag_r.mode, pair_tag_r.l));

  // PAM4 newer metrics zero
  for (genvar group = 0; group < GROUPS; group++) begin : g_high_assert
    localparam int FIRST = group_first(group);
    localparam int LAST = group_last(group);

    for (genvar block = 0; block < BLOCKS; block++) begin : g_block
      a_pam4_high_zero :
      assert property (disable iff (in_reset)
          pair_tag_r.valid && pair_tag_r.mode == MODE_PAM4 &&
          group_on(1'b1, high_width(pair_tag_r.mode, pair_tag_r.l), group) |->
              metrics[block][0][1][LAST:FIRST] == '0 && metrics[block][1][1][LAST:FIRST] == '0);
    end
  end
  // verilog_format: on

`endif

endmodule
