module gq_axi_chk #(
    parameter int ADDR_W      = 64,
    parameter int BURST       = 16,
    parameter int OUTSTANDING = 4,
    parameter int W_AHEAD     = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              busy,
    input logic              done_event,
    input logic              err_event,
    input logic [       3:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic [       3:0] awcache,
    input logic [       2:0] awprot,
    input logic              awvalid,
    input logic              awready,
    input logic [      63:0] wdata,
    input logic [       7:0] wstrb,
    input logic              wlast,
    input logic              wvalid,
    input logic              wready,
    input logic              bvalid,
    input logic              bready
);

  localparam logic [7:0] AXI_LEN = 8'(BURST - 1);
  localparam logic [ADDR_W-1:0] BURST_BYTES = BURST * 8;
  localparam logic [ADDR_W-1:0] PAGE_BYTES = 4096;

  // RESET STATE
  // A reset that starts low from random initial state gives the simulator no
  // falling edge, so the flops take their reset value only at the first clock
  // edge. The check starts at the second edge for that reason.
  bit settled;

  initial begin
    settled = 1'b0;
    repeat (2) @(posedge clk);
    settled = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n && settled) begin
      a_reset_quiet :
      assert (!awvalid && !wvalid && !bready)
      else $error("write master drives a handshake in reset");
    end
  end

  // HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  a_bready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bready == busy);

  // BURST SHAPE
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == 0 && awlen == AXI_LEN &&
                   awsize == 3'd3 && awburst == 2'd1 && awcache == 0 && awprot == 0);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr % BURST_BYTES == 0 &&
                   (awaddr % PAGE_BYTES) + BURST_BYTES <= PAGE_BYTES);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 8'hFF);

  // COUNTS
  // Bursts are counted by address, by data and by response. Data may lead
  // the address by the master's buffer, and a response needs both.
  int aw_count;
  int w_beats;
  int w_bursts;
  int b_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_beats  <= 0;
      w_bursts <= 0;
      b_count  <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) begin
        a_wlast_position :
        assert (wlast == (w_beats % BURST == BURST - 1))
        else $error("WLAST %0d on beat %0d of a burst", wlast, w_beats % BURST);
        w_beats <= w_beats + 1;
        if (wlast) w_bursts <= w_bursts + 1;
      end
      if (bvalid && bready) begin
        a_response_expected :
        assert (b_count < aw_count && b_count < w_bursts)
        else
          $error(
              "response %0d with %0d addresses and %0d data bursts", b_count, aw_count, w_bursts
          );
        b_count <= b_count + 1;
      end

      a_outstanding :
      assert (aw_count - b_count <= OUTSTANDING)
      else $error("%0d bursts outstanding", aw_count - b_count);

      a_w_ahead :
      assert (w_beats <= (aw_count + W_AHEAD) * BURST)
      else $error("%0d data beats against %0d addresses", w_beats, aw_count);

      if (done_event || err_event) begin
        a_all_answered :
        assert (aw_count == b_count && w_bursts == aw_count && w_beats == w_bursts * BURST)
        else
          $error(
              "drain ended with %0d addresses, %0d data bursts, %0d responses",
              aw_count,
              w_bursts,
              b_count
          );
      end
    end
  end

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

  c_full_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) aw_count - b_count == OUTSTANDING);

endmodule

bind gq_dma gq_axi_chk #(
    .ADDR_W     (GQ_DMA_ADDR_W),
    .BURST      (GQ_DMA_BURST),
    .OUTSTANDING(GQ_DMA_OUTSTANDING),
    .W_AHEAD    (1)
) u_axi_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (dma_busy),
    .done_event(dma_done_event),
    .err_event (dma_err_event),
    .awid      (m_axi_awid),
    .awaddr    (m_axi_awaddr),
    .awlen     (m_axi_awlen),
    .awsize    (m_axi_awsize),
    .awburst   (m_axi_awburst),
    .awcache   (m_axi_awcache),
    .awprot    (m_axi_awprot),
    .awvalid   (m_axi_awvalid),
    .awready   (m_axi_awready),
    .wdata     (m_axi_wdata),
    .wstrb     (m_axi_wstrb),
    .wlast     (m_axi_wlast),
    .wvalid    (m_axi_wvalid),
    .wready    (m_axi_wready),
    .bvalid    (m_axi_bvalid),
    .bready    (m_axi_bready)
);
