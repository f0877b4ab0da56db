// Event counters, sticky status bits and the interrupt.
module gq_regs_cnt (
    clk,
    rst_n,
    rg_wr_en,
    rg_wr_addr,
    rg_wr_data,
    rg_rd_addr,
    rg_irq_enable,
    rg_dma_refused,
    armed,
    arm_status,
    arm_swap_take,
    arm_disarm,
    flt_gap,
    flt_order,
    flt_stale,
    flt_frame,
    drop,
    sat_vld,
    sat_cav,
    sat_cnt,
    trip_state,
    trip_rise,
    trip_fifo_count,
    trip_fifo_ovf,
    eval_done,
    deadline_miss,
    ws_corr,
    ws_uncorr,
    hs_corr,
    hs_uncorr,
    sched_err,
    pm_corr,
    pm_uncorr,
    pm_missed,
    pm_status,
    pm_freeze_event,
    dma_status,
    dma_done_event,
    dma_err_event,
    rg_cnt_rd_data,
    irq
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = GQ_APB_ADDR_W;
  localparam DW = 32;
  localparam WORD_BYTES = DW / 8;
  localparam WORD_LSB = $clog2(WORD_BYTES);
  localparam SAT_CNT_W = $clog2(GQ_N_FEAT + 1);
  localparam POP_W = $clog2(N_CAV + 1);
  localparam INC_W = (POP_W > SAT_CNT_W) ? POP_W : SAT_CNT_W;
  localparam FIFO_COUNT_W = $clog2(GQ_TRIP_FIFO_DEPTH + 1);
  localparam FLT_W = 3;
  localparam MODULE_FAULT_FRAME = 0;
  localparam DMA_STICKY_W = GQ_DMA_ST_REFUSED - GQ_DMA_ST_DONE + 1;
  localparam BRESP_W = 2;

  // counter slots, block counters in address order, then per cavity
  localparam PAD_W = DW - AW;
  localparam integer N_BLOCK =
      ({{PAD_W{1'b0}}, GQ_R_SCHED_ERR} - {{PAD_W{1'b0}}, GQ_R_ECC_CORR_WBANK}) / WORD_BYTES + 1;
  localparam C_ECC_CORR_WBANK = 0;
  localparam C_ECC_UNCORR_WBANK = 1;
  localparam C_ECC_CORR_HIST = 2;
  localparam C_ECC_UNCORR_HIST = 3;
  localparam C_ECC_CORR_PM = 4;
  localparam C_ECC_UNCORR_PM = 5;
  localparam C_TRIP_COUNT = 6;
  localparam C_DEADLINE_MISS = 7;
  localparam C_FAULT_GAP = 8;
  localparam C_FAULT_ORDER = 9;
  localparam C_FAULT_STALE = 10;
  localparam C_FAULT_FRAME = 11;
  localparam C_MISSED_CAPTURE = 12;
  localparam C_DROPPED = 13;
  localparam C_EVAL_COUNT = 14;
  localparam C_SCHED_ERR = 15;
  localparam integer C_FAULT_CAV = N_BLOCK;
  localparam integer C_SAT_CAV = N_BLOCK + N_CAV;
  localparam integer N_CNT = N_BLOCK + 2 * N_CAV;

  input wire clk;
  input wire rst_n;
  input wire rg_wr_en;
  input wire [AW-1:0] rg_wr_addr;
  input wire [DW-1:0] rg_wr_data;
  input wire [AW-1:0] rg_rd_addr;
  input wire [GQ_IRQ_W-1:0] rg_irq_enable;
  input wire rg_dma_refused;
  input wire armed;
  input wire [DW-1:0] arm_status;
  input wire arm_swap_take;
  input wire arm_disarm;
  input wire [N_CAV-1:0] flt_gap;
  input wire [N_CAV-1:0] flt_order;
  input wire [N_CAV-1:0] flt_stale;
  input wire flt_frame;
  input wire drop;
  input wire sat_vld;
  input wire [CAV_W-1:0] sat_cav;
  input wire [SAT_CNT_W-1:0] sat_cnt;
  input wire [N_CAV-1:0] trip_state;
  input wire [N_CAV-1:0] trip_rise;
  input wire [FIFO_COUNT_W-1:0] trip_fifo_count;
  input wire trip_fifo_ovf;
  input wire eval_done;
  input wire deadline_miss;
  input wire ws_corr;
  input wire ws_uncorr;
  input wire hs_corr;
  input wire hs_uncorr;
  input wire sched_err;
  input wire pm_corr;
  input wire pm_uncorr;
  input wire [POP_W-1:0] pm_missed;
  input wire [DW-1:0] pm_status;
  input wire pm_freeze_event;
  input wire [DW-1:0] dma_status;
  input wire dma_done_event;
  input wire dma_err_event;
  output reg [DW-1:0] rg_cnt_rd_data;
  output reg irq;

  function automatic [AW-1:0] word_at;
    input [AW-1:0] base;
    input [AW-1:0] index;
    begin
      word_at = base + (index << WORD_LSB);
    end
  endfunction

  function automatic [INC_W-1:0] popcount;
    input [N_CAV-1:0] bits;
    integer b;
    begin
      popcount = {INC_W{1'b0}};
      for (b = 0; b < N_CAV; b = b + 1) popcount = popcount + {{(INC_W - 1) {1'b0}}, bits[b]};
    end
  endfunction

  function automatic [INC_W-1:0] one;
    input bit_in;
    begin
      one = {{(INC_W - 1) {1'b0}}, bit_in};
    end
  endfunction

  // COUNTER INCREMENTS
  wire [N_CAV-1:0] rg_flt_any;
  reg [N_CNT*INC_W-1:0] rg_cnt_inc;
  reg [N_CNT*AW-1:0] rg_cnt_addr;
  integer c;
  integer a;
  integer f;
  integer r;
  integer m;

  assign rg_flt_any = flt_gap | flt_order | flt_stale;

  always @* begin
    rg_cnt_inc                                  = {N_CNT * INC_W{1'b0}};
    rg_cnt_inc[C_ECC_CORR_WBANK*INC_W+:INC_W]   = one(ws_corr);
    rg_cnt_inc[C_ECC_UNCORR_WBANK*INC_W+:INC_W] = one(ws_uncorr);
    rg_cnt_inc[C_ECC_CORR_HIST*INC_W+:INC_W]    = one(hs_corr);
    rg_cnt_inc[C_ECC_UNCORR_HIST*INC_W+:INC_W]  = one(hs_uncorr);
    rg_cnt_inc[C_ECC_CORR_PM*INC_W+:INC_W]      = one(pm_corr);
    rg_cnt_inc[C_ECC_UNCORR_PM*INC_W+:INC_W]    = one(pm_uncorr);
    rg_cnt_inc[C_TRIP_COUNT*INC_W+:INC_W]       = popcount(trip_rise);
    rg_cnt_inc[C_DEADLINE_MISS*INC_W+:INC_W]    = one(deadline_miss);
    rg_cnt_inc[C_FAULT_GAP*INC_W+:INC_W]        = popcount(flt_gap);
    rg_cnt_inc[C_FAULT_ORDER*INC_W+:INC_W]      = popcount(flt_order);
    rg_cnt_inc[C_FAULT_STALE*INC_W+:INC_W]      = popcount(flt_stale);
    rg_cnt_inc[C_FAULT_FRAME*INC_W+:INC_W]      = one(flt_frame);
    rg_cnt_inc[C_MISSED_CAPTURE*INC_W+:INC_W]   = {{(INC_W - POP_W) {1'b0}}, pm_missed};
    rg_cnt_inc[C_DROPPED*INC_W+:INC_W]          = one(drop);
    rg_cnt_inc[C_EVAL_COUNT*INC_W+:INC_W]       = one(eval_done);
    rg_cnt_inc[C_SCHED_ERR*INC_W+:INC_W]        = one(sched_err);
    for (c = 0; c < N_CAV; c = c + 1) begin
      rg_cnt_inc[(C_FAULT_CAV+c)*INC_W+:INC_W] = one(rg_flt_any[c]);
      if (sat_vld && sat_cav == c[CAV_W-1:0])
        rg_cnt_inc[(C_SAT_CAV+c)*INC_W+:INC_W] = {{(INC_W - SAT_CNT_W) {1'b0}}, sat_cnt};
    end
  end

  // counter offsets
  always @* begin
    rg_cnt_addr = {N_CNT * AW{1'b0}};
    for (a = 0; a < N_BLOCK; a = a + 1) begin
      rg_cnt_addr[a*AW+:AW] = word_at(GQ_R_ECC_CORR_WBANK, a[AW-1:0]);
    end
    for (a = 0; a < N_CAV; a = a + 1) begin
      rg_cnt_addr[(C_FAULT_CAV+a)*AW+:AW] = word_at(GQ_R_FAULT_CAV0, a[AW-1:0]);
      rg_cnt_addr[(C_SAT_CAV+a)*AW+:AW]   = word_at(GQ_R_SAT_CAV0, a[AW-1:0]);
    end
  end

  // COUNTERS
  // Any write clears, and an increment in the clearing cycle is kept.
  reg     [N_CNT*DW-1:0] rg_cnt_q;
  reg     [N_CNT*DW-1:0] rg_cnt_d;
  reg     [        DW:0] rg_cnt_sum;
  integer                n;

  always @* begin
    rg_cnt_sum = {(DW + 1) {1'b0}};
    for (n = 0; n < N_CNT; n = n + 1) begin
      rg_cnt_sum = {1'b0, rg_cnt_q[n*DW+:DW]} +
          {{(DW + 1 - INC_W) {1'b0}}, rg_cnt_inc[n*INC_W+:INC_W]};
      if (rg_wr_en && rg_wr_addr == rg_cnt_addr[n*AW+:AW])
        rg_cnt_d[n*DW+:DW] = {{(DW - INC_W) {1'b0}}, rg_cnt_inc[n*INC_W+:INC_W]};
      else if (rg_cnt_sum[DW]) rg_cnt_d[n*DW+:DW] = {DW{1'b1}};
      else rg_cnt_d[n*DW+:DW] = rg_cnt_sum[DW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rg_cnt_q <= {N_CNT * DW{1'b0}};
    else rg_cnt_q <= rg_cnt_d;
  end

  // STICKY STATUS
  // An event in the cycle of its write-one-to-clear keeps the bit set.
  wire [ N_CAV*FLT_W-1:0] rg_fc_set;
  reg  [ N_CAV*FLT_W-1:0] rg_fault_cause_q;
  reg                     rg_frame_q;
  reg                     rg_fifo_ovf_q;
  reg  [DMA_STICKY_W-1:0] rg_dma_sticky_q;
  reg  [    GQ_IRQ_W-1:0] rg_irq_status_q;
  reg  [    GQ_IRQ_W-1:0] rg_irq_set;
  wire [DMA_STICKY_W-1:0] rg_dma_set;

  function automatic w1c;
    input [AW-1:0] addr;
    begin
      w1c = rg_wr_en && rg_wr_addr == addr;
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < N_CAV; g = g + 1) begin : g_fault_cause
      assign rg_fc_set[g*FLT_W+GQ_FLT_GAP]   = flt_gap[g];
      assign rg_fc_set[g*FLT_W+GQ_FLT_ORDER] = flt_order[g];
      assign rg_fc_set[g*FLT_W+GQ_FLT_STALE] = flt_stale[g];
    end
  endgenerate

  assign rg_dma_set[GQ_DMA_ST_DONE-GQ_DMA_ST_DONE]    = dma_done_event;
  assign rg_dma_set[GQ_DMA_ST_ERROR-GQ_DMA_ST_DONE]   = dma_err_event;
  assign rg_dma_set[GQ_DMA_ST_REFUSED-GQ_DMA_ST_DONE] = rg_dma_refused;

  always @* begin
    rg_irq_set                    = {GQ_IRQ_W{1'b0}};
    rg_irq_set[GQ_IRQ_TRIP]       = |trip_rise;
    rg_irq_set[GQ_IRQ_STREAM]     = (|rg_flt_any) || flt_frame;
    rg_irq_set[GQ_IRQ_ECC_CORR]   = ws_corr || hs_corr || pm_corr;
    rg_irq_set[GQ_IRQ_ECC_UNCORR] = ws_uncorr || hs_uncorr || pm_uncorr || sched_err;
    rg_irq_set[GQ_IRQ_DEADLINE]   = deadline_miss;
    rg_irq_set[GQ_IRQ_DISARM]     = arm_disarm;
    rg_irq_set[GQ_IRQ_SWAP]       = arm_swap_take;
    rg_irq_set[GQ_IRQ_PM_FROZEN]  = pm_freeze_event;
    rg_irq_set[GQ_IRQ_DMA_DONE]   = dma_done_event;
    rg_irq_set[GQ_IRQ_DMA_ERR]    = dma_err_event;
    rg_irq_set[GQ_IRQ_FIFO_OVF]   = trip_fifo_ovf;
  end

  // clear masks of this cycle
  reg  [ N_CAV*FLT_W-1:0] rg_fc_clr;
  wire                    rg_frame_clr;
  wire                    rg_ovf_clr;
  wire [DMA_STICKY_W-1:0] rg_dma_clr;
  wire [    GQ_IRQ_W-1:0] rg_irq_clr;

  always @* begin
    for (f = 0; f < N_CAV; f = f + 1) begin
      rg_fc_clr[f*FLT_W+:FLT_W] = {FLT_W{w1c(word_at(GQ_R_FAULT_CAUSE0, f[AW-1:0]))}} &
          rg_wr_data[FLT_W-1:0];
    end
  end

  assign rg_frame_clr = w1c(GQ_R_MODULE_FAULT) && rg_wr_data[MODULE_FAULT_FRAME];
  assign rg_ovf_clr = w1c(GQ_R_TRIP_FIFO_STAT) && rg_wr_data[GQ_TRIP_FIFO_OVF];
  assign rg_dma_clr = {DMA_STICKY_W{w1c(
      GQ_R_DMA_STATUS
  )}} & rg_wr_data[GQ_DMA_ST_REFUSED:GQ_DMA_ST_DONE];
  assign rg_irq_clr = {GQ_IRQ_W{w1c(GQ_R_IRQ_STATUS)}} & rg_wr_data[GQ_IRQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_fault_cause_q <= {N_CAV * FLT_W{1'b0}};
      rg_frame_q       <= 1'b0;
      rg_fifo_ovf_q    <= 1'b0;
      rg_dma_sticky_q  <= {DMA_STICKY_W{1'b0}};
      rg_irq_status_q  <= {GQ_IRQ_W{1'b0}};
      irq              <= 1'b0;
    end else begin
      rg_fault_cause_q <= (rg_fault_cause_q & ~rg_fc_clr) | rg_fc_set;
      rg_frame_q       <= (rg_frame_q && !rg_frame_clr) || flt_frame;
      rg_fifo_ovf_q    <= (rg_fifo_ovf_q && !rg_ovf_clr) || trip_fifo_ovf;
      rg_dma_sticky_q  <= (rg_dma_sticky_q & ~rg_dma_clr) | rg_dma_set;
      rg_irq_status_q  <= (rg_irq_status_q & ~rg_irq_clr) | rg_irq_set;
      irq              <= |(rg_irq_status_q & rg_irq_enable);
    end
  end

  // RAW LEVELS
  reg [GQ_IRQ_W-1:0] rg_irq_raw;

  always @* begin
    rg_irq_raw                   = {GQ_IRQ_W{1'b0}};
    rg_irq_raw[GQ_IRQ_TRIP]      = |trip_state;
    rg_irq_raw[GQ_IRQ_STREAM]    = (|rg_fault_cause_q) || rg_frame_q;
    rg_irq_raw[GQ_IRQ_DISARM]    = !armed;
    rg_irq_raw[GQ_IRQ_SWAP]      = arm_status[GQ_ARM_PENDING];
    rg_irq_raw[GQ_IRQ_PM_FROZEN] = pm_status[GQ_PM_ST_FROZEN];
    rg_irq_raw[GQ_IRQ_DMA_DONE]  = rg_dma_sticky_q[GQ_DMA_ST_DONE-GQ_DMA_ST_DONE];
    rg_irq_raw[GQ_IRQ_DMA_ERR]   = rg_dma_sticky_q[GQ_DMA_ST_ERROR-GQ_DMA_ST_DONE];
    rg_irq_raw[GQ_IRQ_FIFO_OVF]  = rg_fifo_ovf_q;
  end

  // READ BACK
  reg [DW-1:0] rg_cnt_rd_table;

  always @* begin
    rg_cnt_rd_table = {DW{1'b0}};
    for (r = 0; r < N_CNT; r = r + 1) begin
      if (rg_rd_addr == rg_cnt_addr[r*AW+:AW]) rg_cnt_rd_table = rg_cnt_q[r*DW+:DW];
    end
    for (m = 0; m < N_CAV; m = m + 1) begin
      if (rg_rd_addr == word_at(GQ_R_FAULT_CAUSE0, m[AW-1:0]))
        rg_cnt_rd_table[FLT_W-1:0] = rg_fault_cause_q[m*FLT_W+:FLT_W];
    end
  end

  always @* begin
    rg_cnt_rd_data = {DW{1'b0}};
    case (rg_rd_addr)
      GQ_R_TRIP_FIFO_STAT: begin
        rg_cnt_rd_data[GQ_TRIP_FIFO_COUNT_LSB+:FIFO_COUNT_W] = trip_fifo_count;
        rg_cnt_rd_data[GQ_TRIP_FIFO_OVF] = rg_fifo_ovf_q;
      end
      GQ_R_IRQ_STATUS: rg_cnt_rd_data[GQ_IRQ_W-1:0] = rg_irq_status_q;
      GQ_R_IRQ_RAW: rg_cnt_rd_data[GQ_IRQ_W-1:0] = rg_irq_raw;
      GQ_R_MODULE_FAULT: rg_cnt_rd_data[MODULE_FAULT_FRAME] = rg_frame_q;
      GQ_R_DMA_STATUS: begin
        rg_cnt_rd_data[GQ_DMA_ST_BUSY] = dma_status[GQ_DMA_ST_BUSY];
        rg_cnt_rd_data[GQ_DMA_ST_REFUSED:GQ_DMA_ST_DONE] = rg_dma_sticky_q;
        rg_cnt_rd_data[GQ_DMA_ST_BRESP_LSB+:BRESP_W] = dma_status[GQ_DMA_ST_BRESP_LSB+:BRESP_W];
      end
      default: rg_cnt_rd_data = rg_cnt_rd_table;
    endcase
  end

`ifndef SYNTHESIS
  // TESTBENCH ACCESS
  // Loads a counter so that saturation can be reached in a short test.
  task tb_preset(input integer slot, input [DW-1:0] value);
    begin
      rg_cnt_q[slot*DW+:DW] = value;
    end
  endtask
`endif

endmodule
