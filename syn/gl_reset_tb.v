`timescale 1ns / 10ps

module gl_reset_tb;

  parameter N_CAV = 1;
  parameter RESET_CYCLES = 8;
  parameter RUN_CYCLES = 3000;  // past the SRAM init pass and two ticks
  parameter TICK_CYCLES = 1332;

  // PORTS
  reg              clk;
  reg              rst_n;
  reg              s_axis_tvalid;
  reg  [     63:0] s_axis_tdata;
  reg              s_axis_tlast;
  reg              psel;
  reg              penable;
  reg              pwrite;
  reg  [     11:0] paddr;
  reg  [     31:0] pwdata;
  reg  [      3:0] pstrb;
  reg  [      2:0] pprot;
  reg              m_axi_awready;
  reg              m_axi_wready;
  reg  [      3:0] m_axi_bid;
  reg  [      1:0] m_axi_bresp;
  reg              m_axi_bvalid;
  reg  [     63:0] tm_time;
  reg              tm_tick;
  wire             s_axis_tready;
  wire [     31:0] prdata;
  wire             pready;
  wire             pslverr;
  wire [      3:0] m_axi_awid;
  wire [     63:0] m_axi_awaddr;
  wire [      7:0] m_axi_awlen;
  wire [      2:0] m_axi_awsize;
  wire [      1:0] m_axi_awburst;
  wire [      3:0] m_axi_awcache;
  wire [      2:0] m_axi_awprot;
  wire             m_axi_awvalid;
  wire [     63:0] m_axi_wdata;
  wire [      7:0] m_axi_wstrb;
  wire             m_axi_wlast;
  wire             m_axi_wvalid;
  wire             m_axi_bready;
  wire [N_CAV-1:0] permit0;
  wire [N_CAV-1:0] permit1;
  wire [N_CAV-1:0] permit2;
  wire [      2:0] permit_sum;
  wire             irq;

  gq_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .tm_time      (tm_time),
      .tm_tick      (tm_tick),
      .permit0      (permit0),
      .permit1      (permit1),
      .permit2      (permit2),
      .permit_sum   (permit_sum),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  wire [6+3*N_CAV+3-1:0] control = {
    s_axis_tready,
    pready,
    pslverr,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    permit0,
    permit1,
    permit2,
    permit_sum
  };

  integer errors;
  integer cycle;

  task check_known(input in_reset);
    begin
      if (^{control, irq} === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20)
          $display(
              "FAIL cycle %0d%s: control outputs %b irq %b",
              cycle,
              in_reset ? " in reset" : "",
              control,
              irq
          );
      end else if (in_reset && ({control, irq} !== 0 || prdata !== 32'd0)) begin
        errors = errors + 1;
        if (errors <= 20)
          $display(
              "FAIL cycle %0d in reset: control outputs %b irq %b prdata %h",
              cycle,
              control,
              irq,
              prdata
          );
      end
    end
  endtask

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // STIMULUS
  // Every flop and SRAM starts unknown. The inputs are idle, and the timing
  // receiver keeps counting and sends a tick every tick period.
  initial begin
    errors        = 0;
    cycle         = 0;
    rst_n         = 1'bx;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = 64'd0;
    s_axis_tlast  = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = 12'd0;
    pwdata        = 32'd0;
    pstrb         = 4'd0;
    pprot         = 3'd0;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bid     = 4'd0;
    m_axi_bresp   = 2'd0;
    m_axi_bvalid  = 1'b0;
    tm_time       = 64'd0;
    tm_tick       = 1'b0;

    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known(1'b1);
    end

    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      #0.1;
      tm_time = tm_time + 64'd1;
      tm_tick = tm_time % TICK_CYCLES == 0;
      @(negedge clk);
      cycle = cycle + 1;
      check_known(1'b0);
    end

    if (errors == 0) $display("PASS gl_reset");
    else $display("FAIL gl_reset: %0d cycles with unknown or wrong control outputs", errors);
    $finish;
  end

endmodule
