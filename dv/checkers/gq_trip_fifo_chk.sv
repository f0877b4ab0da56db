module gq_trip_fifo_chk #(
    parameter int N_CAV = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [N_CAV-1:0] vt_trip,
    input logic             pop,
    input logic             tf_trip_event,
    input logic [N_CAV-1:0] tf_trip_rise,
    input logic [      4:0] tf_count,
    input logic             tf_overflow,
    input logic [    159:0] tf_rec,
    input logic [    159:0] tf_push_rec
);

  localparam logic [4:0] DEPTH = 5'd16;

  logic pushed;
  logic popped;

  assign pushed = tf_trip_event && !tf_overflow;
  assign popped = pop && tf_count != 0;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count <= DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tf_count == $past(
      tf_count
  ) + 5'($past(
      pushed
  )) - 5'($past(
      popped
  )));

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tf_overflow |-> tf_trip_event && tf_count == DEPTH && !pop);

  a_push_pop_full :
  assert property (@(posedge clk) disable iff (!rst_n) tf_trip_event && tf_count == DEPTH &&
                   pop |-> !tf_overflow);

  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tf_count == 0 |-> tf_rec == '0);

  a_first_record_shown :
  assert property (@(posedge clk) disable iff (!rst_n) pushed && tf_count == 0 |=> tf_rec == $past(
      tf_push_rec
  ));

  // EDGES
  a_rise_is_edge :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tf_trip_rise == (vt_trip & ~$past(
      vt_trip
  )));

  // Every edge leaves as a record within one pass over the cavities.
  for (genvar c = 0; c < N_CAV; c++) begin : g_cav
    a_rise_pushed :
    assert property (@(posedge clk) disable iff (!rst_n) tf_trip_rise[c] |->
                     ##[1:N_CAV+1] tf_trip_event && int'(tf_push_rec[2:0]) == c);
  end

endmodule

bind gq_trip_fifo gq_trip_fifo_chk #(
    .N_CAV(N_CAV)
) u_trip_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .vt_trip      (vt_trip),
    .pop          (pop),
    .tf_trip_event(tf_trip_event),
    .tf_trip_rise (tf_trip_rise),
    .tf_count     (tf_count),
    .tf_overflow  (tf_overflow),
    .tf_rec       (tf_rec),
    .tf_push_rec  (tf_push_rec)
);
