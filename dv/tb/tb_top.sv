// =============================================================================
// tb_top.sv : full-size equalizer testbench
// =============================================================================

module tb_top;

  import eru_pkg::*;
  import tb_pkg::*;
  import tb_env_pkg::*;

  localparam int CLK_HALF = 1286;  // ps, 388.8 MHz
  localparam longint REPLAY_BUDGET = 2_000_000;
  localparam longint REGS_BUDGET = 40_000;
  localparam longint OPS_BUDGET = 40_000;
  localparam longint RESET_BUDGET = 20_000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic clk;

  tb_if bus (.clk(clk));

  eru_top u_dut (
      .i_clk               (clk),
      .i_rst_n             (bus.rst_n),
      .i_test_en           (1'b0),
      .i_adc_valid         (bus.adc_valid),
      .i_adc_los           (bus.adc_los),
      .i_adc_burst         (bus.adc_burst),
      .i_burst_next_valid  (bus.burst_next_valid),
      .i_burst_next_profile(bus.burst_next_profile),
      .i_adc_data          (bus.adc_data),
      .o_dec_valid         (bus.dec_valid),
      .o_dec_squelch       (bus.dec_squelch),
      .o_dec_burst         (bus.dec_burst),
      .o_dec_epoch         (bus.dec_epoch),
      .o_dec_data          (bus.dec_data),
      .i_psel              (bus.psel),
      .i_penable           (bus.penable),
      .i_pwrite            (bus.pwrite),
      .i_paddr             (bus.paddr),
      .i_pwdata            (bus.pwdata),
      .i_pstrb             (bus.pstrb),
      .i_pprot             (bus.pprot),
      .o_pready            (bus.pready),
      .o_prdata            (bus.prdata),
      .o_pslverr           (bus.pslverr),
      .o_irq               (bus.irq)
  );

  tb_apb_checker u_checker (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_psel       (bus.psel),
      .i_penable    (bus.penable),
      .i_pwrite     (bus.pwrite),
      .i_paddr      (bus.paddr),
      .i_pwdata     (bus.pwdata),
      .i_pstrb      (bus.pstrb),
      .i_pready     (bus.pready),
      .i_prdata     (bus.prdata),
      .i_pslverr    (bus.pslverr),
      .i_irq        (bus.irq),
      .i_dec_valid  (bus.dec_valid),
      .i_dec_squelch(bus.dec_squelch),
      .i_dec_burst  (bus.dec_burst),
      .i_dec_epoch  (bus.dec_epoch),
      .i_dec_data   (bus.dec_data)
  );

  tb_cover u_cover (
      .i_clk               (clk),
      .i_rst_n             (bus.rst_n),
      .i_psel              (bus.psel),
      .i_penable           (bus.penable),
      .i_pwrite            (bus.pwrite),
      .i_paddr             (bus.paddr),
      .i_pwdata            (bus.pwdata),
      .i_pready            (bus.pready),
      .i_prdata            (bus.prdata),
      .i_pslverr           (bus.pslverr),
      .i_adc_valid         (bus.adc_valid),
      .i_adc_burst         (bus.adc_burst),
      .i_burst_next_valid  (bus.burst_next_valid),
      .i_burst_next_profile(bus.burst_next_profile)
  );

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  longint budget = 0;
  string  test_name = "";

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Every flop starts random, so assertions in the design and the testbench
  // are switched on only after the first clock edge that samples reset.
  initial begin
    $assertoff;
    do @(posedge clk); while (bus.rst_n !== 1'b0);
    @(negedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    if (budget > 0 && bus.cycle >= budget) begin
      $fatal(1, "watchdog: test %s ran past its budget of %0d cycles", test_name, budget);
    end
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================

  tb_base test;

  always @(negedge clk) if (test != null) test.traffic_step();

  always @(posedge clk) if (test != null) test.monitor_step();

  initial begin
    int unsigned seed;

    bus.rst_n = 1'b0;
    bus.adc_valid = 1'b0;
    bus.adc_los = 1'b0;
    bus.adc_burst = 1'b0;
    bus.burst_next_valid = 1'b0;
    bus.burst_next_profile = '0;
    bus.adc_data = '0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(seed);
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    $display("TEST %s seed=%0d", test_name, seed);

    case (test_name)
      "replay": begin
        tb_replay replay;
        replay = new(bus);
        test   = replay;
        budget = REPLAY_BUDGET;
      end
      "regs": begin
        tb_regs regs;
        regs   = new(bus);
        test   = regs;
        budget = REGS_BUDGET;
      end
      "ops": begin
        tb_ops ops;
        ops = new(bus);
        test = ops;
        budget = OPS_BUDGET;
      end
      "reset": begin
        tb_reset reset;
        reset  = new(bus);
        test   = reset;
        budget = RESET_BUDGET;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    test.run();
    $finish;
  end

endmodule
