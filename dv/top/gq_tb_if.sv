// The testbench classes drive and read these signals through a virtual interface, where lint
// cannot follow them.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface gq_tb_if (
    input logic clk
);
  // CLOCK, RESET AND CYCLE COUNT
  logic          rst_n;
  longint        cycle;  // increments at every rising edge
  longint        first_cycle;  // first cycle after the latest reset

  // LLRF STREAM
  logic          s_axis_tvalid;
  logic          s_axis_tready;
  logic   [63:0] s_axis_tdata;
  logic          s_axis_tlast;

  // APB
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [11:0] paddr;
  logic   [31:0] pwdata;
  logic   [ 3:0] pstrb;
  logic   [ 2:0] pprot;
  logic   [31:0] prdata;
  logic          pready;
  logic          pslverr;

  // AXI WRITE MASTER
  logic   [ 3:0] m_axi_awid;
  logic   [63:0] m_axi_awaddr;
  logic   [ 7:0] m_axi_awlen;
  logic   [ 2:0] m_axi_awsize;
  logic   [ 1:0] m_axi_awburst;
  logic   [ 3:0] m_axi_awcache;
  logic   [ 2:0] m_axi_awprot;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic   [63:0] m_axi_wdata;
  logic   [ 7:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic   [ 3:0] m_axi_bid;
  logic   [ 1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;

  // TIMING
  logic   [63:0] tm_time;
  logic          tm_tick;

  // INTERLOCK
  logic   [ 7:0] permit0;  // cavities of the build, zero above
  logic   [ 7:0] permit1;
  logic   [ 7:0] permit2;
  logic   [ 2:0] permit_sum;
  logic          irq;

  // The block is out of reset from the first cycle after reset on.
  function automatic bit active();
    return rst_n === 1'b1 && cycle >= first_cycle;
  endfunction
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
