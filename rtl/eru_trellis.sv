// =============================================================================
// eru_trellis.sv : systolic radix-4 trellis with modulo metrics
// =============================================================================

module eru_trellis
  import eru_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_test_en,
    input  bm4_t      [ STEPS-1:0][WINDOWS-1:0] i_bm,
    input  step_tag_t [ STEPS-1:0]              i_step_tags,
    input  word_tag_t                           i_tag,
    output pm_t       [STATES-1:0]              o_metrics,
    output surv_t     [STATES-1:0]              o_survivors,
    output word_tag_t                           o_tag
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int RADIX = 4;
  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int METRIC_SPREAD = ((L_MAX + 1) / 2) * BRANCH_MAX;

  // Survivors are register exchange over the last steps only. Bit 0 holds the
  // symbol decided last, next to the meeting point, so forward bit i is symbol
  // 32b + 15 - L - i and backward bit i is symbol 32b + 16 + i. The forward
  // state gives the newest L decided symbols itself, so 16 - L <= 14 survivor
  // bits are enough there, and the backward direction needs all 16.
  localparam int SURV_STEPS = FORWARD ? (HALF - L_MIN) / 2 : HALF / 2;
  localparam int SURV_FIRST = STEPS - SURV_STEPS;

  function automatic int survivor_width(int step);
    return (step >= SURV_FIRST) ? 2 * (step - SURV_FIRST + 1) : 0;
  endfunction

  // Previous state of branch f into state s at memory L
  function automatic int predecessor(int state, int branch, int length);
    if (FORWARD) return (RADIX * state + branch) % (2 ** length);
    return ((branch << length) + state) >> 2;
  endfunction

  function automatic int window(int state, int branch, int length);
    if (FORWARD) return RADIX * state + branch;
    return (branch << length) + state;
  endfunction

  // Clock-gate group of a state column: 0-3, 4-7, 8-15, 16-31
  function automatic int group_of(int state);
    if (state < 2 ** L_MIN) return 0;
    return $clog2(state + 1) - L_MIN;
  endfunction

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  word_tag_t [TRELLIS_LAT-1:0] stage_tag;
  word_tag_t [TRELLIS_LAT-1:0] tag_r;

  assign stage_tag = {tag_r[TRELLIS_LAT-2:0], i_tag};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= stage_tag;
    end
  end

  assign o_tag = tag_r[TRELLIS_LAT-1];

  // Trellis L of the word in each stage, twice L_p for a PAM4 word
  l_t [TRELLIS_LAT-1:0] stage_l;

  always_comb begin
    for (int stage = 0; stage < TRELLIS_LAT; stage++) begin
      stage_l[stage] = trellis_l(stage_tag[stage].mode, stage_tag[stage].l);
    end
  end

  // ===========================================================================
  // Clock-gate enables
  // ===========================================================================

  logic [TRELLIS_LAT-1:0][GROUPS-1:0] gate_enable;

  always_comb begin
    for (int stage = 0; stage < TRELLIS_LAT; stage++) begin
      for (int group = 0; group < GROUPS; group++) begin
        gate_enable[stage][group] = stage_tag[stage].valid && (stage_l[stage] >= l_t'(L_MIN + group));
      end
    end
  end

  // ===========================================================================
  // ACS array
  // ===========================================================================

  pm_t   [STEPS-1:0][STATES-1:0] step_metrics;
  surv_t [STEPS-1:0][STATES-1:0] step_survivors;

  for (genvar j = 0; j < STEPS; j++) begin : g_step
    localparam int ADD = 2 * j;
    localparam int SELECT = 2 * j + 1;
    localparam int PREFIX_W = survivor_width(j - 1);
    localparam int SURV_OUT_W = survivor_width(j);
    localparam int CELL_W = (PREFIX_W > 0) ? PREFIX_W : 1;

    pm_t  [STATES-1:0]             previous;
    logic [STATES-1:0][CELL_W-1:0] delayed;

    // Each clock is a plain net, so the simulator shares it between cells
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic add_clk;
      logic select_clk;

      eru_clock_gate u_add_gate (
          .i_clk    (i_clk),
          .i_enable (gate_enable[ADD][group]),
          .i_test_en(i_test_en),
          .o_gclk   (add_clk)
      );

      eru_clock_gate u_select_gate (
          .i_clk    (i_clk),
          .i_enable (gate_enable[SELECT][group]),
          .i_test_en(i_test_en),
          .o_gclk   (select_clk)
      );
    end

    if (j == 0) begin : g_start
      assign previous = '0;
    end else begin : g_chain
      assign previous = step_metrics[j-1];
    end

    // Previous survivors held for the select stage
    if (PREFIX_W > 0) begin : g_delay
      for (genvar p = 0; p < STATES; p++) begin : g_state
        logic [PREFIX_W-1:0] delayed_r;

        always_ff @(posedge g_group[group_of(p
        )].add_clk)
        begin
          delayed_r <= step_survivors[j-1][p][PREFIX_W-1:0];
        end

        assign delayed[p] = delayed_r;
      end
    end else begin : g_no_delay
      assign delayed = '0;
    end

    for (genvar s = 0; s < STATES; s++) begin : g_state
      pm_t  [ RADIX-1:0][L_MAX:L_MIN]             metric_options;
      logic [ RADIX-1:0][L_MAX:L_MIN][CELL_W-1:0] survivor_options;
      pm_t  [ RADIX-1:0]                          metrics;
      bm4_t [ RADIX-1:0]                          bm;
      logic [ RADIX-1:0][ CELL_W-1:0]             survivors;
      // Steps before the survivors decide head symbols only, and the first
      // survivor step has no prefix
      /* verilator lint_off UNUSEDSIGNAL */
      logic [       1:0]                          decision;
      logic [CELL_W-1:0]                          prefix;
      /* verilator lint_on UNUSEDSIGNAL */

      for (genvar f = 0; f < RADIX; f++) begin : g_branch
        for (genvar l = L_MIN; l <= L_MAX; l++) begin : g_length
          assign metric_options[f][l]   = previous[predecessor(s, f, l)];
          assign survivor_options[f][l] = delayed[predecessor(s, f, l)];
        end

        // Forward windows do not depend on L
        if (FORWARD) begin : g_fixed_window
          assign bm[f] = i_bm[j][window(s, f, L_MAX)];
        end else begin : g_window
          bm4_t [L_MAX:L_MIN] bm_options;

          for (genvar l = L_MIN; l <= L_MAX; l++) begin : g_length
            assign bm_options[l] = i_bm[j][window(s, f, l)];
          end

          always_comb begin
            bm[f] = bm_options[L_MAX];
            for (int l = L_MIN; l < L_MAX; l++) begin
              if (stage_l[ADD] == l_t'(l)) bm[f] = bm_options[l];
            end
          end
        end
      end

      // Predecessor mux by the L of the word in each stage
      always_comb begin
        for (int f = 0; f < RADIX; f++) begin
          metrics[f]   = metric_options[f][L_MAX];
          survivors[f] = survivor_options[f][L_MAX];
          for (int l = L_MIN; l < L_MAX; l++) begin
            if (stage_l[ADD] == l_t'(l)) metrics[f] = metric_options[f][l];
            if (stage_l[SELECT] == l_t'(l)) survivors[f] = survivor_options[f][l];
          end
        end
      end

      // Every cell is the same logic, so the exact-compare check runs in
      // column 0 only, where the cone test drives the widest spread. This
      // keeps the simulator's model small.
      eru_acs4 #(
          .PREFIX_W   (PREFIX_W),
          .CHECK_EXACT(s == 0)
      ) u_acs (
          .i_add_clk   (g_group[group_of(s)].add_clk),
          .i_select_clk(g_group[group_of(s)].select_clk),
          .i_metrics   (metrics),
          .i_bm        (bm),
          .i_survivors (survivors),
          .o_metric    (step_metrics[j][s]),
          .o_decision  (decision),
          .o_survivor  (prefix)
      );

      // Append the two decided bits, the one decided last in bit 0
      if (SURV_OUT_W == 0) begin : g_no_survivor
        assign step_survivors[j][s] = '0;
      end else begin : g_survivor
        logic [1:0] newest;

        assign newest = FORWARD ? {decision[0], decision[1]} : decision;

        if (PREFIX_W == 0) begin : g_first
          assign step_survivors[j][s] = surv_t'(newest);
        end else begin : g_shift
          assign step_survivors[j][s] = surv_t'({prefix, newest});
        end
      end
    end
  end

  assign o_metrics   = step_metrics[STEPS-1];
  assign o_survivors = step_survivors[STEPS-1];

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

  a_l_range :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tag.valid |-> l_allowed(
      i_tag.mode, i_tag.l
  ));

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tag.valid |-> ##(TRELLIS_LAT) o_tag.valid);

  // A word leaves with the tag it came with, so its mode and L hold in every
  // stage it passes.
  a_tag_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tag.valid |-> ##(TRELLIS_LAT) o_tag == $past(
      i_tag, TRELLIS_LAT
  ));

  for (genvar j = 0; j < STEPS; j++) begin : g_check
    // Every step of a word reads the bank, epoch, mode and L of that word
    a_step_valid :
    assert property (@(posedge i_clk) disable iff (in_reset)
        i_step_tags[j].valid == stage_tag[2*j].valid);

    a_step_epoch :
    assert property (@(posedge i_clk) disable iff (in_reset)
        stage_tag[2*j].valid |->
        i_step_tags[j].epoch == stage_tag[2*j].epoch &&
        i_step_tags[j].bank == stage_tag[2*j].bank &&
        i_step_tags[j].mode == stage_tag[2*j].mode &&
        i_step_tags[j].l == stage_tag[2*j].l);

    // Metric spread after the step stays within the bound the compare needs
    logic signed [PM_W:0] offset_high;
    logic signed [PM_W:0] offset_low;
    logic                 within_spread;

    always_comb begin
      logic signed [PM_W:0] offset;
      offset_high = '0;
      offset_low  = '0;
      for (int s = 1; s < STATES; s++) begin
        offset = (PM_W + 1)'(signed'(pm_t'(step_metrics[j][s] - step_metrics[j][0])));
        if ((s >> trellis_l(tag_r[2*j+1].mode, tag_r[2*j+1].l)) == 0) begin
          if (offset > offset_high) offset_high = offset;
          if (offset < offset_low) offset_low = offset;
        end
      end
      within_spread = offset_high - offset_low <= (PM_W + 1)'(METRIC_SPREAD);
    end

    a_spread :
    assert property (@(posedge i_clk) disable iff (in_reset) tag_r[2*j+1].valid |-> within_spread);
  end

`endif

endmodule
