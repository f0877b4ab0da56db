class gq_tests_feature extends gq_tests;
  // Energy balance limits of the interface specification, as fractions of the forward term
  localparam int BLOCK_SAMPLES = 128;
  localparam real STEADY_BOUND = 0.125;
  localparam real COLLAPSE_RISE = 4.0;
  localparam int TRIP_WITHIN = 20;  // samples after the collapse sample

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "pd_residual": pd_residual();
      default: super.run(name);
    endcase
  endtask

  // ENERGY BALANCE RESIDUAL
  // Pd of every sample comes from the model. The steady cavities and the quench cavity ahead
  // of its precursor must keep every 128-sample mean of Pd within the steady bound, and the
  // collapse must lift it. The block is then run with BS_PD of each steady cavity at its
  // largest Pd, so that any sample where the block's Pd exceeds the model's trips, and with
  // the quench cavity's BS_PD at three times its largest steady |Pd|, where the first sample
  // above it must trip the permit.
  task pd_residual();
    gq_record rec = env.load_record(record_name("quench"));
    int offsets[$];
    int values[$];
    int target, precursor, collapse, last, hit, level;
    int pd[][];
    longint forward[][];
    longint highest[8];
    longint steady_peak;
    int blocks = 0;
    real worst = 0.0;
    real rise;
    if (rec == null) return;
    if (rec.event_cavity.size() == 0) begin
      gq_log::error("quench record has no events");
      return;
    end
    target = rec.event_cavity[0];
    precursor = rec.event_precursor[0];
    collapse = rec.event_collapse[0];
    last = collapse + 12 * 8;
    if (last >= rec.samples) begin
      gq_log::error("the quench record ends too soon after its collapse");
      return;
    end

    // MODEL VALUES
    pd = new[n_cav];
    forward = new[n_cav];
    for (int c = 0; c < n_cav; c++) begin
      int previous[8];
      pd[c] = new[last];
      forward[c] = new[last];
      highest[c] = -(64'sd1 << 40);
      for (int k = 0; k < last; k++) begin
        int iq[6];
        int sample[8];
        for (int j = 0; j < 6; j++) iq[j] = rec.value(k, c, j);
        dpi_sample_values(iq, rec.cal_kf(c), rec.cal_kr(c), rec.cal_ku(c), rec.cal_phi(c), k > 0,
                          previous[0], previous[2], sample);
        pd[c][k] = sample[6];
        forward[c][k] = (longint'(unsigned'(rec.cal_kf(c))) * longint'(sample[3])) >>> 20;
        if (sample[6] > highest[c]) highest[c] = sample[6];
        previous = sample;
      end
    end

    // STEADY RESIDUAL
    for (int c = 0; c < n_cav; c++) begin
      int end_sample = c == target ? precursor : last;
      for (int b = 0; (b + 1) * BLOCK_SAMPLES <= end_sample; b++) begin
        real sum_pd = 0.0;
        real sum_forward = 0.0;
        real ratio;
        for (int k = b * BLOCK_SAMPLES; k < (b + 1) * BLOCK_SAMPLES; k++) begin
          sum_pd += real'(pd[c][k]);
          sum_forward += real'(forward[c][k]);
        end
        ratio = (sum_pd < 0 ? -sum_pd : sum_pd) / sum_forward;
        if (ratio > worst) worst = ratio;
        blocks++;
        if (ratio > STEADY_BOUND)
          gq_log::error($sformatf(
                        "cavity %0d samples %0d to %0d: mean Pd is %.3f of the forward term, bound %.3f"
                            ,
                        c,
                        b * BLOCK_SAMPLES,
                        (b + 1) * BLOCK_SAMPLES - 1,
                        ratio,
                        STEADY_BOUND
                        ));
      end
    end
    gq_log::info($sformatf(
                 "steady residual: %0d blocks of %0d samples, largest |mean Pd| %.4f of the forward term"
                     ,
                 blocks,
                 BLOCK_SAMPLES,
                 worst
                 ));
    expect_at_least("steady blocks checked", blocks, 8 * (n_cav - 1));

    // COLLAPSE
    begin
      real sum_pd = 0.0;
      real sum_forward = 0.0;
      for (int k = collapse; k < collapse + 32; k++) begin
        sum_pd += real'(pd[target][k]);
        sum_forward += real'(forward[target][k]);
      end
      rise = sum_pd / sum_forward;
      gq_log::info($sformatf(
                   "cavity %0d: mean Pd over the 32 samples from the collapse is %.1f times the forward term"
                       ,
                   target,
                   rise
                   ));
      if (rise < COLLAPSE_RISE)
        gq_log::error($sformatf("the collapse lifts mean Pd to only %.2f of the forward term", rise
                      ));
    end

    // BACKSTOP LEVELS
    steady_peak = 0;
    for (int k = 0; k < precursor; k++) begin
      longint size = pd[target][k] < 0 ? -longint'(pd[target][k]) : longint'(pd[target][k]);
      if (size > steady_peak) steady_peak = size;
    end
    level = int'(3 * steady_peak);
    hit   = -1;
    for (int k = 0; k < last && hit < 0; k++) if (pd[target][k] > level) hit = k;
    gq_log::info($sformatf(
                 "cavity %0d: BS_PD %0d, three times the largest steady |Pd|, first exceeded by sample %0d, collapse at %0d"
                     ,
                 target,
                 level,
                 hit,
                 collapse
                 ));
    if (hit < precursor || hit > collapse + TRIP_WITHIN) begin
      gq_log::error("the quench cavity's first Pd above BS_PD is not at its collapse");
      return;
    end
    for (int c = 0; c < n_cav; c++) begin
      offsets.push_back(gq_regs::bs_pd(c));
      values.push_back(c == target ? level : int'(highest[c]));
      offsets.push_back(gq_regs::bs_d(c));
      values.push_back('h7FFFFFFF);
      offsets.push_back(gq_regs::bs_pr(c));
      values.push_back('h7FFFFFFF);
    end
    env.stream.accepted_at[8*hit+target] = -1;

    // RUN
    bring_up_with(rec, all_cav, offsets, values);
    while (env.stream.next_k < hit + 16 && env.stream.next_k < last) @(negedge vif.clk);
    env.wait_cycles(200);
    expect_at_least("backstop drops measured", env.permits.backstop_drops, 1);
    // The sample is accepted when its beat 1 leaves the input slice, a cycle after the port.
    if (env.sb.record_cause[target] != 2 || env.sb.record_cycle[target] !=
        env.stream.accepted_at[8*hit+target] + 1 + gq_scoreboard::HIT_DELAY)
      gq_log::error($sformatf(
                    "cavity %0d: the model's backstop trip at %0d is not sample %0d (%0d)",
                    target,
                    env.sb.record_cycle[target],
                    hit,
                    env.stream.accepted_at[8*hit+target]
                    ));
    for (int c = 0; c < n_cav; c++)
      if (c != target && env.sb.record_cause[c] != 0)
        gq_log::error($sformatf(
                      "steady cavity %0d tripped with cause %0b", c, env.sb.record_cause[c]));
    gq_log::info($sformatf(
                 "backstop drops %0d, worst %0d cycles after the sample's beat",
                 env.permits.backstop_drops,
                 env.permits.backstop_worst
                 ));
    env.finish();
  endtask
endclass
