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
  output wire [N_CAV-1:0] tf_trip_rise;
  output wire [COUNT_W-1:0] tf_count;
  output wire tf_overflow;
  output wire [REC_W-1:0] tf_rec;
  output wire [REC_W-1:0] tf_push_rec;
  output wire [N_CAV*GQ_SCORE_W-1:0] tf_last_score;

  // EDGE DETECT
  // The delayed copy resets to ones, so that the trip latches, which leave
  // reset set, push no record.
  reg [N_CAV-1:0] trip_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trip_prev <= {N_CAV{1'b1}};
    else trip_prev <= vt_trip;
  end

  assign tf_trip_rise = vt_trip & ~trip_prev;

  // TRIP CYCLE FIELDS
  // Armed, digest and time are taken a cycle back, when the latch was set.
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

  // RECORDS OF THIS CYCLE
  // Every edge gets its own record in the cycle it is seen, so a clear and
  // re-trip never merge two edges.
  reg  [GQ_SCORE_W-1:0] last_score [0:N_CAV-1];
  wire [     REC_W-1:0] rise_rec   [0:N_CAV-1];
  wire [   COUNT_W-1:0] rise_rank  [0:N_CAV-1];
  wire [   COUNT_W-1:0] rise_total;

  genvar c;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire [REC_CAV_W-1:0] cav_field;
      reg [REC_W-1:0] record;

      assign cav_field = c;

      always @(*) begin
        record = {REC_W{1'b0}};
        record[REC_CAV_LSB+:REC_CAV_W] = cav_field;
        record[REC_CAUSE_LSB+:GQ_TRIP_CAUSE_W] = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
        record[REC_ARMED] = armed_prev;
        record[REC_SCORE_LSB+:GQ_SCORE_W] = last_score[c];
        record[REC1_LSB+:WORD_W] = digest_prev;
        record[REC2_LSB+:GQ_TS_W] = stamp_prev;
        record[REC4_LSB+:GQ_OFS_W] = offset_prev;
      end

      assign rise_rec[c] = record;

      // place among the edges of the cycle
      if (c == 0) begin : g_first
        assign rise_rank[c] = {COUNT_W{1'b0}};
      end else begin : g_next
        assign rise_rank[c] = rise_rank[c-1] + {{(COUNT_W - 1) {1'b0}}, tf_trip_rise[c-1]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) last_score[c] <= {GQ_SCORE_W{1'b0}};
        else if (dec_vld && dec_cav == c) last_score[c] <= dec_score;
      end

      assign tf_last_score[c*GQ_SCORE_W+:GQ_SCORE_W] = last_score[c];
    end
  endgenerate

  assign rise_total = rise_rank[N_CAV-1] + {{(COUNT_W - 1) {1'b0}}, tf_trip_rise[N_CAV-1]};

  // FIRST RECORD OF THE CYCLE
  reg [REC_W-1:0] first_rec;
  integer k;

  always @(*) begin
    first_rec = {REC_W{1'b0}};
    for (k = N_CAV - 1; k >= 0; k = k - 1) begin
      if (tf_trip_rise[k]) first_rec = rise_rec[k];
    end
  end

  // ROOM
  // A pop in the push cycle frees its entry first. Edges beyond the free
  // entries are dropped, highest cavity first.
  reg [REC_W-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] count_q;
  wire pop_vld;
  wire [COUNT_W-1:0] room;
  wire [COUNT_W-1:0] push_total;

  assign pop_vld = pop && count_q != {COUNT_W{1'b0}};
  assign room = COUNT_FULL - count_q + {{(COUNT_W - 1) {1'b0}}, pop_vld};
  assign push_total = (rise_total > room) ? room : rise_total;

  // ENTRY WRITES
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      wire [PTR_W-1:0] slot_ofs;
      wire [COUNT_W-1:0] slot_rank;
      reg [REC_W-1:0] slot_rec;
      reg slot_we;
      integer m;

      assign slot_ofs  = e[PTR_W-1:0] - wr_ptr;
      assign slot_rank = {1'b0, slot_ofs};

      always @(*) begin
        slot_rec = {REC_W{1'b0}};
        slot_we  = slot_rank < push_total;
        for (m = 0; m < N_CAV; m = m + 1) begin
          if (tf_trip_rise[m] && rise_rank[m] == slot_rank) slot_rec = slot_rec | rise_rec[m];
        end
      end

      always @(posedge clk) begin
        if (slot_we) fifo_mem[e] <= slot_rec;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr  <= {PTR_W{1'b0}};
      rd_ptr  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr  <= wr_ptr + push_total[PTR_W-1:0];
      rd_ptr  <= rd_ptr + {{(PTR_W - 1) {1'b0}}, pop_vld};
      count_q <= count_q + push_total - {{(COUNT_W - 1) {1'b0}}, pop_vld};
    end
  end

  // OUTPUTS
  assign tf_push_rec = first_rec;
  assign tf_overflow = rise_total > room;
  assign tf_count    = count_q;
  assign tf_rec      = (count_q == {COUNT_W{1'b0}}) ? {REC_W{1'b0}} : fifo_mem[rd_ptr];

endmodule
