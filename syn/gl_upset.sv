// Single-copy upsets in the netlist and a trace of the output pins.
module gl_upset #(
    parameter N_CAV = 8
) (
    input wire             clk,
    input wire             s_axis_tready,
    input wire [     31:0] prdata,
    input wire             pready,
    input wire             pslverr,
    input wire [      3:0] m_axi_awid,
    input wire [     63:0] m_axi_awaddr,
    input wire [      7:0] m_axi_awlen,
    input wire [      2:0] m_axi_awsize,
    input wire [      1:0] m_axi_awburst,
    input wire [      3:0] m_axi_awcache,
    input wire [      2:0] m_axi_awprot,
    input wire             m_axi_awvalid,
    input wire [     63:0] m_axi_wdata,
    input wire [      7:0] m_axi_wstrb,
    input wire             m_axi_wlast,
    input wire             m_axi_wvalid,
    input wire             m_axi_bready,
    input wire [N_CAV-1:0] permit0,
    input wire [N_CAV-1:0] permit1,
    input wire [N_CAV-1:0] permit2,
    input wire [      2:0] permit_sum,
    input wire             irq
);

  reg old_value;

  // The netlist names of the flops come from the build, one flip task each.
  `include "gl_upset_names.vh"

  longint cycle = 0;
  longint start = 10_000;
  longint period = 1_500;
  int     mode = 0;
  int     trace = 0;
  int     flips = 0;
  string  trace_name;

  // OUTPUT PINS
  `define GL_PINS \
    {s_axis_tready, prdata, pready, pslverr, m_axi_awid, m_axi_awaddr, m_axi_awlen, \
     m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_awvalid, m_axi_wdata, \
     m_axi_wstrb, m_axi_wlast, m_axi_wvalid, m_axi_bready, permit0, permit1, permit2, \
     permit_sum, irq}

  localparam PINS_W = $bits(`GL_PINS);

  logic [PINS_W-1:0] pins;
  logic [PINS_W-1:0] pins_last;

  assign pins = `GL_PINS;

  // SETUP
  // Mode 1 flips one copy of each voted flop, mode 2 flips two copies of the
  // trip latch at once and must change the pins. Modes 3 and 4 flip one and
  // two copies of the armed flag, once, in cycle start.
  initial begin
    void'($value$plusargs("gl_upset=%d", mode));
    void'($value$plusargs("gl_upset_start=%d", start));
    void'($value$plusargs("gl_upset_period=%d", period));
    if ($value$plusargs("gl_trace=%s", trace_name)) trace = $fopen(trace_name, "w");
  end

  // PIN TRACE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (trace != 0 && pins !== pins_last) $fdisplay(trace, "%0d %h", cycle, pins);
    pins_last <= pins;
  end

  // UPSETS
  // A flip lands between clock edges, as a particle strike would, and the
  // copy reloads the vote at the next edge.
  `define GL_FLIP(target, label) \
    begin \
      gl_flip_``target; \
      flips = flips + 1; \
      $display("UPSET cycle %0d %s %b -> %b", cycle, label, old_value, !old_value); \
    end

  always @(negedge clk) begin
    if (mode >= 3) begin
      // A flip acts on the state of the cell, whose polarity synthesis
      // chooses, so the voted flag is shown before and after.
      if (cycle == start || cycle == start + 4)
        $display("ARMED cycle %0d %b", cycle, $root.tb_top.dut.arm_armed);
      if (cycle == start) begin
        `GL_FLIP(armed_b, "armed copy b")
        if (mode == 4) `GL_FLIP(armed_c, "armed copy c")
      end
    end else if (mode != 0 && cycle >= start && (cycle - start) % period == 0) begin
      case (((cycle - start) / period) % 3)
        0: `GL_FLIP(armed_b, "armed copy b")
        1: begin
          `GL_FLIP(trip_b, "trip latch copy 1")
          if (mode == 2) `GL_FLIP(trip_c, "trip latch copy 2")
        end
        default: `GL_FLIP(phase_b, "permit phase copy 1")
      endcase
    end
  end

  final begin
    if (mode != 0) $display("UPSETS %0d", flips);
    if (trace != 0) $fclose(trace);
  end

endmodule

bind gq_top gl_upset #(
    .N_CAV(`GL_N_CAV)
) u_gl_upset (
    .clk          (clk),
    .s_axis_tready(s_axis_tready),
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
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .permit0      (permit0),
    .permit1      (permit1),
    .permit2      (permit2),
    .permit_sum   (permit_sum),
    .irq          (irq)
);
