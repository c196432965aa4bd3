// =============================================================================
// eru_table.sv : active and shadow representative table banks
// =============================================================================

module eru_table
  import eru_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,
    input  table_write_t        i_write,
    input  table_ctrl_t         i_ctrl,
    input  table_t              i_prefetch,
    // verilator lint_off UNUSEDSIGNAL
    input  train_result_t       i_result,
    // verilator lint_on UNUSEDSIGNAL
    output table_t        [1:0] o_banks,
    output epoch_t        [1:0] o_epochs,
    output table_info_t         o_info
);

  // ===========================================================================
  // Reset table and references
  // ===========================================================================

  localparam table_t RESET_TABLE = reset_table(MODE_NRZ, l_t'(L_MAX));
  localparam level_t RESET_LEVEL = reset_level(MODE_NRZ, l_t'(L_MAX));

  // ===========================================================================
  // Bank pointer and bank information
  // ===========================================================================

  logic               active_r;
  logic               active_nxt;
  logic               shadow;
  epoch_t       [1:0] epoch_r;
  epoch_t       [1:0] epoch_nxt;
  mode_t        [1:0] mode_r;
  mode_t        [1:0] mode_nxt;
  l_t           [1:0] l_r;
  l_t           [1:0] l_nxt;
  profile_tag_t [1:0] profile_r;
  profile_tag_t [1:0] profile_nxt;
  level_t       [1:0] level_r;
  level_t       [1:0] level_nxt;
  logic         [1:0] refined_r;
  logic         [1:0] refined_nxt;
  logic         [1:0] fitted_r;
  logic         [1:0] fitted_nxt;
  table_info_t        info_r;
  table_info_t        info_nxt;

  assign shadow = !active_r;

  always_comb begin
    active_nxt  = active_r;
    epoch_nxt   = epoch_r;
    mode_nxt    = mode_r;
    l_nxt       = l_r;
    profile_nxt = profile_r;
    level_nxt   = level_r;
    refined_nxt = refined_r;
    fitted_nxt  = fitted_r;
    if (i_ctrl.swap) begin
      active_nxt          = shadow;
      epoch_nxt[shadow]   = i_ctrl.epoch;
      mode_nxt[shadow]    = i_ctrl.mode;
      l_nxt[shadow]       = i_ctrl.l;
      profile_nxt[shadow] = i_ctrl.profile;
      level_nxt[shadow]   = i_ctrl.install ? i_result.level : i_ctrl.level;
      refined_nxt[shadow] = i_ctrl.refined;
      fitted_nxt[shadow]  = i_ctrl.fitted;
    end else if (i_ctrl.copy) begin
      epoch_nxt[shadow]   = epoch_r[active_r];
      mode_nxt[shadow]    = mode_r[active_r];
      l_nxt[shadow]       = l_r[active_r];
      profile_nxt[shadow] = profile_r[active_r];
      level_nxt[shadow]   = level_r[active_r];
      refined_nxt[shadow] = refined_r[active_r];
      fitted_nxt[shadow]  = fitted_r[active_r];
    end else if (i_ctrl.shadow_meta) begin
      mode_nxt[shadow]    = i_ctrl.mode;
      l_nxt[shadow]       = i_ctrl.l;
      profile_nxt[shadow] = i_ctrl.profile;
      level_nxt[shadow]   = i_ctrl.level;
      fitted_nxt[shadow]  = 1'b0;
    end

    // A switch without a swap clears both bits, also over a copy or a LOAD's
    // metadata write in the same cycle.
    if (!i_ctrl.swap && !i_ctrl.fitted) fitted_nxt = '0;
  end

  // The bank information that every unit reads leaves from registers of its
  // own, loaded from the next state, so that it reads as before and its
  // wide fanout starts at a flop.
  always_comb begin
    info_nxt.bank           = active_nxt;
    info_nxt.active_epoch   = epoch_nxt[active_nxt];
    info_nxt.active_mode    = mode_nxt[active_nxt];
    info_nxt.active_l       = l_nxt[active_nxt];
    info_nxt.shadow_epoch   = epoch_nxt[!active_nxt];
    info_nxt.shadow_mode    = mode_nxt[!active_nxt];
    info_nxt.shadow_l       = l_nxt[!active_nxt];
    info_nxt.active_profile = profile_nxt[active_nxt];
    info_nxt.active_level   = level_nxt[active_nxt];
    info_nxt.active_refined = refined_nxt[active_nxt];
    info_nxt.shadow_profile = profile_nxt[!active_nxt];
    info_nxt.shadow_level   = level_nxt[!active_nxt];
    info_nxt.shadow_refined = refined_nxt[!active_nxt];
    info_nxt.active_fitted  = fitted_nxt[active_nxt];
    info_nxt.shadow_fitted  = fitted_nxt[!active_nxt];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      epoch_r <= '0;
      mode_r <= {2{MODE_NRZ}};
      l_r <= {2{l_t'(L_MAX)}};
      profile_r <= '0;
      level_r <= {2{RESET_LEVEL}};
      refined_r <= '0;
      fitted_r <= '0;
      info_r <= '{
          bank: 1'b0,
          active_epoch: '0,
          active_mode: MODE_NRZ,
          active_l: l_t'(L_MAX),
          shadow_epoch: '0,
          shadow_mode: MODE_NRZ,
          shadow_l: l_t'(L_MAX),
          active_profile: '0,
          active_level: RESET_LEVEL,
          active_refined: 1'b0,
          active_fitted: 1'b0,
          shadow_profile: '0,
          shadow_level: RESET_LEVEL,
          shadow_refined: 1'b0,
          shadow_fitted: 1'b0
      };
    end else begin
      active_r  <= active_nxt;
      epoch_r   <= epoch_nxt;
      mode_r    <= mode_nxt;
      l_r       <= l_nxt;
      profile_r <= profile_nxt;
      level_r   <= level_nxt;
      refined_r <= refined_nxt;
      fitted_r  <= fitted_nxt;
      info_r    <= info_nxt;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  // A write in the swap cycle still lands in the bank that was the shadow
  // before the swap, because both use the pointer of the current cycle. A
  // prefetch or install load in that cycle replaces the whole bank, port
  // write included.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic   bank_clk;
    logic   bank_enable;
    logic   copy_in;
    logic   prefetch_in;
    logic   install_in;
    logic   write_in;
    table_t installed;
    table_t entries_r;

    assign copy_in     = i_ctrl.copy && (shadow == 1'(bank));
    assign prefetch_in = i_ctrl.swap && i_ctrl.prefetch && (shadow == 1'(bank));
    assign install_in  = i_ctrl.swap && i_ctrl.install && (shadow == 1'(bank));
    assign write_in    = i_write.valid && (shadow == 1'(bank));
    assign bank_enable = !i_rst_n || copy_in || prefetch_in || install_in || write_in;

    // training result over the other bank's entries, which are active
    // whenever this bank takes it
    always_comb begin
      for (int pattern = 0; pattern < PATTERNS; pattern++) begin
        installed[pattern] = i_result.counted[pattern] ? i_result.entries[pattern]
            : o_banks[1-bank][pattern];
      end
    end

    eru_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_enable (bank_enable),
        .i_test_en(i_test_en),
        .o_gclk   (bank_clk)
    );

    always_ff @(posedge bank_clk) begin
      if (!i_rst_n) entries_r <= RESET_TABLE;
      else if (copy_in) entries_r <= o_banks[1-bank];
      else if (prefetch_in) entries_r <= i_prefetch;
      else if (install_in) entries_r <= installed;
      else if (write_in) entries_r[i_write.pattern] <= i_write.entry;
    end

    assign o_banks[bank] = entries_r;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_epochs = epoch_r;

  assign o_info   = info_r;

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

  a_info_registered :
  assert property (disable iff (in_reset)
      o_info == {
        active_r,
        epoch_r[active_r],
        mode_r[active_r],
        l_r[active_r],
        profile_r[active_r],
        level_r[active_r],
        refined_r[active_r],
        fitted_r[active_r],
        epoch_r[shadow],
        mode_r[shadow],
        l_r[shadow],
        profile_r[shadow],
        level_r[shadow],
        refined_r[shadow],
        fitted_r[shadow]
      });

  a_swap_copy_exclusive :
  assert property (disable iff (in_reset) !(i_ctrl.swap && i_ctrl.copy));

  a_write_copy_exclusive :
  assert property (disable iff (in_reset) !(i_write.valid && i_ctrl.copy));

  // verilog_format: off
  a_control_known :
  assert property (disable iff (in_reset)
      !$isunknown({i_write.valid, i_ctrl.swap, i_ctrl.prefetch, i_ctrl.install, i_ctrl.copy,
          i_ctrl.shadow_meta, i_ctrl.fitted}));

  a_shadow_meta_alone :
  assert property (disable iff (in_reset) i_ctrl.shadow_meta |-> !i_ctrl.swap && !i_ctrl.copy);

  a_shadow_meta :
  assert property (disable iff (in_reset)
      i_ctrl.shadow_meta |=>
          {mode_r[!active_r], l_r[!active_r], profile_r[!active_r], level_r[!active_r]} ==
              $past({i_ctrl.mode, i_ctrl.l, i_ctrl.profile, i_ctrl.level}) &&
          epoch_r == $past(epoch_r) && active_r == $past(active_r));

  a_prefetch_with_swap :
  assert property (disable iff (in_reset) i_ctrl.prefetch |-> i_ctrl.swap);

  a_prefetch_known :
  assert property (disable iff (in_reset) i_ctrl.prefetch |-> !$isunknown(i_prefetch));

  a_write_known :
  assert property (disable iff (in_reset) i_write.valid |-> !$isunknown(i_write));

  a_swap_l_range :
  assert property (disable iff (in_reset) i_ctrl.swap |-> l_allowed(i_ctrl.mode, i_ctrl.l));

  a_shadow_meta_l_range :
  assert property (disable iff (in_reset) i_ctrl.shadow_meta |-> l_allowed(i_ctrl.mode, i_ctrl.l));

  a_swap_toggles :
  assert property (disable iff (in_reset) i_ctrl.swap |=> active_r != $past(active_r));

  a_swap_epoch :
  assert property (disable iff (in_reset) i_ctrl.swap |=> epoch_r[active_r] == $past(i_ctrl.epoch));

  a_swap_mode :
  assert property (disable iff (in_reset)
      i_ctrl.swap |=> mode_r[active_r] == $past(i_ctrl.mode) && l_r[active_r] == $past(i_ctrl.l));

  a_swap_profile :
  assert property (disable iff (in_reset)
      i_ctrl.swap |=> profile_r[active_r] == $past(i_ctrl.profile) &&
                      level_r[active_r] == $past(i_ctrl.install ? i_result.level : i_ctrl.level));

  a_prefetch_entries :
  assert property (disable iff (in_reset)
      i_ctrl.swap && i_ctrl.prefetch |=> o_banks[active_r] == $past(i_prefetch));

  a_copy_entries :
  assert property (disable iff (in_reset) i_ctrl.copy |=> o_banks[0] == o_banks[1]);

  a_copy_info :
  assert property (disable iff (in_reset)
      i_ctrl.copy |=> {epoch_r[0], mode_r[0], l_r[0], profile_r[0], level_r[0], refined_r[0],
                       fitted_r[0]} ==
                      {epoch_r[1], mode_r[1], l_r[1], profile_r[1], level_r[1], refined_r[1],
                       fitted_r[1]});

  // The refined bit of the active bank changes only at a swap, to the
  // sequencer's value, and reset clears both.
  a_swap_refined :
  assert property (disable iff (in_reset)
      i_ctrl.swap |=> refined_r[active_r] == $past(i_ctrl.refined));

  a_refined_held :
  assert property (disable iff (in_reset)
      !i_ctrl.swap |=> o_info.active_refined == $past(o_info.active_refined));

  a_shadow_meta_refined :
  assert property (disable iff (in_reset) i_ctrl.shadow_meta |=> $stable(refined_r));

  a_reset_refined :
  assert property (!i_rst_n |=> refined_r == '0 && !o_info.active_refined && !o_info.shadow_refined);

  // training install: counted patterns from the result, the others from
  // the outgoing active bank, every pattern from 2^P up among them
  table_t install_expected;

  always_comb begin
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      install_expected[pattern] = i_result.counted[pattern] ? i_result.entries[pattern]
          : o_banks[active_r][pattern];
    end
  end

  a_install_alone :
  assert property (disable iff (in_reset)
      i_ctrl.install |-> i_ctrl.swap && !i_ctrl.prefetch && i_result.valid);

  a_install_mode :
  assert property (disable iff (in_reset)
      i_ctrl.install |-> i_result.mode == mode_r[active_r] && i_result.l == l_r[active_r]
                         && i_ctrl.mode == mode_r[active_r] && i_ctrl.l == l_r[active_r]);

  a_install_entries :
  assert property (disable iff (in_reset)
      i_ctrl.swap && i_ctrl.install |=> o_banks[active_r] == $past(install_expected));

  a_install_counted :
  assert property (disable iff (in_reset)
      i_ctrl.install |-> (i_result.counted >> (2 ** int'(pattern_width(i_result.mode, i_result.l))))
                          == '0);

  a_install_known :
  assert property (disable iff (in_reset) i_ctrl.install |-> !$isunknown(i_result));

  // fitted bits: set by the swap to the sequencer's value, both cleared by
  // a zero without a swap, the shadow's cleared by a profile LOAD
  a_swap_fitted :
  assert property (disable iff (in_reset)
      i_ctrl.swap |=> fitted_r[active_r] == $past(i_ctrl.fitted));

  a_fitted_cleared :
  assert property (disable iff (in_reset) !i_ctrl.swap && !i_ctrl.fitted |=> fitted_r == '0);

  a_fitted_held :
  assert property (disable iff (in_reset)
      !i_ctrl.swap && !i_ctrl.copy && !i_ctrl.shadow_meta && i_ctrl.fitted |=> $stable(fitted_r));

  a_active_fitted_no_swap :
  assert property (disable iff (in_reset)
      !i_ctrl.swap && i_ctrl.fitted |=> o_info.active_fitted == $past(o_info.active_fitted));

  a_shadow_meta_fitted :
  assert property (disable iff (in_reset) i_ctrl.shadow_meta |=> !fitted_r[!active_r]);

  a_reset_fitted :
  assert property (!i_rst_n |=> fitted_r == '0 && !o_info.active_fitted && !o_info.shadow_fitted);
  // verilog_format: on

`endif

endmodule
