// =============================================================================
// eru_merge.sv : meeting-point argmin and survivor splice
// =============================================================================

module eru_merge
  import eru_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  pm_t       [       STATES-1:0] i_fwd_metrics,
    input  surv_t     [       STATES-1:0] i_fwd_survivors,
    input  pm_t       [       STATES-1:0] i_bwd_metrics,
    input  surv_t     [       STATES-1:0] i_bwd_survivors,
    input  word_tag_t                     i_tag,
    output logic      [BLOCK_SYMBOLS-1:0] o_bits,
    output word_tag_t                     o_tag
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int SUM_W = PM_W + 1;
  localparam int FWD_SURV_W = HALF - L_MIN;
  localparam int BRANCH_MAX = 2 * BM_MAX;
  localparam int METRIC_SPREAD = ((L_MAX + 1) / 2) * BRANCH_MAX;

  // Compare levels of the argmin in stages two, three and four
  localparam int LEVELS = L_MAX;
  localparam int LEVELS_TWO = (LEVELS < 2) ? LEVELS : 2;
  localparam int LEVELS_THREE = ((LEVELS < 4) ? LEVELS : 4) - LEVELS_TWO;
  localparam int LEVELS_FOUR = LEVELS - LEVELS_TWO - LEVELS_THREE;
  localparam int WIDTH_TWO = STATES >> LEVELS_TWO;
  localparam int WIDTH_THREE = WIDTH_TWO >> LEVELS_THREE;

  // Tournament entry: sum, state, backward survivor, forward survivor
  localparam int FWD_LSB = 0;
  localparam int BWD_LSB = FWD_LSB + FWD_SURV_W;
  localparam int STATE_LSB = BWD_LSB + HALF;
  localparam int SUM_LSB = STATE_LSB + STATE_W;
  localparam int ENTRY_W = SUM_LSB + SUM_W;

  // States beyond 2^L take the largest sum, which no real sum reaches
  localparam logic [SUM_W-1:0] SUM_EXCLUDED = {1'b0, {PM_W{1'b1}}};

  // Pairwise compare levels, in place. Entry i of level n covers states
  // i 2^n to (i + 1) 2^n - 1, so keeping the even entry on a tie keeps the
  // lowest state.
  function automatic logic [STATES-1:0][ENTRY_W-1:0] play(logic [STATES-1:0][ENTRY_W-1:0] entries,
                                                          int levels);
    logic [STATES-1:0][ENTRY_W-1:0] result;
    result = entries;
    for (int level = 0; level < levels; level++) begin
      for (int i = 0; i < (STATES >> (level + 1)); i++) begin
        if (signed'(result[2*i+1][SUM_LSB+:SUM_W]) < signed'(result[2*i][SUM_LSB+:SUM_W])) begin
          result[i] = result[2*i+1];
        end else begin
          result[i] = result[2*i];
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  word_tag_t [MERGE_LAT-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= {tag_r[MERGE_LAT-2:0], i_tag};
    end
  end

  assign o_tag = tag_r[MERGE_LAT-1];

  // Trellis L of the word entering and of the word in the splice stage
  l_t sum_l;
  l_t splice_l;

  assign sum_l    = trellis_l(i_tag.mode, i_tag.l);
  assign splice_l = trellis_l(tag_r[MERGE_LAT-2].mode, tag_r[MERGE_LAT-2].l);

  // ===========================================================================
  // Stage one: metrics relative to state 0, sum
  // ===========================================================================

  pm_t   [STATES-1:0]                 fwd_relative;
  pm_t   [STATES-1:0]                 bwd_relative;
  logic  [STATES-1:0][     SUM_W-1:0] sum_nxt;
  logic  [STATES-1:0][     SUM_W-1:0] sum_r;
  logic  [STATES-1:0][FWD_SURV_W-1:0] fwd_survivor_r;
  surv_t [STATES-1:0]                 bwd_survivor_r;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      fwd_relative[s] = i_fwd_metrics[s] - i_fwd_metrics[0];
      bwd_relative[s] = i_bwd_metrics[s] - i_bwd_metrics[0];
      if ((s >> sum_l) == 0) begin
        sum_nxt[s] = SUM_W'(signed'(fwd_relative[s])) + SUM_W'(signed'(bwd_relative[s]));
      end else begin
        sum_nxt[s] = SUM_EXCLUDED;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
    for (int s = 0; s < STATES; s++) begin
      fwd_survivor_r[s] <= i_fwd_survivors[s][FWD_SURV_W-1:0];
    end
    bwd_survivor_r <= i_bwd_survivors;
  end

  // ===========================================================================
  // Stages two and three: compare levels
  // ===========================================================================

  logic [     STATES-1:0][ENTRY_W-1:0] entries;
  logic [  WIDTH_TWO-1:0][ENTRY_W-1:0] two_r;
  logic [WIDTH_THREE-1:0][ENTRY_W-1:0] three_r;

  // Each level leaves its result in the low entries and the rest unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     STATES-1:0][ENTRY_W-1:0] two_nxt;
  logic [     STATES-1:0][ENTRY_W-1:0] three_nxt;
  logic [     STATES-1:0][ENTRY_W-1:0] four_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      entries[s] = {sum_r[s], STATE_W'(s), bwd_survivor_r[s], fwd_survivor_r[s]};
    end
  end

  assign two_nxt   = play(entries, LEVELS_TWO);
  assign three_nxt = play((STATES * ENTRY_W)'(two_r), LEVELS_THREE);

  always_ff @(posedge i_clk) begin
    two_r   <= two_nxt[WIDTH_TWO-1:0];
    three_r <= three_nxt[WIDTH_THREE-1:0];
  end

  // ===========================================================================
  // Stage four: last level, splice
  // ===========================================================================

  // The winning sum is not needed past the last compare
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      ENTRY_W-1:0]           winner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      STATE_W-1:0]           winner_state;
  logic [   FWD_SURV_W-1:0]           winner_fwd;
  logic [         HALF-1:0]           winner_bwd;
  logic [      L_MAX:L_MIN][HALF-1:0] fwd_options;
  logic [         HALF-1:0]           fwd_half;
  logic [BLOCK_SYMBOLS-1:0]           bits_r;

  assign four_nxt     = play((STATES * ENTRY_W)'(three_r), LEVELS_FOUR);
  assign winner       = four_nxt[0];
  assign winner_state = winner[STATE_LSB+:STATE_W];
  assign winner_fwd   = winner[FWD_LSB+:FWD_SURV_W];
  assign winner_bwd   = winner[BWD_LSB+:HALF];

  // Symbols 16 - L to 15 are the state, older ones the forward survivor,
  // whose bit 0 is symbol 15 - L.
  for (genvar l = L_MIN; l <= L_MAX; l++) begin : g_length
    for (genvar m = 0; m < HALF; m++) begin : g_symbol
      if (m >= HALF - l) begin : g_state_bit
        assign fwd_options[l][m] = winner_state[m-(HALF-l)];
      end else begin : g_survivor_bit
        assign fwd_options[l][m] = winner_fwd[HALF-1-l-m];
      end
    end
  end

  always_comb begin
    fwd_half = fwd_options[L_MAX];
    for (int l = L_MIN; l < L_MAX; l++) begin
      if (splice_l == l_t'(l)) fwd_half = fwd_options[l];
    end
  end

  always_ff @(posedge i_clk) begin
    bits_r <= {winner_bwd, fwd_half};
  end

  assign o_bits = bits_r;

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

  // Relative metrics are exact while each direction keeps its spread bound,
  // and then the 15-bit sum cannot wrap.
  logic                                     relative_exact;
  logic signed [    SUM_W-1:0]              reference_sum;
  logic        [  STATE_W-1:0]              reference;
  logic        [MERGE_LAT-2:0][STATE_W-1:0] reference_r;

  always_comb begin
    relative_exact = 1'b1;
    reference_sum  = signed'(sum_nxt[0]);
    reference      = '0;
    for (int s = 0; s < STATES; s++) begin
      if ((s >> sum_l) == 0) begin
        if (signed'(fwd_relative[s]) > PM_W'(METRIC_SPREAD) ||
            signed'(fwd_relative[s]) < -PM_W'(METRIC_SPREAD) ||
            signed'(bwd_relative[s]) > PM_W'(METRIC_SPREAD) ||
            signed'(bwd_relative[s]) < -PM_W'(METRIC_SPREAD)) begin
          relative_exact = 1'b0;
        end
      end
      if (signed'(sum_nxt[s]) < reference_sum) begin
        reference_sum = signed'(sum_nxt[s]);
        reference     = STATE_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    reference_r <= {reference_r[MERGE_LAT-3:0], reference};
  end

  a_relative_exact :
  assert property (@(posedge i_clk) disable iff (in_reset) !i_tag.valid || relative_exact);

  a_argmin :
  assert property (@(posedge i_clk) disable iff (in_reset)
      tag_r[MERGE_LAT-2].valid |-> winner_state == reference_r[MERGE_LAT-2]);

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tag.valid |-> ##(MERGE_LAT) o_tag.valid);

  a_l_range :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tag.valid |-> l_allowed(
      i_tag.mode, i_tag.l
  ));

  // The splice reads the L of the word whose sums it compared
  a_tag_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tag.valid |-> ##(MERGE_LAT) o_tag == $past(
      i_tag, MERGE_LAT
  ));

`endif

endmodule
