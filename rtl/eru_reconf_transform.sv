// =============================================================================
// eru_reconf_transform.sv : L change and mode change shadow writes
// =============================================================================

module eru_reconf_transform
  import eru_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_serve,
    input  logic         i_read_ahead,
    input  logic         i_writing,
    input  pattern_t     i_pattern,
    input  logic         i_last,
    input  logic         i_abandon,
    input  mode_t        i_next_mode,
    input  l_t           i_next_l,
    input  mode_t        i_active_mode,
    input  l_t           i_active_l,
    input  table_t       i_active_bank,
    output logic         o_mode_change_now,
    output logic         o_mode_change,
    output mode_t        o_target_mode,
    output l_t           o_target_l,
    output table_write_t o_write
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int SPAN_MAX = L_MAX - L_MIN;
  localparam int FAN = 2 ** SPAN_MAX;  // entries of the widest collapse
  localparam int PAIRS = FAN / 2;
  localparam int PAIR_W = REP_W + 1;
  localparam int SUM_W = REP_W + SPAN_MAX + 1;

  // Reset tables by mode and L, zero for refused pairs
  localparam int MODES = 2;
  localparam int L_CODES = 2 ** L_W;

  localparam table_t [MODES-1:0][L_CODES-1:0] RESET_TABLES = reset_tables('0);

  // ===========================================================================
  // Target
  // ===========================================================================

  l_t    l_target_r;
  mode_t mode_target_r;
  l_t    width_target_r;
  logic  mode_change_r;
  logic  shrink_r;
  logic  grow_r;
  l_t    span_r;

  l_t    width_old;
  l_t    width_next;
  logic  mode_change_now;
  logic  shrink_now;
  logic  grow_now;
  l_t    span_now;
  l_t    width_new;
  logic  shrink;
  logic  grow;
  l_t    span;

  // pattern widths of both sides
  assign width_old = pattern_width(i_active_mode, i_active_l);
  assign width_next = pattern_width(i_next_mode, i_next_l);
  assign mode_change_now = i_next_mode != i_active_mode;

  assign shrink_now = !mode_change_now && width_next < width_old;
  assign grow_now = !mode_change_now && width_next > width_old;
  assign span_now = shrink_now ? width_old - width_next : grow_now ? width_next - width_old : '0;

  assign width_new = i_writing ? width_target_r : width_next;
  assign shrink = i_writing ? shrink_r : shrink_now;
  assign grow = i_writing ? grow_r : grow_now;
  assign span = i_writing ? span_r : span_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_target_r     <= l_t'(L_MAX);
      mode_target_r  <= MODE_NRZ;
      width_target_r <= l_t'(L_MAX + 1);
      mode_change_r  <= 1'b0;
      shrink_r       <= 1'b0;
      grow_r         <= 1'b0;
      span_r         <= '0;
    end else if (i_serve) begin
      l_target_r     <= i_next_l;
      mode_target_r  <= i_next_mode;
      width_target_r <= width_next;
      mode_change_r  <= mode_change_now;
      shrink_r       <= shrink_now;
      grow_r         <= grow_now;
      span_r         <= span_now;
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // Each pattern takes two stages, the operand read with pair sums and then
  // the sum and rounding, yet is written in s+1+q. The read of pattern 0
  // therefore runs in every idle cycle, which is safe because its operands
  // are entries 0 upwards at any span and the active bank is stable in the
  // cycle before a serve. The serve cycle reads pattern 1 whenever an L
  // change is due, also when a burst switch wins the cycle, so that the
  // switch decision stays off this path.
  pattern_t                                        read_pattern;
  logic                                            read_in_range;
  pattern_t    [   FAN-1:0]                        source;
  logic signed [PHASES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_nxt;
  logic signed [PHASES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_r;
  entry_t                                          single_nxt;
  entry_t                                          single_r;

  assign read_pattern  = i_writing ? i_pattern + 1'b1 : PATTERN_W'(i_read_ahead);
  assign read_in_range = (read_pattern >> width_new) == '0;

  always_comb begin
    for (int i = 0; i < FAN; i++) source[i] = (read_pattern << span) | PATTERN_W'(i);
    if (read_in_range && grow) source[0] = read_pattern >> span;
    else if (!(read_in_range && shrink)) source[0] = read_pattern;
  end

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int j = 0; j < PAIRS; j++) begin
        pair_nxt[phase][j] = PAIR_W'(i_active_bank[source[2*j]][phase])
            + PAIR_W'(i_active_bank[source[2*j+1]][phase]);
      end
      single_nxt[phase] = i_active_bank[source[0]][phase];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r   <= '0;
      single_r <= '0;
    end else begin
      pair_r   <= pair_nxt;
      single_r <= single_nxt;
    end
  end

  // ===========================================================================
  // Rounding stage
  // ===========================================================================

  pattern_t                pattern;
  logic                    in_range;
  logic                    collapse;
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] half;
  rep_t                    mean;
  logic                    reset_write;
  entry_t                  reset_value;
  entry_t                  entry_nxt;

  assign pattern = i_writing ? i_pattern : '0;
  assign in_range = (pattern >> width_target_r) == '0;
  assign collapse = in_range && shrink;
  assign half = (span == '0) ? '0 : SUM_W'(1) <<< (span - 1'b1);

  // mode change target, from L_NEXT in the serve cycle
  assign reset_write = i_writing ? mode_change_r : mode_change_now;
  assign reset_value = i_writing ? RESET_TABLES[mode_target_r][l_target_r][pattern]
                                 : RESET_TABLES[i_next_mode][i_next_l][pattern];

  always_comb begin
    for (int phase = 0; phase < PHASES; phase++) begin
      sum = '0;
      for (int j = 0; j < PAIRS; j++) begin
        if (2 * j < (1 << span)) sum = sum + SUM_W'($signed(pair_r[phase][j]));
      end
      mean = rep_t'((sum + half) >>> span);
      entry_nxt[phase] = reset_write ? reset_value[phase] : collapse ? mean : single_r[phase];
    end
  end

  // ===========================================================================
  // Write register
  // ===========================================================================

  logic     seq_valid_r;
  pattern_t seq_pattern_r;
  entry_t   seq_entry_r;
  logic     writes_left;

  assign writes_left = i_writing && !i_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_valid_r   <= 1'b0;
      seq_pattern_r <= '0;
      seq_entry_r   <= '0;
    end else begin
      seq_valid_r   <= (i_serve || writes_left) && !i_abandon;
      seq_pattern_r <= pattern;
      seq_entry_r   <= entry_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_mode_change_now = mode_change_now;
  assign o_mode_change     = mode_change_r;
  assign o_target_mode     = mode_target_r;
  assign o_target_l        = l_target_r;

  always_comb begin
    o_write         = '0;
    o_write.valid   = seq_valid_r;
    o_write.src     = SRC_SEQUENCER;
    o_write.pattern = seq_pattern_r;
    o_write.entry   = seq_entry_r;
  end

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

  a_writes_ascending :
  assert property (@(posedge i_clk) disable iff (in_reset)
      seq_valid_r && seq_pattern_r != pattern_t'(PATTERNS - 1) && !i_abandon
      |=> seq_valid_r && seq_pattern_r == $past(
      seq_pattern_r
  ) + 1'b1);

  a_first_write :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_serve && !i_abandon |=> seq_valid_r && seq_pattern_r == '0);

  a_writes_while_writing :
  assert property (@(posedge i_clk) disable iff (in_reset) seq_valid_r |-> i_writing);

  a_mode_change_writes_reset :
  assert property (@(posedge i_clk) disable iff (in_reset)
      seq_valid_r && mode_change_r
      |-> seq_entry_r == RESET_TABLES[mode_target_r][l_target_r][seq_pattern_r]);
`endif

endmodule
