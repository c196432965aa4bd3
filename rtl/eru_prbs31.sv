// =============================================================================
// eru_prbs31.sv : parallel PRBS31 predictor and error counter
// =============================================================================

module eru_prbs31
  import eru_pkg::*;
#(
    parameter int WIDTH   = SYMBOLS,
    parameter int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [ PRBS_W-1:0] i_history,
    input  logic [  WIDTH-1:0] i_bits,
    output logic [  WIDTH-1:0] o_predicted,
    output logic [ PRBS_W-1:0] o_history,
    output logic [COUNT_W-1:0] o_errors,
    output logic [COUNT_W-1:0] o_ones
);

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Bit i of the sequence is t(n - 31 + i), so the history fills bits 0 to 30
  // and t(n) = t(n-31) ^ t(n-28) gives every later bit. Each bit is a fixed
  // XOR of history bits, so the masks are worked out at elaboration and every
  // output is one balanced XOR tree.
  localparam int TAP = 3;
  localparam int SEQUENCE_W = PRBS_W + WIDTH;

  typedef logic [SEQUENCE_W-1:0][PRBS_W-1:0] masks_t;

  function automatic masks_t history_masks();
    masks_t masks;
    for (int i = 0; i < PRBS_W; i++) masks[i] = PRBS_W'(1) << i;
    for (int i = PRBS_W; i < SEQUENCE_W; i++) masks[i] = masks[i-PRBS_W] ^ masks[i-PRBS_W+TAP];
    return masks;
  endfunction

  localparam masks_t MASKS = history_masks();

  for (genvar k = 0; k < WIDTH; k++) begin : g_predicted
    assign o_predicted[k] = ^(i_history & MASKS[PRBS_W+k]);
  end

  for (genvar k = 0; k < PRBS_W; k++) begin : g_history
    assign o_history[k] = ^(i_history & MASKS[WIDTH+k]);
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  assign o_errors = COUNT_W'($countones(o_predicted ^ i_bits));
  assign o_ones   = COUNT_W'($countones(i_bits));

endmodule
