class gq_dry_run;
  int n_cav;
  int n_ch;
  int n_layers;
  int scores[$][8];  // per evaluation

  function new(int n_cav, int n_ch, int n_layers);
    this.n_cav = n_cav;
    this.n_ch = n_ch;
    this.n_layers = n_layers;
  endfunction

  // The model runs alone before the block leaves reset, which resets it again. It takes the
  // same register writes and bank image as the test, with the bank swap before the first
  // sample, so its scores from RF evaluations after the real swap on match the real run.
  function void run(gq_image image, gq_record rec, int enable_mask, int extra_offset[$],
                    int extra_value[$], int samples);
    longint cycle = 10;
    int data[8];
    gqm_reset(n_cav, n_ch, n_layers, 0);
    foreach (image.reg_offset[k])
    if (!is_foreign(image.reg_offset[k]))
      void'(gqm_apb_write(image.reg_offset[k], image.reg_value[k], cycle++));
    if (rec.have_calib)
      for (int c = 0; c < n_cav && c < rec.cavities; c++) begin
        void'(gqm_apb_write(gq_regs::cal_kf(c), rec.cal_kf(c), cycle++));
        void'(gqm_apb_write(gq_regs::cal_kr(c), rec.cal_kr(c), cycle++));
        void'(gqm_apb_write(gq_regs::cal_ku(c), rec.cal_ku(c), cycle++));
        void'(gqm_apb_write(gq_regs::phi_ref(c), rec.cal_phi(c), cycle++));
      end
    foreach (extra_offset[k]) void'(gqm_apb_write(extra_offset[k], extra_value[k], cycle++));
    void'(gqm_apb_write(gq_regs::CAV_EN, enable_mask, cycle++));
    foreach (image.words[key]) begin
      data = image.words[key];
      void'(gqm_bank_write(1, key / 2, key % 2, data));
    end
    void'(gqm_apb_write(gq_regs::SWAP, 1, cycle++));
    void'(gqm_swap_effect(cycle++));
    cycle = 2000;
    scores.delete();
    for (int k = 0; k < samples; k++) begin
      for (int c = 0; c < n_cav; c++) begin
        int rc = c % rec.cavities;
        int s = k % rec.samples;
        void'(gqm_sample(
            cycle + (longint'(k) * 333) / 2 + 2 * c,
            c,
            k & 'hFFFF,
            rec.value(
                s, rc, 0
            ),
            rec.value(
                s, rc, 1
            ),
            rec.value(
                s, rc, 2
            ),
            rec.value(
                s, rc, 3
            ),
            rec.value(
                s, rc, 4
            ),
            rec.value(
                s, rc, 5)
        ));
      end
      while (scores.size() < gqm_eval_count()) begin
        longint ref_cycle;
        longint features[8];
        int eval_scores[8];
        int valid, flags;
        void'(gqm_eval_get(scores.size(), ref_cycle, valid, features, eval_scores, flags));
        scores.push_back(eval_scores);
      end
    end
  endfunction

  function bit is_foreign(int offset);
    if (offset >= 'h400 && offset < 'h800) return (offset - 'h400) / 64 >= n_cav;
    if (offset >= 'h800 && offset < 'h900) return ((offset & 'hFF) / 16) % 8 >= n_cav;
    return 0;
  endfunction

  // Chooses TRIP_HI (also used as TRIP_LO) and PERSIST so that, for an arming anywhere from
  // arm_first to first_eval - 1, the first network alarm is that of cavity target alone, at
  // one evaluation from first_eval to last_eval. Returns that evaluation, or -1.
  function int choose_levels(int target, int enable_mask, int arm_first, int first_eval,
                             int last_eval, output int level, output int persist);
    int levels[$];
    level   = 0;
    persist = 0;
    for (int e = first_eval; e <= last_eval && e < scores.size(); e++)
    levels.push_back(scores[e][target]);
    levels.sort();
    for (int p = 1; p <= 3; p++)
    foreach (levels[n]) begin
      int alarm = -1;
      bit good = 1;
      if (n > 0 && levels[n] == levels[n-1]) continue;
      for (int arm = arm_first; arm < first_eval && good; arm++) begin
        int cavities;
        int at = first_alarm(levels[n], p, enable_mask, arm, last_eval, cavities);
        if (at < first_eval || cavities != (1 << target) || (alarm >= 0 && at != alarm)) good = 0;
        alarm = at;
      end
      if (good) begin
        level   = levels[n];
        persist = p;
        return alarm;
      end
    end
    return -1;
  endfunction

  // Persistence counts of the enabled cavities from the arming on, with TRIP_LO equal to
  // TRIP_HI. Returns the first evaluation with an alarm and the cavities alarming there.
  function int first_alarm(int level, int persist, int enable_mask, int arm, int last_eval,
                           output int cavities);
    int count[8];
    cavities = 0;
    for (int c = 0; c < 8; c++) count[c] = 0;
    for (int e = arm; e <= last_eval && e < scores.size(); e++) begin
      for (int c = 0; c < n_cav; c++) begin
        if (!enable_mask[c]) continue;
        count[c] = scores[e][c] >= level ? count[c] + 1 : 0;
        if (count[c] >= persist) cavities |= 1 << c;
      end
      if (cavities != 0) return e;
    end
    return -1;
  endfunction
endclass
