// =============================================================================
// tb_gate_reset.sv : top netlist leaves reset from unknown state
// =============================================================================

module tb_gate_reset;

  import eru_pkg::*;

  localparam int CLK_HALF = 1286;  // ps, 388.8 MHz
  localparam int RESET_EDGES = 1;
  localparam int IDLE_CYCLES = 128;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            adc_valid;
  logic                            adc_los;
  logic     [SAMPLES*SAMPLE_W-1:0] adc_data;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic     [      APB_ADDR_W-1:0] paddr;
  logic     [      APB_DATA_W-1:0] pwdata;
  logic     [    APB_DATA_W/8-1:0] pstrb;
  logic     [                 2:0] pprot;

  logic                            dec_valid;
  logic                            dec_squelch;
  epoch_t                          dec_epoch;
  logic     [         SYMBOLS-1:0] dec_data;
  logic                            pready;
  logic     [      APB_DATA_W-1:0] prdata;
  logic                            pslverr;
  logic                            irq;
  logic                            adc_burst;
  logic                            burst_next_valid;
  profile_t                        burst_next_profile;
  logic                            dec_burst;

  eru_top u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_test_en           (1'b0),
      .i_adc_valid         (adc_valid),
      .i_adc_los           (adc_los),
      .i_adc_burst         (adc_burst),
      .i_adc_data          (adc_data),
      .i_burst_next_valid  (burst_next_valid),
      .i_burst_next_profile(burst_next_profile),
      .o_dec_valid         (dec_valid),
      .o_dec_squelch       (dec_squelch),
      .o_dec_burst         (dec_burst),
      .o_dec_epoch         (dec_epoch),
      .o_dec_data          (dec_data),
      .i_psel              (psel),
      .i_penable           (penable),
      .i_pwrite            (pwrite),
      .i_paddr             (paddr),
      .i_pwdata            (pwdata),
      .i_pstrb             (pstrb),
      .i_pprot             (pprot),
      .o_pready            (pready),
      .o_prdata            (prdata),
      .o_pslverr           (pslverr),
      .o_irq               (irq)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;

  task automatic check_known(string phase, int cycle);
    logic [6+EPOCH_W-1:0] control;
    control = {dec_valid, dec_squelch, dec_burst, dec_epoch, pready, pslverr, irq};
    if ($isunknown(control)) begin
      errors++;
      $display(
          "ERROR %s cycle %0d: control output unknown: o_dec_valid=%b o_dec_squelch=%b o_dec_burst=%b o_dec_epoch=%b",
          phase, cycle, dec_valid, dec_squelch, dec_burst, dec_epoch,
          " o_pready=%b o_pslverr=%b o_irq=%b", pready, pslverr, irq);
    end
  endtask

  task automatic check_reset_values(int cycle);
    if (pready !== 1'b0 || dec_valid !== 1'b0 || irq !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
      errors++;
      $display(
          "ERROR reset cycle %0d: o_pready=%b o_dec_valid=%b o_irq=%b o_pslverr=%b o_prdata=%h",
          cycle, pready, dec_valid, irq, pslverr, prdata);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Every register of the netlist starts unknown. Data and address inputs
  // stay unknown while reset is low, and only the APB select and enable are
  // held low there, as APB4 asks of a bus in reset.
  initial begin
    rst_n              = 1'b0;
    psel               = 1'b0;
    penable            = 1'b0;
    adc_valid          = 1'bx;
    adc_los            = 1'bx;
    adc_burst          = 1'bx;
    burst_next_valid   = 1'bx;
    burst_next_profile = 'x;
    adc_data           = 'x;
    pwrite             = 1'bx;
    paddr              = 'x;
    pwdata             = 'x;
    pstrb              = 'x;
    pprot              = 'x;

    // A netlist that starts known would make this test pass for nothing.
    #(CLK_HALF / 2);
    if (!$isunknown({dec_valid, dec_squelch, dec_epoch, pready, pslverr, irq})) begin
      errors++;
      $display(
          "ERROR control outputs known before the first clock edge, so the run does not start from X");
    end

    // reset edges, checked in the cycle after each
    for (int edge_count = 1; edge_count <= RESET_EDGES; edge_count++) begin
      @(negedge clk);
      check_known("reset", edge_count);
      check_reset_values(edge_count);
    end

    // idle after reset
    rst_n              = 1'b1;
    adc_valid          = 1'b0;
    adc_los            = 1'b0;
    adc_burst          = 1'b0;
    burst_next_valid   = 1'b0;
    burst_next_profile = '0;
    adc_data           = '0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pstrb              = '0;
    pprot              = '0;
    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("idle", cycle);
      if (dec_valid !== 1'b0) begin
        errors++;
        $display("ERROR idle cycle %0d: o_dec_valid=%b with ENABLE at its reset value", cycle,
                 dec_valid);
      end
    end

    if (errors == 0) begin
      $display("PASS tb_gate_reset reset_edges=%0d idle_cycles=%0d", RESET_EDGES, IDLE_CYCLES);
    end else begin
      $display("FAIL tb_gate_reset errors=%0d", errors);
    end
    $finish;
  end

endmodule
