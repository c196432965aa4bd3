// =============================================================================
// egress_check.sv : every accepted word leaves once, in order
// =============================================================================

// Simulation form of the egress proof. Bound into the window, it checks that
// every accepted word is released once with the next sequence number and the
// burst flag it was accepted with. Bound into the top with CHAIN set, it also
// checks that every released word leaves a fixed time later with its own tag
// and burst flag, and that no other word or flag leaves.
module egress_check
  import eru_pkg::*;
#(
    parameter bit CHAIN = 1'b0,
    parameter int LAT   = BMU_LAT + TRELLIS_LAT + MERGE_LAT + EGRESS_LAT
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_accept,
    input logic      i_accept_flag,
    input logic      i_held,
    input seq_t      i_seq,
    input word_tag_t i_release_tag,
    input logic      i_dec_valid,
    input logic      i_dec_squelch,
    input logic      i_dec_burst,
    input epoch_t    i_dec_epoch,
    input tap_t      i_tap
);

  // Checks are also off at the edge that ends a reset of one cycle, where a
  // reset driven from a register already reads high. The formatter cannot
  // lay out a let declaration, so it is left alone.
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  // ===========================================================================
  // Window
  // ===========================================================================

  seq_t                accepted_r;
  seq_t                released_r;
  logic [2**SEQ_W-1:0] flag_by_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      released_r <= '0;
    end else begin
      if (i_accept) accepted_r <= accepted_r + 1'b1;
      if (i_release_tag.valid) released_r <= released_r + 1'b1;
    end
    if (i_accept) flag_by_seq_r[accepted_r] <= i_accept_flag;
  end

  a_accounted :
  assert property (@(posedge i_clk) disable iff (in_reset) accepted_r == i_seq + seq_t'(i_held));

  a_release_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_release_tag.valid |-> i_release_tag.seq == released_r);

  a_release_flag :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_release_tag.valid |-> i_release_tag.flagged == flag_by_seq_r[i_release_tag.seq]);

  // ===========================================================================
  // Release to output
  // ===========================================================================

  if (CHAIN) begin : g_chain
    seq_t left_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) left_r <= '0;
      else if (i_dec_valid) left_r <= left_r + 1'b1;
    end

    property p_leaves;
      word_tag_t tag;
      @(posedge i_clk) disable iff (in_reset) (i_release_tag.valid,
      tag = i_release_tag
      ) |-> ##LAT i_dec_valid && i_tap.tag == tag && i_dec_epoch == tag.epoch &&
          i_dec_squelch == |tag.squelch && i_dec_burst == tag.flagged;
    endproperty

    a_leaves :
    assert property (p_leaves);

    a_no_other :
    assert property (@(posedge i_clk) disable iff (in_reset) i_dec_valid |-> $past(
        i_release_tag.valid, LAT
    ));

    a_burst_alone :
    assert property (@(posedge i_clk) disable iff (in_reset) i_dec_burst |-> i_dec_valid);

    a_out_order :
    assert property (@(posedge i_clk) disable iff (in_reset) i_dec_valid |-> i_tap.tag.seq == left_r);
  end

endmodule
