// =============================================================================
// eru_bmu.sv : branch metric unit with table banks
// =============================================================================

module eru_bmu
  import eru_pkg::*;
(
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  logic                                                                 i_test_en,
    input  symbol_samples_t [BLOCKS-1:0][BLOCK_SPAN-1:0]                         i_blocks,
    input  word_tag_t                                                            i_tag,
    input  table_write_t                                                         i_table_write,
    input  table_ctrl_t                                                          i_table_ctrl,
    input  table_t                                                               i_prefetch,
    input  train_result_t                                                        i_result,
    output table_t          [       1:0]                                         o_banks,
    output table_info_t                                                          o_table_info,
    output bm4_t            [BLOCKS-1:0][DIRECTIONS-1:0][STEPS-1:0][WINDOWS-1:0] o_bm,
    output step_tag_t       [ STEPS-1:0]                                         o_step_tags,
    output word_tag_t                                                            o_tag
);

  // Step j loads its bank and its samples at delay 2j and subtracts at
  // delay 2j + 1.
  localparam int LOAD_DELAY_MAX = 2 * (STEPS - 1);
  localparam int SKEW_MAX = LOAD_DELAY_MAX;

  // ===========================================================================
  // Tables
  // ===========================================================================

  epoch_t [1:0] bank_epochs;

  eru_table u_table (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_test_en (i_test_en),
      .i_write   (i_table_write),
      .i_ctrl    (i_table_ctrl),
      .i_prefetch(i_prefetch),
      .i_result  (i_result),
      .o_banks   (o_banks),
      .o_epochs  (bank_epochs),
      .o_info    (o_table_info)
  );

  // ===========================================================================
  // Word tag
  // ===========================================================================

  word_tag_t [BMU_LAT-1:0] word_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) word_tag_r <= '0;
    else word_tag_r <= {word_tag_r[BMU_LAT-2:0], i_tag};
  end

  assign o_tag = word_tag_r[BMU_LAT-1];

  // ===========================================================================
  // Valid, bank, mode and L by delay
  // ===========================================================================

  // Index d holds the word released d cycles ago, and index 0 is the input.
  logic [LOAD_DELAY_MAX:0] valid_delay;
  logic  [LOAD_DELAY_MAX:0] bank_delay;
  mode_t [LOAD_DELAY_MAX:0] mode_delay;
  l_t    [LOAD_DELAY_MAX:0] l_delay;
  logic  [LOAD_DELAY_MAX:1] valid_delay_r;
  logic  [LOAD_DELAY_MAX:1] bank_delay_r;
  mode_t [LOAD_DELAY_MAX:1] mode_delay_r;
  l_t    [LOAD_DELAY_MAX:1] l_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_delay_r <= '0;
      bank_delay_r  <= '0;
      mode_delay_r  <= {LOAD_DELAY_MAX{MODE_NRZ}};
      l_delay_r     <= '0;
    end else begin
      valid_delay_r <= valid_delay[LOAD_DELAY_MAX-1:0];
      bank_delay_r  <= bank_delay[LOAD_DELAY_MAX-1:0];
      mode_delay_r  <= mode_delay[LOAD_DELAY_MAX-1:0];
      l_delay_r     <= l_delay[LOAD_DELAY_MAX-1:0];
    end
  end

  assign valid_delay = {valid_delay_r, i_tag.valid};
  assign bank_delay  = {bank_delay_r, i_tag.bank};
  assign mode_delay  = {mode_delay_r, i_tag.mode};
  assign l_delay     = {l_delay_r, i_tag.l};

  // ===========================================================================
  // Sample skew
  // ===========================================================================

  // Every skew register at one depth shares a gate, which opens only when a
  // word moves into that depth. The last register of each line sits in its
  // step, so that the step's samples fan out from registers placed with it.
  logic [SKEW_MAX:1] skew_clk;

  for (genvar depth = 1; depth <= SKEW_MAX; depth++) begin : g_skew_gate
    eru_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_enable (valid_delay[depth-1]),
        .i_test_en(i_test_en),
        .o_gclk   (skew_clk[depth])
    );
  end

  step_tag_t [STEPS-1:0] step_tags;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int SKEW = 2 * step;

    symbol_samples_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0] step_samples;
    symbol_samples_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0] skewed;
    bm4_t [BLOCKS-1:0][DIRECTIONS-1:0][WINDOWS-1:0] step_bm;

    // Span symbols of the step
    for (genvar block = 0; block < BLOCKS; block++) begin : g_block
      assign step_samples[block][0][0] = i_blocks[block][2*step];
      assign step_samples[block][0][1] = i_blocks[block][2*step+1];
      assign step_samples[block][1][0] = i_blocks[block][BLOCK_SPAN-2-2*step];
      assign step_samples[block][1][1] = i_blocks[block][BLOCK_SPAN-1-2*step];
    end

    // Skew line
    for (genvar depth = 1; depth <= SKEW; depth++) begin : g_depth
      symbol_samples_t [BLOCKS-1:0][DIRECTIONS-1:0][1:0] samples_r;
      if (depth == 1) begin : g_first
        always_ff @(posedge skew_clk[depth]) samples_r <= step_samples;
      end else begin : g_next
        always_ff @(posedge skew_clk[depth]) samples_r <= g_depth[depth-1].samples_r;
      end
    end

    if (SKEW == 0) begin : g_unskewed
      assign skewed = step_samples;
    end else begin : g_skewed
      assign skewed = g_depth[SKEW].samples_r;
    end

    eru_bmu_step u_step (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_banks  (o_banks),
        .i_epochs (bank_epochs),
        .i_valid  (valid_delay[2*step]),
        .i_bank   (bank_delay[2*step]),
        .i_mode   (mode_delay[2*step]),
        .i_l      (l_delay[2*step]),
        .i_samples(skewed),
        .o_bm     (step_bm),
        .o_tag    (step_tags[step])
    );

    for (genvar block = 0; block < BLOCKS; block++) begin : g_bm_block
      for (genvar direction = 0; direction < DIRECTIONS; direction++) begin : g_bm_direction
        assign o_bm[block][direction][step] = step_bm[block][direction];
      end
    end
  end

  assign o_step_tags = step_tags;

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

  a_tag_valid_known :
  assert property (disable iff (in_reset) !$isunknown(i_tag.valid));

  a_tag_l_range :
  assert property (disable iff (in_reset) i_tag.valid |-> l_allowed(i_tag.mode, i_tag.l));

  a_tag_latency :
  assert property (disable iff (in_reset) o_tag.valid |-> o_tag == $past(i_tag, BMU_LAT));

  // The first step is checked against the word tag without its epoch, which
  // every step takes from the bank it read. The later steps must read the
  // same epoch as the first, because no bank that a word in flight reads is
  // swapped or copied into.
  // verilog_format: off
  a_first_step :
  assert property (disable iff (in_reset)
      o_step_tags[0].valid == o_tag.valid &&
      (!o_tag.valid || (o_step_tags[0].bank == o_tag.bank && o_step_tags[0].mode == o_tag.mode &&
                        o_step_tags[0].l == o_tag.l)));

  for (genvar step = 1; step < STEPS; step++) begin : g_step_assert
    a_step_follows :
    assert property (disable iff (in_reset)
        o_step_tags[step-1].valid |-> ##2 o_step_tags[step].valid);

    a_step_word :
    assert property (disable iff (in_reset)
        o_step_tags[step].valid |->
            o_step_tags[step].bank == $past(o_step_tags[step-1].bank, 2) &&
            o_step_tags[step].epoch == $past(o_step_tags[step-1].epoch, 2) &&
            o_step_tags[step].mode == $past(o_step_tags[step-1].mode, 2) &&
            o_step_tags[step].l == $past(o_step_tags[step-1].l, 2));
  end
  // verilog_format: on
`endif

endmodule
