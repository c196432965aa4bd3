// =============================================================================
// egress_bind_top.sv : egress check bound into the top level
// =============================================================================

bind eru_top egress_check #(
    .CHAIN(1'b1)
) u_egress_check (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n_r),
    .i_accept     (word_valid),
    .i_accept_flag(word_flags.flagged),
    .i_held       (u_window.held_r),
    .i_seq        (u_window.seq_r),
    .i_release_tag(window_tag),
    .i_dec_valid  (o_dec_valid),
    .i_dec_squelch(o_dec_squelch),
    .i_dec_burst  (o_dec_burst),
    .i_dec_epoch  (o_dec_epoch),
    .i_tap        (tap)
);
