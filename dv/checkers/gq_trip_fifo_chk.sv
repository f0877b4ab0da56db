module gq_trip_fifo_chk #(
    parameter int N_CAV = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [N_CAV-1:0] vt_trip,
    input logic             pop,
    input logic [N_CAV-1:0] tf_trip_rise,
    input logic [      4:0] tf_count,
    input logic             tf_overflow,
    input logic [    159:0] tf_rec,
    input logic [    159:0] tf_push_rec
);

  localparam logic [4:0] DEPTH = 5'd16;

  logic [4:0] edges;
  logic [4:0] room;
  logic [4:0] pushed;
  logic       popped;

  assign popped = pop && tf_count != 0;
  assign edges  = 5'($countones(tf_trip_rise));
  assign room   = DEPTH - tf_count + 5'(popped);
  assign pushed = edges > room ? room : edges;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count <= DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tf_count == $past(
      tf_count
  ) + $past(
      pushed
  ) - 5'($past(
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

  logic [2:0] first_cav;

  always_comb begin
    first_cav = '0;
    for (int c = N_CAV - 1; c >= 0; c--) if (tf_trip_rise[c]) first_cav = 3'(c);
  end

  a_first_record_cavity :
  assert
      property (@(posedge clk) disable iff (!rst_n) edges != 0 |-> tf_push_rec[2:0] == first_cav);

endmodule

bind gq_trip_fifo gq_trip_fifo_chk #(
    .N_CAV(N_CAV)
) u_trip_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .vt_trip     (vt_trip),
    .pop         (pop),
    .tf_trip_rise(tf_trip_rise),
    .tf_count    (tf_count),
    .tf_overflow (tf_overflow),
    .tf_rec      (tf_rec),
    .tf_push_rec (tf_push_rec)
);
