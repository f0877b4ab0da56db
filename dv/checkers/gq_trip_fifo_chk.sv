module gq_trip_fifo_chk (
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
    tf_trip_rise,
    tf_count,
    tf_overflow,
    tf_rec,
    tf_push_rec
);

  parameter int N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"

  localparam int DEPTH = GQ_TRIP_FIFO_DEPTH;
  localparam int WORD_W = 32;  // register word
  localparam logic [GQ_TRIP_COUNT_W-1:0] COUNT_FULL = GQ_TRIP_COUNT_W'(GQ_TRIP_FIFO_DEPTH);

  // RECORD FIELDS
  localparam int REC_CAV_LSB = 0;
  localparam int REC_CAV_W = 3;
  localparam int REC_CAUSE_LSB = 4;
  localparam int REC_ARMED = 8;
  localparam int REC_SCORE_LSB = 16;
  localparam int REC_DIGEST_LSB = 1 * WORD_W;
  localparam int REC_STAMP_LSB = 2 * WORD_W;
  localparam int REC_OFFSET_LSB = 4 * WORD_W;

  input logic clk;
  input logic rst_n;
  input logic [N_CAV-1:0] vt_trip;
  input logic [N_CAV*GQ_TRIP_CAUSE_W-1:0] vt_cause;
  input logic dec_vld;
  input logic [CAV_W-1:0] dec_cav;
  input logic [GQ_SCORE_W-1:0] dec_score;
  input logic armed;
  input logic [WORD_W-1:0] digest;
  input logic [GQ_TS_W-1:0] tm_stamp;
  input logic [GQ_OFS_W-1:0] tm_offset;
  input logic pop;
  input logic [N_CAV-1:0] tf_trip_rise;
  input logic [GQ_TRIP_COUNT_W-1:0] tf_count;
  input logic tf_overflow;
  input logic [GQ_TRIP_REC_W-1:0] tf_rec;
  input logic [GQ_TRIP_REC_W-1:0] tf_push_rec;

  logic [GQ_TRIP_COUNT_W-1:0] edges;
  logic [GQ_TRIP_COUNT_W-1:0] room;
  logic [GQ_TRIP_COUNT_W-1:0] pushed;
  logic                       popped;

  assign popped = pop && tf_count != 0;
  assign edges  = GQ_TRIP_COUNT_W'($countones(tf_trip_rise));
  assign room   = COUNT_FULL - tf_count + GQ_TRIP_COUNT_W'(popped);
  assign pushed = edges > room ? room : edges;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count <= COUNT_FULL);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tf_count == $past(
      tf_count
  ) + $past(
      pushed
  ) - GQ_TRIP_COUNT_W'($past(
      popped
  )));

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) tf_overflow |-> edges > room);

  a_overflow_needed :
  assert property (@(posedge clk) disable iff (!rst_n) edges > room |-> tf_overflow);

  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count == 0 |-> tf_rec == '0);

  a_first_record_shown :
  assert property (
      @(posedge clk) disable iff (!rst_n) pushed != 0 && tf_count == 0 |=> tf_rec == $past(
      tf_push_rec
  ));

  // EDGES
  a_rise_is_edge :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tf_trip_rise == (vt_trip & ~$past(
      vt_trip
  )));

  // TRIP CYCLE FIELDS
  // The trip cycle is the one before the latch reads 1, so armed, digest and
  // time are held one cycle and the score counts decisions up to that cycle.
  // Reset sets every latch, so the reference sees no edge when reset ends.
  logic [N_CAV-1:0] trip_before;
  logic trip_armed;
  logic [WORD_W-1:0] trip_digest;
  logic [GQ_TS_W-1:0] trip_stamp;
  logic [GQ_OFS_W-1:0] trip_offset;
  logic [GQ_SCORE_W-1:0] last_score[N_CAV];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_before <= '1;
      trip_armed  <= 1'b0;
      trip_digest <= '0;
      trip_stamp  <= '0;
      trip_offset <= '0;
      for (int c = 0; c < N_CAV; c++) last_score[c] <= '0;
    end else begin
      trip_before <= vt_trip;
      trip_armed  <= armed;
      trip_digest <= digest;
      trip_stamp  <= tm_stamp;
      trip_offset <= tm_offset;
      if (dec_vld && int'(dec_cav) < N_CAV) last_score[dec_cav] <= dec_score;
    end
  end

  // EXPECTED RECORDS
  logic [        N_CAV-1:0] rise;
  logic [GQ_TRIP_REC_W-1:0] rise_record  [N_CAV];
  logic [GQ_TRIP_REC_W-1:0] first_record;

  always_comb begin
    rise = vt_trip & ~trip_before;
    first_record = '0;
    for (int c = N_CAV - 1; c >= 0; c--) begin
      rise_record[c] = '0;
      rise_record[c][REC_CAV_LSB+:REC_CAV_W] = REC_CAV_W'(c);
      rise_record[c][REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
      rise_record[c][REC_ARMED] = trip_armed;
      rise_record[c][REC_SCORE_LSB+:GQ_SCORE_W] = last_score[c];
      rise_record[c][REC_DIGEST_LSB+:WORD_W] = trip_digest;
      rise_record[c][REC_STAMP_LSB+:GQ_TS_W] = trip_stamp;
      rise_record[c][REC_OFFSET_LSB+:GQ_OFS_W] = trip_offset;
      if (rise[c]) first_record = rise_record[c];
    end
  end

  a_first_record :
  assert property (@(posedge clk) disable iff (!rst_n) rise != 0 |-> tf_push_rec == first_record);

  // REFERENCE QUEUE
  // A pop removes the oldest record before the edges of the cycle are pushed
  // in cavity order, and an edge that finds the queue full is lost.
  logic [GQ_TRIP_REC_W-1:0] expect_queue[$];
  logic [GQ_TRIP_REC_W-1:0] expect_head;
  int                       expect_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_queue.delete();
      expect_head <= '0;
      expect_size <= 0;
    end else begin
      if (pop && expect_queue.size() != 0) void'(expect_queue.pop_front());
      for (int c = 0; c < N_CAV; c++) begin
        if (rise[c] && expect_queue.size() < DEPTH) expect_queue.push_back(rise_record[c]);
      end
      expect_head <= expect_queue.size() != 0 ? expect_queue[0] : '0;
      expect_size <= expect_queue.size();
    end
  end

  a_count_is_reference :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tf_count) == expect_size);

  a_head_is_reference :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count != 0 |-> tf_rec == expect_head);

endmodule

bind gq_trip_fifo gq_trip_fifo_chk #(
    .N_CAV(N_CAV)
) u_trip_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .vt_trip     (vt_trip),
    .vt_cause    (vt_cause),
    .dec_vld     (dec_vld),
    .dec_cav     (dec_cav),
    .dec_score   (dec_score),
    .armed       (armed),
    .digest      (digest),
    .tm_stamp    (tm_stamp),
    .tm_offset   (tm_offset),
    .pop         (pop),
    .tf_trip_rise(tf_trip_rise),
    .tf_count    (tf_count),
    .tf_overflow (tf_overflow),
    .tf_rec      (tf_rec),
    .tf_push_rec (tf_push_rec)
);
