// =============================================================================
// eru_egress.sv : word assembly, squelch and output register
// =============================================================================

module eru_egress
  import eru_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic      [ BLOCKS-1:0][BLOCK_SYMBOLS-1:0] i_bits,
    input  word_tag_t                                  i_tag,
    output logic                                       o_dec_valid,
    output logic                                       o_dec_squelch,
    output logic                                       o_dec_burst,
    output epoch_t                                     o_dec_epoch,
    output logic      [SYMBOLS-1:0]                    o_dec_data,
    output tap_t                                       o_tap
);

  // ===========================================================================
  // Assembly
  // ===========================================================================

  logic                    word_valid_r;
  logic      [SYMBOLS-1:0] word_bits_r;
  word_tag_t               word_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_tag.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tag.valid) begin
      word_bits_r <= i_bits;
      word_tag_r  <= i_tag;
    end
  end

  // ===========================================================================
  // Tap pattern
  // ===========================================================================

  logic     [        L_MAX-1:0] previous_r;
  logic     [SYMBOLS+L_MAX-1:0] history;
  pattern_t [      SYMBOLS-1:0] tap_patterns;
  pattern_t                     pattern;

  // History bit L_MAX + k is symbol k, and the bits below end the word before.
  assign history = {word_bits_r, previous_r};

  for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_tap_pattern
    assign tap_patterns[symbol] = history[symbol+:PATTERN_W];
  end

  assign pattern = tap_patterns[word_tag_r.tap_pos];

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                 squelch;
  logic                 dec_valid_r;
  logic                 dec_squelch_r;
  logic                 dec_burst_r;
  epoch_t               dec_epoch_r;
  logic   [SYMBOLS-1:0] dec_data_r;
  logic                 tap_valid_r;
  tap_t                 tap_r;

  assign squelch = |word_tag_r.squelch;

  // Decision outputs are zero whenever no word is presented.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r   <= 1'b0;
      dec_squelch_r <= 1'b0;
      dec_burst_r   <= 1'b0;
      dec_epoch_r   <= '0;
      dec_data_r    <= '0;
      tap_valid_r   <= 1'b0;
      previous_r    <= '0;
    end else begin
      dec_valid_r   <= word_valid_r;
      dec_squelch_r <= word_valid_r & squelch;
      dec_burst_r   <= word_valid_r & word_tag_r.flagged;
      dec_epoch_r   <= word_valid_r ? word_tag_r.epoch : '0;
      dec_data_r    <= (word_valid_r & ~squelch) ? word_bits_r : '0;
      tap_valid_r   <= word_valid_r;
      if (word_valid_r) begin
        previous_r <= word_bits_r[SYMBOLS-1-:L_MAX];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_valid_r) begin
      tap_r.valid     <= 1'b1;
      tap_r.tag       <= word_tag_r;
      tap_r.decisions <= word_bits_r;
      tap_r.previous  <= previous_r;
      tap_r.pattern   <= pattern;
    end
  end

  // Decisions are held off while the reset is low, which the top registers
  // one cycle after the block's reset port
  assign o_dec_valid   = i_rst_n && dec_valid_r;
  assign o_dec_squelch = i_rst_n && dec_squelch_r;
  assign o_dec_burst   = i_rst_n && dec_burst_r;
  assign o_dec_epoch   = i_rst_n ? dec_epoch_r : '0;
  assign o_dec_data    = i_rst_n ? dec_data_r : '0;

  always_comb begin
    o_tap           = tap_r;
    o_tap.valid     = tap_valid_r;
    o_tap.tag.valid = tap_valid_r;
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

  seq_t expected_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_seq_r <= '0;
    end else if (o_dec_valid) begin
      expected_seq_r <= expected_seq_r + 1'b1;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_dec_valid && !o_dec_squelch && !o_dec_burst && o_dec_epoch == '0
      && o_dec_data == '0);

  a_squelch_zero :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_dec_valid && o_dec_squelch |-> o_dec_data == '0);

  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !o_dec_valid |-> !o_dec_squelch && !o_dec_burst && o_dec_epoch == '0 && o_dec_data == '0);

  a_tap_aligned :
  assert property (@(posedge i_clk) disable iff (in_reset) o_tap.valid == o_dec_valid);

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tag.valid |-> ##EGRESS_LAT o_dec_valid);

  // every released word leaves once and in order
  a_in_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_dec_valid |-> o_tap.tag.seq == expected_seq_r);

  // the burst flag travels with its word
  a_burst_with_word :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_tag.valid |-> ##EGRESS_LAT o_dec_burst == $past(
      i_tag.flagged, EGRESS_LAT
  ));

  a_burst_from_tag :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_dec_valid |-> o_dec_burst == o_tap.tag.flagged);

  a_epoch_from_tag :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_dec_valid |-> o_dec_epoch == o_tap.tag.epoch);

  // Tap pattern against the decisions, newest bit at the tap position and
  // negative positions from the word before, in both modes
  pattern_t tap_pattern_expected;

  always_comb begin
    int position;
    for (int age = 0; age <= L_MAX; age++) begin
      position = int'(o_tap.tag.tap_pos) - age;
      tap_pattern_expected[L_MAX-age] = (position >= 0) ? o_tap.decisions[position]
          : o_tap.previous[L_MAX+position];
    end
  end

  a_tap_pattern :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tap.valid |-> o_tap.pattern == tap_pattern_expected);

  // A PAM4 tap ends on the high bit of its symbol
  a_pam4_tap_odd :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tap.valid && o_tap.tag.mode == MODE_PAM4 |-> o_tap.tag.tap_pos[0]);

`endif

endmodule
