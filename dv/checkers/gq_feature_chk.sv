module gq_feature_chk #(
    parameter int N_CAV   = 8,
    parameter int CAV_W   = 3,
    parameter int LATENCY = 40,
    parameter int CR_LAT  = 20
) (
    input logic             clk,
    input logic             rst_n,
    input logic             smp_vld,
    input logic [CAV_W-1:0] smp_cav,
    input logic             smp_last,
    input logic             smp_inwin,
    input logic             write,
    input logic [CAV_W-1:0] write_cav,
    input logic             cr_in_vld,
    input logic             cr_vld,
    input logic             fwd_vld
);

  // FEATURES WRITTEN IN TIME
  // smp_vld follows the accepting edge by one cycle, so the write must come
  // within LATENCY - 1 edges of it. The closing samples of one cavity can be
  // WINDOW_BEATS cycles apart, so up to DEPTH of its windows can be in the
  // front end at once. Each is aged on its own, and the writes come in
  // closing order.
  localparam int WINDOW_BEATS = 16;  // two beats for each of eight samples
  localparam int DEPTH = (LATENCY - 1) / WINDOW_BEATS + 1;

  for (genvar c = 0; c < N_CAV; c++) begin : g_cav
    int age[DEPTH];
    int count;
    int shift;  // 1 when a write takes the oldest window
    int kept;
    logic close;
    logic wrote;
    logic push;

    assign close = smp_vld && smp_inwin && smp_last && smp_cav == c;
    assign wrote = write && write_cav == c;
    assign shift = int'(wrote && count > 0);
    assign kept  = count - shift;
    assign push  = close && kept < DEPTH;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= 0;
      end else begin
        for (int n = 0; n < DEPTH; n++) if (n + shift < DEPTH) age[n] <= age[n+shift] + 1;
        if (push) age[kept] <= 1;
        count <= kept + int'(push);
      end
    end

    a_features_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) count > 0 |-> age[0] < LATENCY);

    a_write_needs_window :
    assert property (@(posedge clk) disable iff (!rst_n) wrote |-> count > 0);

    a_windows_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n) close |-> kept < DEPTH);
  end

  // CORDIC OCCUPANCY
  // The probe and the forward vector of a sample take consecutive slots.
  a_cordic_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(smp_vld && fwd_vld));

  a_cordic_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) smp_vld |=> cr_in_vld && fwd_vld);

  a_cordic_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cr_in_vld |-> ##CR_LAT cr_vld);

  a_cordic_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !cr_in_vld |-> ##CR_LAT !cr_vld);

endmodule

bind gq_feature gq_feature_chk #(
    .N_CAV  (N_CAV),
    .CAV_W  (CAV_W),
    .LATENCY(GQ_FE_LATENCY),
    .CR_LAT (GQ_CORDIC_ITER + 4)
) u_feature_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .smp_vld  (smp_vld),
    .smp_cav  (smp_cav),
    .smp_last (smp_last),
    .smp_inwin(smp_inwin),
    .write    (write),
    .write_cav(fe_cav_q[MAP_LAT+1]),
    .cr_in_vld(u_sample_calc.cr_in_vld),
    .cr_vld   (u_sample_calc.cr_vld),
    .fwd_vld  (u_sample_calc.fe_tag_q[1][0])
);
