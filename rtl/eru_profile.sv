// =============================================================================
// eru_profile.sv : burst profile store and prefetch bank
// =============================================================================

module eru_profile
  import eru_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                  i_cfg,
    input  logic                  i_announce_valid,
    input  profile_t              i_announce_profile,
    input  logic                  i_flag,
    input  logic                  i_switch,
    input  logic                  i_save,
    input  logic                  i_save_valid,
    input  profile_cmd_t          i_cmd,
    input  table_t          [1:0] i_banks,
    input  table_info_t           i_table_info,
    // verilator lint_on UNUSEDSIGNAL
    output profile_tag_t          o_burst_profile,
    output table_t                o_prefetch,
    output profile_status_t       o_status,
    output table_write_t          o_write,
    output logic                  o_done
);

  assign o_burst_profile = '0;
  assign o_prefetch      = '0;
  assign o_status        = '0;
  assign o_write         = '0;
  assign o_done          = 1'b0;

endmodule
