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

  `include "gq_cav.vh"
  localparam WORD_W = 32;
  localparam REC_W = GQ_TRIP_REC_W;
  localparam DEPTH = GQ_TRIP_FIFO_DEPTH;
  localparam PTR_W = $clog2(GQ_TRIP_FIFO_DEPTH);
  localparam COUNT_W = GQ_TRIP_COUNT_W;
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
  output wire [N_CAV-1:0] tf_trip_rise;
  output wire [COUNT_W-1:0] tf_count;
  output wire tf_overflow;
  output wire [REC_W-1:0] tf_rec;
  output wire [REC_W-1:0] tf_push_rec;
  output wire [N_CAV*GQ_SCORE_W-1:0] tf_last_score;

  // EDGE DETECT
  // The delayed copy resets to ones, so that the trip latches, which leave
  // reset set, push no record.
  reg [N_CAV-1:0] tf_trip_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tf_trip_d1 <= {N_CAV{1'b1}};
    else tf_trip_d1 <= vt_trip;
  end

  assign tf_trip_rise = vt_trip & ~tf_trip_d1;

  // TRIP CYCLE FIELDS
  // Armed, digest and time are taken a cycle back, when the latch was set.
  reg tf_armed_d1;
  reg [WORD_W-1:0] tf_digest_d1;
  reg [GQ_TS_W-1:0] tf_stamp_d1;
  reg [GQ_OFS_W-1:0] tf_offset_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tf_armed_d1  <= 1'b0;
      tf_digest_d1 <= {WORD_W{1'b0}};
      tf_stamp_d1  <= {GQ_TS_W{1'b0}};
      tf_offset_d1 <= {GQ_OFS_W{1'b0}};
    end else begin
      tf_armed_d1  <= armed;
      tf_digest_d1 <= digest;
      tf_stamp_d1  <= tm_stamp;
      tf_offset_d1 <= tm_offset;
    end
  end

  // RECORDS OF THIS CYCLE
  // Every edge gets its own record in the cycle it is seen, so a clear and
  // re-trip never merge two edges.
  reg  [GQ_SCORE_W-1:0] tf_last_score_q[0:N_CAV-1];
  wire [     REC_W-1:0] tf_rise_record [0:N_CAV-1];
  wire [   COUNT_W-1:0] tf_rise_rank   [0:N_CAV-1];
  wire [   COUNT_W-1:0] tf_rise_total;

  genvar c;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire [REC_CAV_W-1:0] tf_cav_field;
      reg [REC_W-1:0] tf_record;

      assign tf_cav_field = c;

      always @(*) begin
        tf_record = {REC_W{1'b0}};
        tf_record[REC_CAV_LSB+:REC_CAV_W] = tf_cav_field;
        tf_record[REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
        tf_record[REC_ARMED] = tf_armed_d1;
        tf_record[REC_SCORE_LSB+:GQ_SCORE_W] = tf_last_score_q[c];
        tf_record[REC1_LSB+:WORD_W] = tf_digest_d1;
        tf_record[REC2_LSB+:GQ_TS_W] = tf_stamp_d1;
        tf_record[REC4_LSB+:GQ_OFS_W] = tf_offset_d1;
      end

      assign tf_rise_record[c] = tf_record;

      // place among the edges of the cycle
      if (c == 0) begin : g_first
        assign tf_rise_rank[c] = {COUNT_W{1'b0}};
      end else begin : g_next
        assign tf_rise_rank[c] = tf_rise_rank[c-1] + {{(COUNT_W - 1) {1'b0}}, tf_trip_rise[c-1]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) tf_last_score_q[c] <= {GQ_SCORE_W{1'b0}};
        else if (dec_vld && dec_cav == c) tf_last_score_q[c] <= dec_score;
      end

      assign tf_last_score[c*GQ_SCORE_W+:GQ_SCORE_W] = tf_last_score_q[c];
    end
  endgenerate

  assign tf_rise_total = tf_rise_rank[N_CAV-1] + {{(COUNT_W - 1) {1'b0}}, tf_trip_rise[N_CAV-1]};

  // FIRST RECORD OF THE CYCLE
  reg [REC_W-1:0] tf_first_record;
  integer k;

  always @(*) begin
    tf_first_record = {REC_W{1'b0}};
    for (k = N_CAV - 1; k >= 0; k = k - 1) begin
      if (tf_trip_rise[k]) tf_first_record = tf_rise_record[k];
    end
  end

  // ROOM
  // A pop in the push cycle frees its entry first. Edges beyond the free
  // entries are dropped, highest cavity first.
  reg [REC_W-1:0] tf_mem[0:DEPTH-1];
  reg [PTR_W-1:0] tf_write_ptr_q;
  reg [PTR_W-1:0] tf_read_ptr_q;
  reg [COUNT_W-1:0] tf_count_q;
  wire tf_pop_vld;
  wire [COUNT_W-1:0] tf_room;
  wire [COUNT_W-1:0] tf_push_total;

  assign tf_pop_vld = pop && tf_count_q != {COUNT_W{1'b0}};
  assign tf_room = COUNT_FULL - tf_count_q + {{(COUNT_W - 1) {1'b0}}, tf_pop_vld};
  assign tf_push_total = (tf_rise_total > tf_room) ? tf_room : tf_rise_total;

  // ENTRY WRITES
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [PTR_W-1:0] tf_slot_offset;
      wire [COUNT_W-1:0] tf_slot_rank;
      reg [REC_W-1:0] tf_slot_record;
      reg tf_slot_we;
      integer m;

      assign tf_slot_offset = e[PTR_W-1:0] - tf_write_ptr_q;
      assign tf_slot_rank   = {1'b0, tf_slot_offset};

      always @(*) begin
        tf_slot_record = {REC_W{1'b0}};
        tf_slot_we     = tf_slot_rank < tf_push_total;
        for (m = 0; m < N_CAV; m = m + 1) begin
          if (tf_trip_rise[m] && tf_rise_rank[m] == tf_slot_rank)
            tf_slot_record = tf_slot_record | tf_rise_record[m];
        end
      end

      always @(posedge clk) begin
        if (tf_slot_we) tf_mem[e] <= tf_slot_record;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tf_write_ptr_q <= {PTR_W{1'b0}};
      tf_read_ptr_q  <= {PTR_W{1'b0}};
      tf_count_q     <= {COUNT_W{1'b0}};
    end else begin
      tf_write_ptr_q <= tf_write_ptr_q + tf_push_total[PTR_W-1:0];
      tf_read_ptr_q  <= tf_read_ptr_q + {{(PTR_W - 1) {1'b0}}, tf_pop_vld};
      tf_count_q     <= tf_count_q + tf_push_total - {{(COUNT_W - 1) {1'b0}}, tf_pop_vld};
    end
  end

  // OUTPUTS
  assign tf_push_rec = tf_first_record;
  assign tf_overflow = tf_rise_total > tf_room;
  assign tf_count    = tf_count_q;
  assign tf_rec      = (tf_count_q == {COUNT_W{1'b0}}) ? {REC_W{1'b0}} : tf_mem[tf_read_ptr_q];

endmodule
