// DPI binding check of the reference model.
module tb_model_dpi;
  `include "gq_model.svh"

  int failures = 0;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $display("FAIL %s", what);
    end
  endtask

  function automatic bit ready_is(longint cycle, int valid, int seq, int ready, int why);
    longint detail[5];
    return gqm_tready(cycle, valid, seq, detail) == ready && detail[0] == longint'(why);
  endfunction

  initial begin
    string text;
    int crc;
    int amp, ang, saturated, data, mask, valid, flags;
    int iq[6];
    int values[8];
    int ramp[8];
    int raw[8];
    int scores[8];
    longint features[8];
    longint ref_cycle;
    longint now;
    longint head;

    // ARITHMETIC
    text = "123456789";
    crc  = -1;
    foreach (text[k]) crc = dpi_crc32_update(crc, int'(text[k]));
    check((crc ^ 32'hFFFF_FFFF) == 32'hCBF4_3926, "crc32 check value");
    check(dpi_requant(64'sd5, 0, 1, 1, 0) == 2, "requant tie");
    check(dpi_requant(-64'sd5, 0, 1, 1, 1) == 0, "requant relu");
    check(dpi_rhe(-64'sd5, 1) == -2, "rhe tie");
    check(dpi_sat(64'sd300, 8) == 127, "sat");
    dpi_cordic(1000, 0, amp, ang);
    check(amp >= 995 && amp <= 1005 && ang >= -50 && ang <= 50, "cordic on the axis");
    check(dpi_feature_map(64'sd300, 100, 1, 0, saturated) == 127 && saturated == 1,
          "feature map saturation");
    iq = '{1000, 0, 1000, 0, 0, 0};
    dpi_sample_values(iq, 65535, 0, 0, 0, 0, 0, 0, values);
    check(values[0] == amp && values[1] == 0 && values[3] == 1000000, "sample values");
    foreach (ramp[k]) ramp[k] = 8 * k;
    dpi_window_features(ramp, ramp, ramp, ramp, ramp, ramp, raw);
    check(raw[0] == 28 && raw[6] == 56 && raw[7] == 56, "window features");

    // BLOCK MODEL
    gqm_reset(1, 16, 4, 0);
    check(gqm_apb_read(32'h000, 2, data, mask) == 0 && data == 32'h4751_4453 && mask == -1, "ID");
    check(gqm_apb_write(32'h010, 1, 4) == 0, "CAV_EN");
    gqm_withhold(0, 0);
    for (int k = 0; k < 8; k++) begin
      check(gqm_sample(longint'(10 + 166 * k), 0, k, 1000, 0, 1000, 0, 0, 0) == 0, "sample");
    end
    check(gqm_eval_count() == 1, "one evaluation");
    check(gqm_eval_get(0, ref_cycle, valid, features, scores, flags
          ) == 0 && valid == 1 && ref_cycle == 10 + 166 * 7 && flags == 32'h1_0000,
          "evaluation record");
    check(features[0][7:0] == 8'h7F && scores[0] == 0, "features and score of an empty bank");
    check(gqm_eval_decided(0, scores) == 1, "withheld decision");

    check(gqm_eval_missed(0) == 0, "no miss yet");
    gqm_schedule_error(longint'(10 + 166 * 7 + 4), 0);
    check(gqm_apb_read(32'h1BC, longint'(10 + 166 * 7 + 6), data, mask) == 0 && data == 1,
          "SCHED_ERR");
    check(gqm_disarm_cause() == 32'h7, "disarm causes");
    gqm_stall(longint'(10 + 166 * 8));

    // INPUT SLICE
    // A closing beat 0 of window 2 waits at the slice output while window 0 is read, and the
    // port shows when the read ends.
    now = 10 + 166 * 8 + 1;
    check(gqm_beat(now, 1, 23, 0, 0, 1) == 0, "beat 0 transferred");
    gqm_advance(now - 1);
    check(ready_is(now, 1, 23, GQM_READY_TAKE, GQM_BEAT_ROOM), "slice empty");
    check(gqm_beat(now + 1, 1, 'h1234, 0, 1, 1) == 0, "beat 1 transferred");
    gqm_advance(now);
    check(ready_is(now + 1, 1, 0, GQM_READY_TAKE, GQM_BEAT_ROOM), "one beat held");
    check(gqm_beat(now + 2, 0, 0, 0, 0, 0) == 0, "slice full");
    gqm_port_sample(now + 1, 0, 23, 1000, 0, 1000, 0, 0, 0);
    gqm_advance(now + 1);
    check(ready_is(now + 2, 0, 0, GQM_READY_EITHER, GQM_BEAT_READING), "release free");
    check(gqm_beat(now + 3, 0, 0, 0, 0, 1) == 0, "room again");
    gqm_advance(now + 2);
    check(gqm_beat(now + 4, 0, 0, 0, 0, 1) == 1, "release seen");
    check(gqm_slice_exit(now, head) == now + 2 && head == now + 1, "beat 0 left the slice");
    gqm_hold_release(5);
    gqm_advance(now + 3);
    check(gqm_recovery_cycle() == -1 && gqm_bound_due() == -1, "no stall bound reached");
    gqm_bank_access(now + 6, 2);
    check(gqm_apb_write(32'h084, 2, now + 9) == 1, "read command to the active bank");
    check(gqm_error() == "", "no API misuse");

    if (failures == 0) $display("PASS model_dpi");
    $finish;
  end
endmodule
