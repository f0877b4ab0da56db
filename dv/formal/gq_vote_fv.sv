module gq_vote_fv (
    input logic        clk,
    input logic        dec_vld,
    input logic        dec_cav,
    input logic [ 7:0] dec_score,
    input logic [ 1:0] bs_hit,
    input logic [ 1:0] bs_level,
    input logic        armed,
    input logic        cfg_policy,
    input logic [ 1:0] cfg_cav_en,
    input logic [ 7:0] cfg_trip_hi,
    input logic [ 7:0] cfg_trip_lo,
    input logic [ 7:0] cfg_persist,
    input logic        clear_vld,
    input logic [ 1:0] clear_mask,
    input logic [15:0] bad_cnt,
    input logic [ 1:0] bad_trip,
    input logic [ 5:0] bad_cause,
    input logic [ 1:0] faulty
);

  localparam int N_CAV = 2;
  localparam int CNT_W = 16;
  localparam int CAUSE_W = 6;
  localparam int PHASE_W = 3;

  // RESET
  logic rst_n;
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // FAULTY COPY
  // In every cycle one decision copy, chosen freely and possibly a different
  // one each cycle, shows any state. A fixed faulty copy is a special case.
  always_comb assume (faulty < 2'd3);

  // TRIPLICATED PATH
  logic [  CNT_W-1:0] cnt       [3];
  logic [  N_CAV-1:0] trip      [3];
  logic [CAUSE_W-1:0] cause     [3];
  logic [  CNT_W-1:0] real_cnt  [3];
  logic [  N_CAV-1:0] real_trip [3];
  logic [CAUSE_W-1:0] real_cause[3];
  logic [PHASE_W-1:0] phase     [3];
  logic [  CNT_W-1:0] vt_cnt;
  logic [  N_CAV-1:0] vt_trip;
  logic [CAUSE_W-1:0] vt_cause;
  logic [PHASE_W-1:0] vt_phase;
  logic [  N_CAV-1:0] pins      [3];
  logic [        2:0] sum;

  for (genvar k = 0; k < 3; k++) begin : g_copy
    gq_decide #(
        .N_CAV(N_CAV)
    ) u_decide (
        .clk        (clk),
        .rst_n      (rst_n),
        .dec_vld    (dec_vld),
        .dec_cav    (dec_cav),
        .dec_score  (dec_score),
        .bs_hit     (bs_hit),
        .bs_level   (bs_level),
        .armed      (armed),
        .cfg_policy (cfg_policy),
        .cfg_cav_en (cfg_cav_en),
        .cfg_trip_hi(cfg_trip_hi),
        .cfg_trip_lo(cfg_trip_lo),
        .cfg_persist(cfg_persist),
        .clear_vld  (clear_vld),
        .clear_mask (clear_mask),
        .vt_cnt     (vt_cnt),
        .vt_trip    (vt_trip),
        .vt_cause   (vt_cause),
        .dc_cnt     (real_cnt[k]),
        .dc_trip    (real_trip[k]),
        .dc_cause   (real_cause[k])
    );

    assign cnt[k]   = faulty == k ? bad_cnt : real_cnt[k];
    assign trip[k]  = faulty == k ? bad_trip : real_trip[k];
    assign cause[k] = faulty == k ? bad_cause : real_cause[k];

    gq_permit #(
        .N_CAV(N_CAV)
    ) u_permit (
        .clk       (clk),
        .rst_n     (rst_n),
        .vt_trip   (vt_trip),
        .vt_phase  (vt_phase),
        .cfg_cav_en(cfg_cav_en),
        .pmt_phase (phase[k]),
        .pmt_cav   (pins[k]),
        .pmt_sum   (sum[k])
    );
  end

  gq_vote #(
      .N_CAV(N_CAV)
  ) u_vote (
      .cnt0    (cnt[0]),
      .cnt1    (cnt[1]),
      .cnt2    (cnt[2]),
      .trip0   (trip[0]),
      .trip1   (trip[1]),
      .trip2   (trip[2]),
      .cause0  (cause[0]),
      .cause1  (cause[1]),
      .cause2  (cause[2]),
      .phase0  (phase[0]),
      .phase1  (phase[1]),
      .phase2  (phase[2]),
      .vt_cnt  (vt_cnt),
      .vt_trip (vt_trip),
      .vt_cause(vt_cause),
      .vt_phase(vt_phase)
  );

  // FAULT-FREE REFERENCE
  // A single copy that steps from its own state is the path with no fault.
  logic [  CNT_W-1:0] ref_cnt;
  logic [  N_CAV-1:0] ref_trip;
  logic [CAUSE_W-1:0] ref_cause;
  logic [PHASE_W-1:0] ref_phase;
  logic [  N_CAV-1:0] ref_pins;
  logic               ref_sum;

  gq_decide #(
      .N_CAV(N_CAV)
  ) u_ref_decide (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_vld    (dec_vld),
      .dec_cav    (dec_cav),
      .dec_score  (dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (armed),
      .cfg_policy (cfg_policy),
      .cfg_cav_en (cfg_cav_en),
      .cfg_trip_hi(cfg_trip_hi),
      .cfg_trip_lo(cfg_trip_lo),
      .cfg_persist(cfg_persist),
      .clear_vld  (clear_vld),
      .clear_mask (clear_mask),
      .vt_cnt     (ref_cnt),
      .vt_trip    (ref_trip),
      .vt_cause   (ref_cause),
      .dc_cnt     (ref_cnt),
      .dc_trip    (ref_trip),
      .dc_cause   (ref_cause)
  );

  gq_permit #(
      .N_CAV(N_CAV)
  ) u_ref_permit (
      .clk       (clk),
      .rst_n     (rst_n),
      .vt_trip   (ref_trip),
      .vt_phase  (ref_phase),
      .cfg_cav_en(cfg_cav_en),
      .pmt_phase (ref_phase),
      .pmt_cav   (ref_pins),
      .pmt_sum   (ref_sum)
  );

  // PROPERTIES
  // The healthy copies and the phase counters track the reference, which is
  // also what lets induction close.
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 3; k++) begin
        assert (phase[k] == ref_phase);
        if (faulty != k) begin
          assert (real_trip[k] == ref_trip);
          assert (real_cnt[k] == ref_cnt);
          assert (real_cause[k] == ref_cause);
        end
      end
      assert (vt_trip == ref_trip);
      assert (vt_cnt == ref_cnt);
      assert (vt_cause == ref_cause);
      assert (pins[0] == ref_pins && pins[1] == ref_pins && pins[2] == ref_pins);
      assert (sum == {3{ref_sum}});
    end
  end

  // COVER
  // Trips of cavity 0 by each cause after a clear, with the faulty copy
  // voting against them, and clears that the faulty copy tries to hold off.
  logic [N_CAV-1:0] ref_trip_prev;
  logic             trip_rise;
  logic             trip_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_trip_prev <= '1;
    else ref_trip_prev <= ref_trip;
  end

  assign trip_rise = ref_trip[0] && !ref_trip_prev[0];
  assign trip_fall = !ref_trip[0] && ref_trip_prev[0];

  always_comb begin
    if (rst_n) begin
      cover (trip_fall);
      cover (trip_fall && bad_trip[0]);
      cover (trip_rise && ref_cause[2:0] == 3'b001);
      cover (trip_rise && ref_cause[2:0] == 3'b010);
      cover (trip_rise && ref_cause[2:0] == 3'b100);
      cover (trip_rise && ref_cause[2:0] == 3'b001 && !bad_trip[0]);
      cover (ref_pins[0] && !ref_trip[0] && bad_trip[0]);
      cover (ref_trip[0] && ref_trip_prev[0] && ref_cause[2:0] == 3'b001 && !bad_trip[0]);
      cover (faulty == 2'd1 && bad_trip != real_trip[1] && bad_cnt != real_cnt[1]);
    end
  end

endmodule
