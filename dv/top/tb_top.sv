module tb_top #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6
);
  import gq_tb_pkg::*;

  logic clk;
  initial clk = 0;
  always #1500 clk = ~clk;

  gq_tb_if tb (.clk(clk));

  // CYCLE COUNT AND WATCHDOG
  longint max_cycles = 5_000_000;
  initial tb.cycle = 0;
  always @(posedge clk) begin
    tb.cycle <= tb.cycle + 1;
    if (tb.cycle >= max_cycles) begin
      $display("ERROR cycle %0d: watchdog, +max_cycles=%0d reached", tb.cycle, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  wire [N_CAV-1:0] permit0;
  wire [N_CAV-1:0] permit1;
  wire [N_CAV-1:0] permit2;

  gq_top #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) dut (
      .clk          (clk),
      .rst_n        (tb.rst_n),
      .s_axis_tvalid(tb.s_axis_tvalid),
      .s_axis_tready(tb.s_axis_tready),
      .s_axis_tdata (tb.s_axis_tdata),
      .s_axis_tlast (tb.s_axis_tlast),
      .psel         (tb.psel),
      .penable      (tb.penable),
      .pwrite       (tb.pwrite),
      .paddr        (tb.paddr),
      .pwdata       (tb.pwdata),
      .pstrb        (tb.pstrb),
      .pprot        (tb.pprot),
      .prdata       (tb.prdata),
      .pready       (tb.pready),
      .pslverr      (tb.pslverr),
      .m_axi_awid   (tb.m_axi_awid),
      .m_axi_awaddr (tb.m_axi_awaddr),
      .m_axi_awlen  (tb.m_axi_awlen),
      .m_axi_awsize (tb.m_axi_awsize),
      .m_axi_awburst(tb.m_axi_awburst),
      .m_axi_awcache(tb.m_axi_awcache),
      .m_axi_awprot (tb.m_axi_awprot),
      .m_axi_awvalid(tb.m_axi_awvalid),
      .m_axi_awready(tb.m_axi_awready),
      .m_axi_wdata  (tb.m_axi_wdata),
      .m_axi_wstrb  (tb.m_axi_wstrb),
      .m_axi_wlast  (tb.m_axi_wlast),
      .m_axi_wvalid (tb.m_axi_wvalid),
      .m_axi_wready (tb.m_axi_wready),
      .m_axi_bid    (tb.m_axi_bid),
      .m_axi_bresp  (tb.m_axi_bresp),
      .m_axi_bvalid (tb.m_axi_bvalid),
      .m_axi_bready (tb.m_axi_bready),
      .tm_time      (tb.tm_time),
      .tm_tick      (tb.tm_tick),
      .permit0      (permit0),
      .permit1      (permit1),
      .permit2      (permit2),
      .permit_sum   (tb.permit_sum),
      .irq          (tb.irq)
  );

  // UPSET INJECTION
  gq_upset_if upset_bus ();

  gq_upset_agent #(
      .N_CAV   (N_CAV),
      .N_LAYERS(N_LAYERS)
  ) upset_agent (
      .bus(upset_bus)
  );

  assign tb.permit0 = 8'(permit0);
  assign tb.permit1 = 8'(permit1);
  assign tb.permit2 = 8'(permit2);

  // TEST DISPATCH
  initial begin
    string            test_name;
    int               seed;
    gq_env            env;
    gq_tests_seu_port tests;

    // Reset falls after time 0, so that the asynchronous reset sees an edge before the clock.
    tb.rst_n = 1;
    tb.first_cycle = 64'h4000_0000_0000_0000;
    #100 tb.rst_n = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    gq_log::vif = tb;
    gq_upset::vif = upset_bus;
    gq_log::verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) gq_log::fatal("no +test=<name> given");
    gq_log::info($sformatf("test %s on build %0d/%0d/%0d", test_name, N_CAV, N_CH, N_LAYERS));

    gq_regs::init();
    env = new(tb, N_CAV, N_CH, N_LAYERS);
    if (!env.load_image()) gq_log::fatal("weight set missing");
    env.start();
    tests = new(env);
    tests.run(test_name);

    env.sb.report();
    $display("%s", env.permits.latency_line());
    gq_log::info($sformatf(
                 "%0d cycles, %0d errors, %0d notes", tb.cycle, gq_log::errors, gq_log::notes));
    if (gq_log::errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  end
endmodule
