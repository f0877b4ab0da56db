class gq_tests_trip_burst extends gq_tests_dma_status;
  localparam int BURST_WINDOWS = 6;
  localparam int BEHIND = 3;  // evaluations the model holds that the block has not ended

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "trip_burst": trip_burst();
      default: super.run(name);
    endcase
  endtask

  // BACKSTOP TRIP BEHIND QUEUED EVALUATIONS
  // Windows go out back to back at the full AXI rate, so evaluations wait behind each other.
  // Once the model holds BEHIND evaluations that EVAL_COUNT does not yet show, BS_PR of cavity 0
  // drops to 0 in a stall and its next sample trips. The record then carries the score of an evaluation
  // older than the two latest the model has at the trip cycle, and the scoreboard must accept
  // it. The refill phase after reset keeps the scores of successive evaluations apart.
  task trip_burst();
    gq_record rec = env.load_record(record_name("steady"));
    int trips;
    int record[5];
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    trips = env.sb.trips_seen;
    fork
      overrun(BURST_WINDOWS, 0);
      trip_behind(0, trips);
    join
    wait_between_samples(0);
    env.write(gq_regs::bs_pr(0), 'h7FFFFFFF);
    if (env.sb.trips_seen != trips + 1)
      gq_log::error($sformatf(
                    "%0d model trips during the burst, one wanted", env.sb.trips_seen - trips));
    env.pop_trip(record);
    expect_old_score(trips, record[0]);
    env.finish();
  endtask

  // The level write waits for a stall that has kept the cavity's samples away for 56 cycles,
  // because a write against a sample still on its way to the backstop is not specified.
  task trip_behind(int c, int trips);
    int count;
    longint done;
    longint latest;
    longint limit = vif.cycle + longint'(BURST_WINDOWS + 4) * env.TICK;
    do begin
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, count, done);
    end while ((gqm_eval_count() - count < BEHIND || vif.cycle < env.stream.last_accept[c] + 56) &&
               vif.cycle < limit);
    if (vif.cycle >= limit) begin
      gq_log::error($sformatf(
                    "the block never fell %0d evaluations behind the model in a stall", BEHIND));
      return;
    end
    latest = env.stream.last_accept[c];
    env.write(gq_regs::bs_pr(c), 0);
    if (env.stream.last_accept[c] != latest)
      gq_log::error($sformatf("a sample of cavity %0d came during the BS_PR write", c));
    env.wait_model_trips(trips + 1, 2);
  endtask

  // The case is reached only when the score read differs from that of the latest evaluation
  // the model has at the trip cycle and from that of the one before.
  function void expect_old_score(int trip, int record);
    int model_record[5];
    int decided[8];
    longint trip_cycle, ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    int c, score, index;
    void'(gqm_trip_get(trip, model_record, trip_cycle));
    c = model_record[0] & 7;
    score = (record >> 16) & 'hFF;
    for (index = env.sb.evals_seen - 1; index > 0; index--) begin
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      if (ref_cycle <= trip_cycle) break;
    end
    for (int e = index; e >= index - 1 && e >= 0; e--) begin
      void'(gqm_eval_decided(e, decided));
      if (score == (decided[c] & 'hFF))
        gq_log::error($sformatf(
                      "record score %0d is that of evaluation %0d, the latest or the one before at trip cycle %0d, so the record shows no lag"
                          ,
                      score,
                      e,
                      trip_cycle
                      ));
    end
    gq_log::info($sformatf(
                 "trip of cavity %0d in cycle %0d: record score %0d, latest model evaluation %0d",
                 c,
                 trip_cycle,
                 score,
                 index
                 ));
  endfunction
endclass
