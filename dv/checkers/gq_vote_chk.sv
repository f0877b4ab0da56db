module gq_vote_chk #(
    parameter int N_CAV = 8
) (
    input logic               clk,
    input logic [N_CAV*8-1:0] cnt0,
    input logic [N_CAV*8-1:0] cnt1,
    input logic [N_CAV*8-1:0] cnt2,
    input logic [  N_CAV-1:0] trip0,
    input logic [  N_CAV-1:0] trip1,
    input logic [  N_CAV-1:0] trip2,
    input logic [N_CAV*3-1:0] cause0,
    input logic [N_CAV*3-1:0] cause1,
    input logic [N_CAV*3-1:0] cause2,
    input logic [        2:0] phase0,
    input logic [        2:0] phase1,
    input logic [        2:0] phase2,
    input logic [N_CAV*8-1:0] vt_cnt,
    input logic [  N_CAV-1:0] vt_trip,
    input logic [N_CAV*3-1:0] vt_cause,
    input logic [        2:0] vt_phase
);

  // COPIES BY CAVITY
  logic [7:0] cnt  [3] [N_CAV];
  logic       trip [3] [N_CAV];
  logic [2:0] cause[3] [N_CAV];
  logic [2:0] phase[3];

  always_comb begin
    for (int c = 0; c < N_CAV; c++) begin
      cnt[0][c]   = cnt0[8*c+:8];
      cnt[1][c]   = cnt1[8*c+:8];
      cnt[2][c]   = cnt2[8*c+:8];
      trip[0][c]  = trip0[c];
      trip[1][c]  = trip1[c];
      trip[2][c]  = trip2[c];
      cause[0][c] = cause0[3*c+:3];
      cause[1][c] = cause1[3*c+:3];
      cause[2][c] = cause2[3*c+:3];
    end
  end

  assign phase[0] = phase0;
  assign phase[1] = phase1;
  assign phase[2] = phase2;

  // TWO AGREEING COPIES DECIDE
  // Each field of each cavity is checked for each pair of copies, so a third
  // copy that differs can neither raise nor mask a trip, nor move a count, a
  // cause or the permit phase.
  for (genvar p = 0; p < 3; p++) begin : g_pair
    localparam int A = p == 2 ? 1 : 0;
    localparam int B = p == 0 ? 1 : 2;

    for (genvar c = 0; c < N_CAV; c++) begin : g_cav
      a_cnt :
      assert property (@(posedge clk) cnt[A][c] == cnt[B][c] |-> vt_cnt[8*c+:8] == cnt[A][c]);

      a_trip :
      assert property (@(posedge clk) trip[A][c] == trip[B][c] |-> vt_trip[c] == trip[A][c]);

      a_cause :
      assert
          property (@(posedge clk) cause[A][c] == cause[B][c] |-> vt_cause[3*c+:3] == cause[A][c]);
    end

    a_phase :
    assert property (@(posedge clk) phase[A] == phase[B] |-> vt_phase == phase[A]);
  end

  // OUTVOTED COPIES
  // A copy that differs from the two others, by field, over all cavities
  logic odd_cnt;
  logic odd_cause;
  logic odd_trip_set;
  logic odd_trip_clear;
  logic odd_phase;

  always_comb begin
    odd_cnt        = 1'b0;
    odd_cause      = 1'b0;
    odd_trip_set   = 1'b0;
    odd_trip_clear = 1'b0;
    odd_phase      = 1'b0;
    for (int k = 0; k < 3; k++) begin
      logic [1:0] a, b;
      a = k == 0 ? 2'd1 : 2'd0;
      b = k == 2 ? 2'd1 : 2'd2;
      for (int c = 0; c < N_CAV; c++) begin
        if (cnt[a][c] == cnt[b][c] && cnt[k][c] != cnt[a][c]) odd_cnt = 1'b1;
        if (cause[a][c] == cause[b][c] && cause[k][c] != cause[a][c]) odd_cause = 1'b1;
        if (!trip[a][c] && !trip[b][c] && trip[k][c]) odd_trip_set = 1'b1;
        if (trip[a][c] && trip[b][c] && !trip[k][c]) odd_trip_clear = 1'b1;
      end
      if (phase[a] == phase[b] && phase[k] != phase[a]) odd_phase = 1'b1;
    end
  end

  c_odd_cnt :
  cover property (@(posedge clk) odd_cnt);

  c_odd_cause :
  cover property (@(posedge clk) odd_cause);

  c_odd_trip_set :
  cover property (@(posedge clk) odd_trip_set);

  c_odd_trip_clear :
  cover property (@(posedge clk) odd_trip_clear);

  c_odd_phase :
  cover property (@(posedge clk) odd_phase);

endmodule

// The voter has no clock. The checker samples at the edges of the first
// decision copy, a sibling instance that it reaches by an upward name.
bind gq_vote gq_vote_chk #(
    .N_CAV(N_CAV)
) u_vote_chk (
    .clk     (u_decide0.clk),
    .cnt0    (cnt0),
    .cnt1    (cnt1),
    .cnt2    (cnt2),
    .trip0   (trip0),
    .trip1   (trip1),
    .trip2   (trip2),
    .cause0  (cause0),
    .cause1  (cause1),
    .cause2  (cause2),
    .phase0  (phase0),
    .phase1  (phase1),
    .phase2  (phase2),
    .vt_cnt  (vt_cnt),
    .vt_trip (vt_trip),
    .vt_cause(vt_cause),
    .vt_phase(vt_phase)
);
