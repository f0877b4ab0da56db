// Trip record capture on voted trip edges and the 16-entry record FIFO.
module gq_trip_fifo (
    clk,
    rst_n,
    vt_trip,
    vt_cause,
    dec_vld,
    dec_cav,
    dec_score,
    armed,
    digest,
    tm_stamp,
    tm_offset,
    pop,
    tf_trip_event,
    tf_trip_rise,
    tf_count,
    tf_overflow,
    tf_rec,
    tf_push_rec,
    tf_last_score
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CAV_W = (N_CAV > 1) ? $clog2(N_CAV) : 1;
  localparam WORD_W = 32;
  localparam REC_W = 5 * WORD_W;
  localparam DEPTH = GQ_TRIP_FIFO_DEPTH;
  localparam PTR_W = $clog2(GQ_TRIP_FIFO_DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = GQ_TRIP_FIFO_DEPTH;

  // record fields
  localparam REC_CAV_LSB = 0;
  localparam REC_CAV_W = 3;
  localparam REC_CAUSE_LSB = 4;
  localparam REC_ARMED = 8;
  localparam REC_SCORE_LSB = 16;
  localparam REC1_LSB = 1 * WORD_W;
  localparam REC2_LSB = 2 * WORD_W;
  localparam REC4_LSB = 4 * WORD_W;

  input wire clk;
  input wire rst_n;
  input wire [N_CAV-1:0] vt_trip;
  input wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] vt_cause;
  input wire dec_vld;
  input wire [CAV_W-1:0] dec_cav;
  input wire [GQ_SCORE_W-1:0] dec_score;
  input wire armed;
  input wire [WORD_W-1:0] digest;
  input wire [GQ_TS_W-1:0] tm_stamp;
  input wire [GQ_OFS_W-1:0] tm_offset;
  input wire pop;
  output wire tf_trip_event;
  output wire [N_CAV-1:0] tf_trip_rise;
  output wire [COUNT_W-1:0] tf_count;
  output wire tf_overflow;
  output wire [REC_W-1:0] tf_rec;
  output wire [REC_W-1:0] tf_push_rec;
  output wire [N_CAV*GQ_SCORE_W-1:0] tf_last_score;

  // EDGE DETECT
  // Trip latches come out of reset set, so the delayed copy resets to ones
  // and no record is pushed for the reset state.
  reg [N_CAV-1:0] trip_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trip_prev <= {N_CAV{1'b1}};
    else trip_prev <= vt_trip;
  end

  assign tf_trip_rise = vt_trip & ~trip_prev;

  // TRIP CYCLE FIELDS
  // The latch was set one cycle before its voted edge, so armed, digest and
  // time are taken from that cycle.
  reg armed_prev;
  reg [WORD_W-1:0] digest_prev;
  reg [GQ_TS_W-1:0] stamp_prev;
  reg [GQ_OFS_W-1:0] offset_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_prev  <= 1'b0;
      digest_prev <= {WORD_W{1'b0}};
      stamp_prev  <= {GQ_TS_W{1'b0}};
      offset_prev <= {GQ_OFS_W{1'b0}};
    end else begin
      armed_prev  <= armed;
      digest_prev <= digest;
      stamp_prev  <= tm_stamp;
      offset_prev <= tm_offset;
    end
  end

  // PUSH SELECT
  reg [N_CAV-1:0] pend_q;
  reg [N_CAV-1:0] pick;
  reg [CAV_W-1:0] pick_cav;
  integer k;

  always @(*) begin
    pick = {N_CAV{1'b0}};
    pick_cav = {CAV_W{1'b0}};
    for (k = N_CAV - 1; k >= 0; k = k - 1) begin
      if (pend_q[k]) begin
        pick = {N_CAV{1'b0}};
        pick[k] = 1'b1;
        pick_cav = k[CAV_W-1:0];
      end
    end
  end

  // PENDING RECORDS
  reg [REC_W-1:0] pend_rec[0:N_CAV-1];
  reg [GQ_SCORE_W-1:0] last_score[0:N_CAV-1];

  genvar c;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire [GQ_TRIP_CAUSE_W-1:0] cause;
      wire [REC_CAV_W-1:0] cav_field;
      reg [REC_W-1:0] fresh;

      assign cause = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
      assign cav_field = c;

      always @(*) begin
        fresh = {REC_W{1'b0}};
        fresh[REC_CAV_LSB+:REC_CAV_W] = cav_field;
        fresh[REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] = cause;
        fresh[REC_ARMED] = armed_prev;
        fresh[REC_SCORE_LSB+:GQ_SCORE_W] = last_score[c];
        fresh[REC1_LSB+:WORD_W] = digest_prev;
        fresh[REC2_LSB+:GQ_TS_W] = stamp_prev;
        fresh[REC4_LSB+:GQ_OFS_W] = offset_prev;
      end

      // A second edge before the first record left merges into it, so one
      // record is pushed with the cause bits of both.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q[c]   <= 1'b0;
          pend_rec[c] <= {REC_W{1'b0}};
        end else if (tf_trip_rise[c]) begin
          if (pend_q[c] && !pick[c]) begin
            pend_rec[c][REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] <=
                pend_rec[c][REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] | cause;
          end else begin
            pend_rec[c] <= fresh;
          end
          pend_q[c] <= 1'b1;
        end else if (pick[c]) begin
          pend_q[c] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) last_score[c] <= {GQ_SCORE_W{1'b0}};
        else if (dec_vld && dec_cav == c) last_score[c] <= dec_score;
      end

      assign tf_last_score[c*GQ_SCORE_W+:GQ_SCORE_W] = last_score[c];
    end
  endgenerate

  // FIFO
  reg [REC_W-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count_q;
  wire push_vld;
  wire pop_vld;
  wire full;
  wire push_take;

  assign push_vld  = |pend_q;
  assign pop_vld   = pop && count_q != {COUNT_W{1'b0}};
  assign full      = count_q == COUNT_FULL;
  assign push_take = push_vld && (!full || pop_vld);

  always @(posedge clk) begin
    if (push_take) fifo_mem[wr_ptr] <= pend_rec[pick_cav];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rd_ptr  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push_take) wr_ptr <= wr_ptr + 1'b1;
      if (pop_vld) rd_ptr <= rd_ptr + 1'b1;
      if (push_take && !pop_vld) count_q <= count_q + 1'b1;
      else if (pop_vld && !push_take) count_q <= count_q - 1'b1;
    end
  end

  // OUTPUTS
  assign tf_trip_event = push_vld;
  assign tf_push_rec   = pend_rec[pick_cav];
  assign tf_overflow   = push_vld && !push_take;
  assign tf_count      = count_q;
  assign tf_rec        = (count_q == {COUNT_W{1'b0}}) ? {REC_W{1'b0}} : fifo_mem[rd_ptr];

endmodule
