// =============================================================================
// egress_bind_window.sv : egress check bound into the window
// =============================================================================

bind eru_window egress_check u_egress_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_accept     (i_valid),
    .i_accept_flag(i_flags.flagged),
    .i_held       (held_r),
    .i_seq        (seq_r),
    .i_release_tag(o_tag),
    .i_dec_valid  (1'b0),
    .i_dec_squelch(1'b0),
    .i_dec_burst  (1'b0),
    .i_dec_epoch  ('0),
    .i_tap        ('0)
);
