// =============================================================================
// eru_window.sv : word overlap buffer, block forming and word tag
// =============================================================================

module eru_window
  import eru_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_valid,
    input  sample_t         [SAMPLES-1:0]                 i_samples,
    input  word_flags_t                                   i_flags,
    input  logic                                          i_flush,
    // verilator lint_off UNUSEDSIGNAL
    // The shadow bank fields are not stamped on words.
    input  table_info_t                                   i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                          i_acquired,
    input  profile_tag_t                                  i_burst_profile,
    output symbol_samples_t [ BLOCKS-1:0][BLOCK_SPAN-1:0] o_blocks,
    output word_tag_t                                     o_tag
);

  localparam int AGE_W = $clog2(HOLD_MAX + 1);

  // ===========================================================================
  // Held word
  // ===========================================================================

  symbol_samples_t [SYMBOLS-1:0] in_symbols;
  symbol_samples_t [SYMBOLS-1:0] word_r;
  word_flags_t                   word_flags_r;
  logic                          held_r;
  logic            [  AGE_W-1:0] age_r;
  symbol_samples_t [   HEAD-1:0] head_r;
  logic                          head_los_r;
  logic                          head_stuck_r;
  seq_t                          seq_r;
  profile_tag_t                  burst_profile_r;
  profile_tag_t                  in_profile;

  logic                          release_normal;
  logic                          release_limit;
  logic                          release_flush;
  logic                          release_word;
  logic                          limit_r;

  assign in_symbols     = i_samples;

  // release rules
  assign release_normal = held_r & i_valid;
  assign release_limit  = held_r & ~i_valid & (age_r == AGE_W'(HOLD_MAX));
  assign release_flush  = held_r & i_flush;
  assign release_word   = release_normal | release_limit | release_flush;

  // Profile of the burst each word belongs to. A flag latches its burst's
  // profile in its arrival cycle. A word accepted outside burst mode ends the
  // burst, so the words after ENABLE rises have no profile until a flag.
  always_comb begin
    in_profile = burst_profile_r;
    if (burst_flag(i_flags)) in_profile = i_burst_profile;
    if (!i_flags.burst_mode) in_profile = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_profile_r <= '0;
    end else if (i_valid) begin
      burst_profile_r <= in_profile;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= 1'b0;
      age_r        <= '0;
      word_flags_r <= '0;
      head_los_r   <= 1'b0;
      head_stuck_r <= 1'b0;
      seq_r        <= '0;
      limit_r      <= 1'b0;
    end else begin
      if (i_valid) begin
        held_r       <= 1'b1;
        age_r        <= '0;
        word_flags_r <= i_flags;
        head_los_r   <= ~i_flags.start & word_flags_r.los;
        head_stuck_r <= ~i_flags.start & word_flags_r.stuck;
      end else if (release_word) begin
        held_r <= 1'b0;
      end else if (held_r) begin
        age_r <= age_r + 1'b1;
      end
      // A flush in the hold-limit cycle counts as a hold-limit release.
      if (release_word) begin
        seq_r   <= seq_r + 1'b1;
        limit_r <= release_limit;
      end
    end
  end

  // A word released at the hold limit stays in word_r, so it still becomes
  // the head of the next word. A start word has no head.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      word_r <= in_symbols;
      head_r <= i_flags.start ? '0 : word_r[SYMBOLS-1-:HEAD];
    end
  end

  // ===========================================================================
  // Span and word tag
  // ===========================================================================

  logic                            tail_present;
  symbol_samples_t [     HEAD-1:0] tail;
  symbol_samples_t [WORD_SPAN-1:0] span;
  symbol_samples_t [WORD_SPAN-1:0] placed;
  logic                            pam4;
  logic            [ SYMBOL_W-1:0] tap_pos;
  logic            [ SYMBOL_W-2:0] pam4_tap;
  squelch_t                        squelch;
  word_tag_t                       tag_nxt;

  // A start word arriving as successor opens a new stream, so it is no tail.
  assign tail_present = release_normal & ~i_flags.start;
  assign tail         = tail_present ? in_symbols[HEAD-1:0] : '0;
  assign span         = {tail, word_r, head_r};
  assign pam4         = i_table_info.active_mode == MODE_PAM4;

  // A PAM4 word moves phase 0 of every odd position into phase 1 of the even
  // position below it, where the low symbol unit of the step reads both
  // samples of its PAM4 symbol. Odd positions are left as they are.
  always_comb begin
    placed = span;
    for (int position = 0; position < WORD_SPAN; position += 2) begin
      if (pam4) placed[position][1] = span[position+1][0];
    end
  end

  // Tap bit position, T in NRZ and 2T + 1 for PAM4 symbol T
  assign pam4_tap = seq_r[SYMBOL_W-2:0];
  assign tap_pos  = pam4 ? {pam4_tap, 1'b1} : seq_r[SYMBOL_W-1:0];

  // In burst mode the neighbours' LOS and stuck flags are not looked at,
  // and the bank must hold the word's burst profile.
  logic burst_word;
  logic profile_held;

  assign burst_word   = word_flags_r.burst_mode;
  assign profile_held = burst_profile_r.valid & (burst_profile_r == i_table_info.active_profile);

  always_comb begin
    squelch.absent = word_flags_r.start | ~tail_present;
    squelch.los = word_flags_r.los | (~burst_word & (head_los_r | (tail_present & i_flags.los)));
    squelch.stuck = word_flags_r.stuck |
        (~burst_word & (head_stuck_r | (tail_present & i_flags.stuck)));
    squelch.holdoff = word_flags_r.holdoff;
    squelch.acquire = ~i_acquired;
    squelch.profile = burst_word & ~profile_held;
  end

  always_comb begin
    tag_nxt             = '0;
    tag_nxt.valid       = 1'b1;
    tag_nxt.bank        = i_table_info.bank;
    tag_nxt.epoch       = i_table_info.active_epoch;
    tag_nxt.mode        = i_table_info.active_mode;
    tag_nxt.l           = i_table_info.active_l;
    tag_nxt.profile     = i_table_info.active_profile;
    tag_nxt.fitted      = i_table_info.active_fitted;
    tag_nxt.flagged     = word_flags_r.flagged;
    tag_nxt.burst_mode  = word_flags_r.burst_mode;
    tag_nxt.squelch     = squelch;
    tag_nxt.tap_pos     = tap_pos;
    tag_nxt.tap_unused  = limit_r & (tap_pos < SYMBOL_W'(L_MAX));
    tag_nxt.last        = tail_present & (i_flags.los | burst_flag(i_flags));
    tag_nxt.tap_samples = word_r[seq_r[SYMBOL_W-1:0]];
    if (pam4) begin
      tag_nxt.tap_samples[0] = word_r[{pam4_tap, 1'b0}][0];
      tag_nxt.tap_samples[1] = word_r[{pam4_tap, 1'b1}][0];
    end
    tag_nxt.seq = seq_r;
  end

  // ===========================================================================
  // Release register
  // ===========================================================================

  logic                                         release_valid_r;
  word_tag_t                                    tag_r;
  symbol_samples_t [BLOCKS-1:0][BLOCK_SPAN-1:0] blocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= release_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_word) begin
      tag_r <= tag_nxt;
      for (int block = 0; block < BLOCKS; block++) begin
        blocks_r[block] <= placed[block*BLOCK_SYMBOLS+:BLOCK_SPAN];
      end
    end
  end

  always_comb begin
    o_tag       = tag_r;
    o_tag.valid = release_valid_r;
  end

  assign o_blocks = blocks_r;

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

  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) held_r |-> age_r <= AGE_W'(HOLD_MAX));

  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (in_reset) !(i_valid && i_flush));

  // a new stream starts only after the held word has left
  a_start_empty :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid && i_flags.start |-> !held_r);

  a_capture :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid |=> held_r && age_r == '0);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (in_reset) release_word |-> held_r);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_word && !i_valid |=> !held_r && o_tag.valid);

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_word |=> o_tag.valid && o_tag.seq == $past(
      seq_r
  ) && seq_r == $past(
      seq_r
  ) + 1'b1);

  a_tap_unused_after_limit :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_word |=> o_tag.tap_unused == ($past(
      limit_r
  ) && o_tag.tap_pos < SYMBOL_W'(L_MAX)));

  // Expected tap of a word by its mode and release number
  function automatic logic [SYMBOL_W-1:0] tap_of(mode_t mode, seq_t seq);
    return (mode == MODE_PAM4) ? SYMBOL_W'(2 * (int'(seq) % (SYMBOLS / 2)) + 1)
        : SYMBOL_W'(int'(seq) % SYMBOLS);
  endfunction

  symbol_samples_t expected_samples;
  logic            placed_pairs;

  always_comb begin
    int position;
    position         = int'(tap_of(i_table_info.active_mode, seq_r));
    expected_samples = word_r[position];
    if (pam4) begin
      expected_samples[0] = word_r[position-1][0];
      expected_samples[1] = word_r[position][0];
    end
  end

  always_comb begin
    placed_pairs = 1'b1;
    for (int block = 0; block < BLOCKS; block++) begin
      for (int position = 0; position < BLOCK_SPAN; position += 2) begin
        if (o_blocks[block][position][1] != o_blocks[block][position+1][0]) placed_pairs = 1'b0;
      end
    end
  end

  a_table_stamp :
  assert property (@(posedge i_clk) disable iff (in_reset) release_word |=> o_tag.mode == $past(
      i_table_info.active_mode
  ) && o_tag.l == $past(
      i_table_info.active_l
  ) && o_tag.epoch == $past(
      i_table_info.active_epoch
  ) && o_tag.bank == $past(
      i_table_info.bank
  ) && o_tag.profile == $past(
      i_table_info.active_profile
  ) && o_tag.fitted == $past(
      i_table_info.active_fitted
  ));

  a_tap_position :
  assert property (@(posedge i_clk) disable iff (in_reset) release_word |=> o_tag.tap_pos == tap_of(
      o_tag.mode, o_tag.seq
  ));

  a_tap_samples :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_word |=> o_tag.tap_samples == $past(
      expected_samples
  ));

  a_pam4_placement :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tag.valid && o_tag.mode == MODE_PAM4 |-> placed_pairs);

  a_idle_no_release :
  assert property (@(posedge i_clk) disable iff (in_reset) !release_word |=> !o_tag.valid);

  // burst flag, burst mode and profile squelch of the released word
  profile_tag_t released_profile_r;
  word_flags_t  released_flags_r;

  always_ff @(posedge i_clk) begin
    if (release_word) begin
      released_profile_r <= burst_profile_r;
      released_flags_r   <= word_flags_r;
    end
  end

  a_flag_with_word :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tag.valid |-> o_tag.flagged == released_flags_r.flagged
      && o_tag.burst_mode == released_flags_r.burst_mode);

  a_profile_squelch :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tag.valid |-> o_tag.squelch.profile == (o_tag.burst_mode
      && !(released_profile_r.valid && released_profile_r == o_tag.profile)));

  a_burst_own_flags :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tag.valid && o_tag.burst_mode |-> o_tag.squelch.los == released_flags_r.los
      && o_tag.squelch.stuck == released_flags_r.stuck);

  a_own_holdoff_and_start :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_tag.valid |-> o_tag.squelch.holdoff == released_flags_r.holdoff
      && (!released_flags_r.start || o_tag.squelch.absent));

  a_flag_latches_profile :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid && burst_flag(
      i_flags
  ) |=> burst_profile_r == $past(
      i_burst_profile
  ));

  a_limit_absent :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_limit || release_flush |=> o_tag.squelch.absent);

  // last word of a burst: only a present successor marks it
  a_last_needs_successor :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_word && !(release_normal && !i_flags.start) |=> !o_tag.last);

  a_last_mark :
  assert property (@(posedge i_clk) disable iff (in_reset)
      release_normal && !i_flags.start |=> o_tag.last == $past(
      i_flags.los || (i_flags.flagged && i_flags.burst_mode)
  ));

`endif

endmodule
