// =============================================================================
// tb_if.sv : signals between the testbench and the equalizer
// =============================================================================

interface tb_if
  import eru_pkg::*;
  import tb_pkg::*;
(
    input logic clk
);

  logic            rst_n;
  logic            adc_valid;
  logic            adc_los;
  logic            adc_burst;
  logic            burst_next_valid;
  profile_t        burst_next_profile;
  logic            dec_burst;
  adc_data_t       adc_data;
  logic            dec_valid;
  logic            dec_squelch;
  epoch_t          dec_epoch;
  dec_data_t       dec_data;
  logic            psel;
  logic            penable;
  logic            pwrite;
  addr_t           paddr;
  data_t           pwdata;
  logic      [3:0] pstrb;
  logic      [2:0] pprot;
  logic            pready;
  data_t           prdata;
  logic            pslverr;
  logic            irq;

  // Reads as the index of the current cycle at a falling edge and as the
  // index of the ending cycle at a rising edge.
  longint          cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
