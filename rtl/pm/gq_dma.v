// Post-mortem drain over the AXI4 write master.
module gq_dma (
    clk,
    rst_n,
    start,
    dest_addr,
    frozen,
    oldest,
    header,
    dma_rd_req,
    dma_rd_addr,
    dma_rd_word,
    rd_vld,
    rd_data,
    rd_uncorr,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    dma_busy,
    dma_status,
    dma_done_event,
    dma_err_event
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K = GQ_WORD_W;
  localparam ADDR_W = GQ_PM_ADDR_W;
  localparam WORD_SEL_W = 2;
  localparam BEAT_W = 64;
  localparam BEAT_BYTES_LOG2 = 3;
  localparam HDR_W = 4 * BEAT_W;
  localparam BEATS_PER_WORD = K / BEAT_W;
  localparam LANE_W = 2;
  localparam BEAT_W_LOG2 = 4;  // beat index within a burst
  localparam BURST_BYTES_LOG2 = BEAT_W_LOG2 + BEAT_BYTES_LOG2;
  localparam BASE_W = GQ_DMA_ADDR_W - BURST_BYTES_LOG2;

  // drain shape
  localparam BURSTS = (GQ_DMA_HDR_BEATS + GQ_PM_DEPTH * GQ_DMA_REC_BEATS) / GQ_DMA_BURST;
  localparam BURST_CNT_W = 10;
  localparam REC_CNT_W = ADDR_W + 1;
  localparam [BURST_CNT_W-1:0] BURST_TOTAL = BURSTS;
  localparam [REC_CNT_W-1:0] REC_TOTAL = GQ_PM_DEPTH;
  localparam BEAT_END = GQ_DMA_BURST - 1;
  localparam [BEAT_W_LOG2-1:0] BEAT_LAST = BEAT_END[BEAT_W_LOG2-1:0];
  localparam [3:0] REC_BEAT_LAST = GQ_DMA_REC_BEATS - 1;
  localparam [1:0] WORD_LAST = GQ_PM_WORDS - 1;
  localparam [BURST_CNT_W-1:0] OUT_LIMIT = GQ_DMA_OUTSTANDING;

  // record buffer
  localparam RD_LIMIT = 4;  // reads in flight, the depth of the memory read queue
  localparam RD_CNT_W = 3;
  localparam [RD_CNT_W-1:0] RD_LIMIT_CNT = RD_LIMIT;
  localparam BUF_SLOTS = 2;
  localparam [REC_CNT_W-1:0] BUF_SLOTS_CNT = BUF_SLOTS;
  localparam FLAG_LSB = BEAT_W - GQ_PM_WORDS;  // uncorrectable flags in beat 3
  localparam FLAG_BEAT = BEATS_PER_WORD - 1;
  localparam BUF_IDX_W = 3;
  localparam [BUF_IDX_W-1:0] SLOT1_BASE = GQ_PM_WORDS;

  // AXI constants
  localparam [7:0] AXI_LEN = GQ_DMA_BURST - 1;
  localparam [2:0] AXI_SIZE = BEAT_BYTES_LOG2;
  localparam [1:0] AXI_INCR = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire start;
  /* verilator lint_off UNUSEDSIGNAL */  // bits 6:0 are taken as zero
  input wire [GQ_DMA_ADDR_W-1:0] dest_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire frozen;
  input wire [ADDR_W-1:0] oldest;
  input wire [HDR_W-1:0] header;
  output wire dma_rd_req;
  output wire [ADDR_W-1:0] dma_rd_addr;
  output wire [WORD_SEL_W-1:0] dma_rd_word;
  input wire rd_vld;
  input wire [K-1:0] rd_data;
  input wire rd_uncorr;
  output wire [3:0] m_axi_awid;
  output wire [GQ_DMA_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [BEAT_W-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  /* verilator lint_off UNUSEDSIGNAL */  // the drain uses a single ID
  input wire [3:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire dma_busy;
  output wire [31:0] dma_status;
  output wire dma_done_event;
  output wire dma_err_event;

  // BUFFER WORD INDEX
  function [BUF_IDX_W-1:0] buf_index(input slot, input [WORD_SEL_W-1:0] word);
    buf_index = (slot ? SLOT1_BASE : {BUF_IDX_W{1'b0}}) + {1'b0, word};
  endfunction

  // CONTROL
  reg               dma_busy_q;
  reg               dma_stop_q;
  reg  [       1:0] dma_resp_q;
  reg               dma_done_q;
  reg               dma_err_q;
  reg  [ADDR_W-1:0] dma_first_q;
  wire              dma_go;
  wire              dma_finish;
  wire              dma_aw_fire;
  wire              dma_w_fire;
  wire              dma_b_fire;
  wire              dma_b_err;
  wire              dma_stop_now;

  assign dma_go       = start && frozen && !dma_busy_q;
  assign dma_aw_fire  = m_axi_awvalid && m_axi_awready;
  assign dma_w_fire   = m_axi_wvalid && m_axi_wready;
  assign dma_b_fire   = m_axi_bvalid && m_axi_bready;
  assign dma_b_err    = dma_b_fire && m_axi_bresp[1];
  assign dma_stop_now = dma_stop_q || dma_b_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_busy_q  <= 1'b0;
      dma_stop_q  <= 1'b0;
      dma_resp_q  <= 2'd0;
      dma_done_q  <= 1'b0;
      dma_err_q   <= 1'b0;
      dma_first_q <= {ADDR_W{1'b0}};
    end else begin
      dma_done_q <= dma_finish && !dma_stop_q;
      dma_err_q  <= dma_finish && dma_stop_q;
      if (dma_go) begin
        dma_busy_q  <= 1'b1;
        dma_stop_q  <= 1'b0;
        dma_resp_q  <= 2'd0;
        dma_first_q <= oldest;
      end else if (dma_done_q || dma_err_q) begin
        dma_busy_q <= 1'b0;
      end
      if (dma_b_err) begin
        dma_stop_q <= 1'b1;
        dma_resp_q <= m_axi_bresp;
      end
    end
  end

  // BURST COUNTERS
  reg  [BURST_CNT_W-1:0] dma_aw_cnt_q;  // address accepted
  reg  [BURST_CNT_W-1:0] dma_b_cnt_q;  // response received
  reg  [BURST_CNT_W-1:0] dma_w_burst_q;  // write data burst being loaded
  reg  [BEAT_W_LOG2-1:0] dma_w_beat_q;
  reg                    dma_awvalid_q;
  wire [BURST_CNT_W-1:0] dma_aw_cnt_next;
  wire [BURST_CNT_W-1:0] dma_b_cnt_next;
  wire [BURST_CNT_W-1:0] dma_w_started;
  wire [BURST_CNT_W-1:0] dma_pending;
  wire                   dma_w_new_burst;
  wire                   dma_w_owed;

  assign dma_aw_cnt_next = dma_aw_cnt_q + {{(BURST_CNT_W - 1) {1'b0}}, dma_aw_fire};
  assign dma_b_cnt_next = dma_b_cnt_q + {{(BURST_CNT_W - 1) {1'b0}}, dma_b_fire};
  assign dma_pending = dma_aw_cnt_next - dma_b_cnt_next;
  assign dma_w_new_burst = dma_w_beat_q == {BEAT_W_LOG2{1'b0}};
  assign dma_w_started = dma_w_burst_q + {{(BURST_CNT_W - 1) {1'b0}}, !dma_w_new_burst};
  assign dma_w_owed = dma_w_burst_q < dma_aw_cnt_q + {{(BURST_CNT_W - 1) {1'b0}}, dma_awvalid_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_b_cnt_q <= {BURST_CNT_W{1'b0}};
    end else if (dma_go) begin
      dma_b_cnt_q <= {BURST_CNT_W{1'b0}};
    end else begin
      dma_b_cnt_q <= dma_b_cnt_next;
    end
  end

  // WRITE ADDRESS
  // After an error only bursts whose data have started are still
  // addressed, so every burst on the bus is completed.
  reg  [BASE_W-1:0] dma_aw_base_q;
  wire              dma_aw_more;
  wire              dma_aw_next;

  assign
      dma_aw_more = dma_stop_now ? dma_aw_cnt_next < dma_w_started : dma_aw_cnt_next < BURST_TOTAL;
  assign dma_aw_next = dma_busy_q && dma_aw_more && dma_pending < OUT_LIMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_awvalid_q <= 1'b0;
      dma_aw_cnt_q  <= {BURST_CNT_W{1'b0}};
      dma_aw_base_q <= {BASE_W{1'b0}};
    end else if (dma_go) begin
      dma_awvalid_q <= 1'b0;
      dma_aw_cnt_q  <= {BURST_CNT_W{1'b0}};
      dma_aw_base_q <= dest_addr[GQ_DMA_ADDR_W-1:BURST_BYTES_LOG2];
    end else begin
      dma_aw_cnt_q <= dma_aw_cnt_next;
      if (dma_aw_fire) dma_aw_base_q <= dma_aw_base_q + 1'b1;
      if (!m_axi_awvalid || m_axi_awready) dma_awvalid_q <= dma_aw_next;
    end
  end

  assign m_axi_awid    = 4'd0;
  assign m_axi_awaddr  = {dma_aw_base_q, {BURST_BYTES_LOG2{1'b0}}};
  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awvalid = dma_awvalid_q;

  // RECORD READS
  // Record r is read into buffer slot r mod 2 once record r - 2 has left
  // it, all three words back to back. Only returns during a drain are
  // counted, and a start clears the count, because a stray return from an
  // upset read flop while idle would otherwise stop the next drain.
  reg                   dma_rd_req_q;
  reg  [    ADDR_W-1:0] dma_rd_addr_q;
  reg  [WORD_SEL_W-1:0] dma_rd_word_q;
  reg  [ REC_CNT_W-1:0] dma_issue_rec_q;
  reg  [WORD_SEL_W-1:0] dma_issue_word_q;
  reg  [  RD_CNT_W-1:0] dma_rd_out_q;
  reg  [ REC_CNT_W-1:0] dma_w_rec_q;
  reg                   dma_w_hdr_q;
  wire [ REC_CNT_W-1:0] dma_rd_ahead;
  wire                  dma_rd_need;
  wire                  dma_rd_go;

  assign dma_rd_ahead = dma_issue_rec_q - dma_w_rec_q;
  assign dma_rd_need = !dma_stop_q || dma_w_owed || !dma_w_new_burst;
  assign dma_rd_go = dma_busy_q && dma_rd_need && dma_issue_rec_q < REC_TOTAL &&
      dma_rd_ahead < BUF_SLOTS_CNT && dma_rd_out_q < RD_LIMIT_CNT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_req_q <= 1'b0;
      dma_rd_addr_q <= {ADDR_W{1'b0}};
      dma_rd_word_q <= {WORD_SEL_W{1'b0}};
      dma_issue_rec_q <= {REC_CNT_W{1'b0}};
      dma_issue_word_q <= {WORD_SEL_W{1'b0}};
      dma_rd_out_q <= {RD_CNT_W{1'b0}};
    end else begin
      dma_rd_req_q <= dma_rd_go;
      dma_rd_out_q <= dma_rd_out_q + {{(RD_CNT_W - 1) {1'b0}}, dma_rd_go} -
          {{(RD_CNT_W - 1) {1'b0}}, rd_vld && dma_busy_q};
      if (dma_go) begin
        dma_rd_out_q     <= {RD_CNT_W{1'b0}};
        dma_issue_rec_q  <= {REC_CNT_W{1'b0}};
        dma_issue_word_q <= {WORD_SEL_W{1'b0}};
      end else if (dma_rd_go) begin
        dma_rd_addr_q <= dma_first_q + dma_issue_rec_q[ADDR_W-1:0];
        dma_rd_word_q <= dma_issue_word_q;
        dma_issue_word_q <= dma_issue_word_q == WORD_LAST ? {WORD_SEL_W{1'b0}} :
            dma_issue_word_q + 1'b1;
        if (dma_issue_word_q == WORD_LAST) dma_issue_rec_q <= dma_issue_rec_q + 1'b1;
      end
    end
  end

  assign dma_rd_req  = dma_rd_req_q;
  assign dma_rd_addr = dma_rd_addr_q;
  assign dma_rd_word = dma_rd_word_q;

  // RECORD BUFFER
  // Reads return in order, so a return counter names the slot and word.
  reg  [          K-1:0] dma_buf_q      [0:BUF_SLOTS*GQ_PM_WORDS-1];
  reg  [GQ_PM_WORDS-1:0] dma_flag_q     [            0:BUF_SLOTS-1];
  reg  [  REC_CNT_W-1:0] dma_ret_rec_q;
  reg  [ WORD_SEL_W-1:0] dma_ret_word_q;
  wire                   dma_ret_slot;
  wire [  BUF_IDX_W-1:0] dma_ret_idx;

  assign dma_ret_slot = dma_ret_rec_q[0];
  assign dma_ret_idx  = buf_index(dma_ret_slot, dma_ret_word_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_ret_rec_q  <= {REC_CNT_W{1'b0}};
      dma_ret_word_q <= {WORD_SEL_W{1'b0}};
    end else if (dma_go) begin
      dma_ret_rec_q  <= {REC_CNT_W{1'b0}};
      dma_ret_word_q <= {WORD_SEL_W{1'b0}};
    end else if (rd_vld) begin
      dma_ret_word_q <= dma_ret_word_q == WORD_LAST ? {WORD_SEL_W{1'b0}} : dma_ret_word_q + 1'b1;
      if (dma_ret_word_q == WORD_LAST) dma_ret_rec_q <= dma_ret_rec_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rd_vld) begin
      dma_buf_q[dma_ret_idx] <= rd_data;
      dma_flag_q[dma_ret_slot][WORD_LAST-dma_ret_word_q] <= rd_uncorr;
    end
  end

  // WRITE DATA
  // A new burst starts at most one burst ahead of the accepted addresses.
  reg                   dma_wvalid_q;
  reg                   dma_wlast_q;
  reg  [    BEAT_W-1:0] dma_wdata_q;
  reg  [           3:0] dma_w_rec_beat_q;
  wire                  dma_w_room;
  wire                  dma_w_burst_ok;
  wire                  dma_w_data_ok;
  wire                  dma_w_load;
  wire                  dma_w_slot;
  wire [WORD_SEL_W-1:0] dma_w_word;
  wire [    LANE_W-1:0] dma_w_lane;
  wire [ BUF_IDX_W-1:0] dma_w_idx;
  reg  [    BEAT_W-1:0] dma_w_beat_data;

  assign dma_w_room = !dma_wvalid_q || m_axi_wready;
  assign dma_w_burst_ok = !dma_w_new_burst ||
      (dma_stop_now ? dma_w_owed : dma_w_burst_q < BURST_TOTAL && dma_w_burst_q <= dma_aw_cnt_q);
  assign dma_w_data_ok = dma_w_hdr_q || dma_ret_rec_q > dma_w_rec_q;
  assign dma_w_load = dma_busy_q && dma_w_room && dma_w_burst_ok && dma_w_data_ok;
  assign dma_w_slot = dma_w_rec_q[0];
  assign dma_w_word = dma_w_rec_beat_q[3:2];
  assign dma_w_lane = dma_w_rec_beat_q[1:0];
  assign dma_w_idx = buf_index(dma_w_slot, dma_w_word);

  always @* begin
    if (dma_w_hdr_q) begin
      dma_w_beat_data = dma_w_beat_q[BEAT_W_LOG2-1:2] == 2'd0 ?
          header[dma_w_beat_q[1:0]*BEAT_W+:BEAT_W] : {BEAT_W{1'b0}};
    end else begin
      dma_w_beat_data = dma_buf_q[dma_w_idx][dma_w_lane*BEAT_W+:BEAT_W];
      if (dma_w_word == 2'd0 && dma_w_lane == FLAG_BEAT[LANE_W-1:0]) begin
        dma_w_beat_data[FLAG_LSB+:GQ_PM_WORDS] = dma_flag_q[dma_w_slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wvalid_q     <= 1'b0;
      dma_wlast_q      <= 1'b0;
      dma_w_burst_q    <= {BURST_CNT_W{1'b0}};
      dma_w_beat_q     <= {BEAT_W_LOG2{1'b0}};
      dma_w_hdr_q      <= 1'b1;
      dma_w_rec_q      <= {REC_CNT_W{1'b0}};
      dma_w_rec_beat_q <= 4'd0;
    end else if (dma_go) begin
      dma_wvalid_q     <= 1'b0;
      dma_w_burst_q    <= {BURST_CNT_W{1'b0}};
      dma_w_beat_q     <= {BEAT_W_LOG2{1'b0}};
      dma_w_hdr_q      <= 1'b1;
      dma_w_rec_q      <= {REC_CNT_W{1'b0}};
      dma_w_rec_beat_q <= 4'd0;
    end else if (dma_w_load) begin
      dma_wvalid_q <= 1'b1;
      dma_wlast_q  <= dma_w_beat_q == BEAT_LAST;
      dma_w_beat_q <= dma_w_beat_q + 1'b1;
      if (dma_w_beat_q == BEAT_LAST) begin
        dma_w_burst_q <= dma_w_burst_q + 1'b1;
        dma_w_hdr_q   <= 1'b0;
      end
      if (!dma_w_hdr_q) begin
        dma_w_rec_beat_q <= dma_w_rec_beat_q == REC_BEAT_LAST ? 4'd0 : dma_w_rec_beat_q + 1'b1;
        if (dma_w_rec_beat_q == REC_BEAT_LAST) dma_w_rec_q <= dma_w_rec_q + 1'b1;
      end
    end else if (dma_w_fire) begin
      dma_wvalid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dma_w_load) dma_wdata_q <= dma_w_beat_data;
  end

  assign m_axi_wdata = dma_wdata_q;
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_wlast = dma_wlast_q;
  assign m_axi_wvalid = dma_wvalid_q;
  assign m_axi_bready = dma_busy_q;

  // COMPLETION
  // Busy is held through the cycle of the done or error pulse, so that it
  // falls at the edge at which the register unit sets DONE or ERROR.
  assign dma_finish = dma_busy_q && !dma_done_q && !dma_err_q && !dma_go && !dma_awvalid_q &&
      !dma_wvalid_q && dma_w_new_burst && dma_aw_cnt_q == dma_w_burst_q &&
      dma_b_cnt_q == dma_aw_cnt_q && dma_rd_out_q == {RD_CNT_W{1'b0}} && !dma_rd_req_q &&
      !dma_rd_go && (dma_stop_q || dma_b_cnt_q == BURST_TOTAL);

  // STATUS
  reg [31:0] dma_status_w;

  always @* begin
    dma_status_w                         = 32'd0;
    dma_status_w[GQ_DMA_ST_BUSY]         = dma_busy_q;
    dma_status_w[GQ_DMA_ST_BRESP_LSB+:2] = dma_resp_q;
  end

  assign dma_busy       = dma_busy_q;
  assign dma_status     = dma_status_w;
  assign dma_done_event = dma_done_q;
  assign dma_err_event  = dma_err_q;

endmodule
