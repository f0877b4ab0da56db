module tb_gq_ctrl;

  // Tasks take int arguments and use the low bits.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  // The reference and scoreboard update their own state in order within one process.
  /* verilator lint_off BLKSEQ */

  localparam int N_CAV = 8;
  localparam int CAV_W = 3;
  localparam int WATCHDOG_CYCLES = 140000;
  localparam int RANDOM_CYCLES = 30000;
  localparam int PUSH_WAIT = 2;  // trip cycle to record in the FIFO
  localparam int RETRIP_OFFSETS = 13;

  // Constants below are taken from the specification, not from the RTL
  // include files.
  localparam int FIFO_DEPTH = 16;
  localparam int CAUSE_RESET = 0;
  localparam int CAUSE_PROT = 1;
  localparam int CAUSE_ECC = 2;
  localparam int CAUSE_DEADLINE = 3;
  localparam int CAUSE_STREAM = 4;
  localparam int CAUSE_SWAP = 5;
  localparam int TRIP_NET = 1;
  localparam int TRIP_BACKSTOP = 2;
  localparam int TRIP_POLICY = 4;

  // CLOCK AND RESET
  /* verilator lint_off SYNCASYNCNET */  // bound checkers also use it in disable iff
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic   clk;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // STIMULUS
  logic               swap_req;
  logic               swap_bank;
  logic               prot_wr;
  logic               bank_wr;
  logic               bank_wr_bank;
  logic               bank_wr_busy;
  logic [       31:0] digest;
  logic [        5:0] cause_clr;
  logic [  N_CAV-1:0] cav_en;
  logic [  N_CAV-1:0] refill_full;
  logic               boundary;
  logic               wk_done;
  logic [       31:0] wk_crc;
  logic               ev_uncorr;
  logic               ev_deadline;
  logic               ev_stream;
  logic               dec_vld;
  logic [  CAV_W-1:0] dec_cav;
  logic [        7:0] dec_score;
  logic [  N_CAV-1:0] bs_hit;
  logic [  N_CAV-1:0] bs_level;
  logic               policy;
  logic [        7:0] trip_hi;
  logic [        7:0] trip_lo;
  logic [        7:0] persist;
  logic               clear_vld;
  logic [  N_CAV-1:0] clear_mask;
  logic [       63:0] tm_time;
  logic               tm_tick;
  logic               pop;

  // DUT WIRING AS IN THE TOP LEVEL
  wire                arm_armed;
  wire                arm_active_bank;
  wire                arm_bank_change;
  wire                arm_wk_start;
  wire                arm_wk_bank;
  wire  [        5:0] arm_cause;
  wire  [       31:0] arm_status;
  wire  [       31:0] arm_crc_result;
  logic               arm_swap_done;
  wire                arm_swap_take;
  wire                arm_disarm;
  wire  [N_CAV*8-1:0] dc0_cnt;
  wire  [N_CAV*8-1:0] dc1_cnt;
  wire  [N_CAV*8-1:0] dc2_cnt;
  wire  [  N_CAV-1:0] dc0_trip;
  wire  [  N_CAV-1:0] dc1_trip;
  wire  [  N_CAV-1:0] dc2_trip;
  wire  [N_CAV*3-1:0] dc0_cause;
  wire  [N_CAV*3-1:0] dc1_cause;
  wire  [N_CAV*3-1:0] dc2_cause;
  wire  [N_CAV*8-1:0] vt_cnt;
  wire  [  N_CAV-1:0] vt_trip;
  wire  [N_CAV*3-1:0] vt_cause;
  wire  [        2:0] pmt0_phase;
  wire  [        2:0] pmt1_phase;
  wire  [        2:0] pmt2_phase;
  wire  [        2:0] vt_phase;
  wire  [  N_CAV-1:0] permit0;
  wire  [  N_CAV-1:0] permit1;
  wire  [  N_CAV-1:0] permit2;
  wire  [        2:0] permit_sum;
  wire  [       63:0] tm_stamp;
  wire  [       15:0] tm_offset;
  wire  [  N_CAV-1:0] tf_trip_rise;
  wire  [        4:0] tf_count;
  wire                tf_overflow;
  wire  [   5*32-1:0] tf_rec;
  wire  [   5*32-1:0] tf_push_rec;
  wire  [N_CAV*8-1:0] tf_last_score;

  gq_arm #(
      .N_CAV(N_CAV)
  ) u_arm (
      .clk            (clk),
      .rst_n          (rst_n),
      .swap_req       (swap_req),
      .swap_bank      (swap_bank),
      .prot_wr        (prot_wr),
      .bank_wr        (bank_wr),
      .bank_wr_bank   (bank_wr_bank),
      .bank_wr_busy   (bank_wr_busy),
      .digest         (digest),
      .cause_clr      (cause_clr),
      .cfg_cav_en     (cav_en),
      .refill_full    (refill_full),
      .boundary       (boundary),
      .wk_done        (wk_done),
      .wk_crc         (wk_crc),
      .ev_uncorr      (ev_uncorr),
      .ev_deadline    (ev_deadline),
      .ev_stream      (ev_stream),
      .arm_armed      (arm_armed),
      .arm_active_bank(arm_active_bank),
      .arm_bank_change(arm_bank_change),
      .arm_wk_start   (arm_wk_start),
      .arm_wk_bank    (arm_wk_bank),
      .arm_cause      (arm_cause),
      .arm_status     (arm_status),
      .arm_crc_result (arm_crc_result),
      .arm_swap_take  (arm_swap_take),
      .arm_disarm     (arm_disarm)
  );

  // The done pulse has no port, so it is read from inside the arm monitor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_swap_done <= 1'b0;
    else arm_swap_done <= arm_swap_take;
  end

  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_vld    (dec_vld),
      .dec_cav    (dec_cav),
      .dec_score  (dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (policy),
      .cfg_cav_en (cav_en),
      .cfg_trip_hi(trip_hi),
      .cfg_trip_lo(trip_lo),
      .cfg_persist(persist),
      .clear_vld  (clear_vld),
      .clear_mask (clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc0_cnt),
      .dc_trip    (dc0_trip),
      .dc_cause   (dc0_cause)
  );

  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_vld    (dec_vld),
      .dec_cav    (dec_cav),
      .dec_score  (dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (policy),
      .cfg_cav_en (cav_en),
      .cfg_trip_hi(trip_hi),
      .cfg_trip_lo(trip_lo),
      .cfg_persist(persist),
      .clear_vld  (clear_vld),
      .clear_mask (clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc1_cnt),
      .dc_trip    (dc1_trip),
      .dc_cause   (dc1_cause)
  );

  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_vld    (dec_vld),
      .dec_cav    (dec_cav),
      .dec_score  (dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (policy),
      .cfg_cav_en (cav_en),
      .cfg_trip_hi(trip_hi),
      .cfg_trip_lo(trip_lo),
      .cfg_persist(persist),
      .clear_vld  (clear_vld),
      .clear_mask (clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc2_cnt),
      .dc_trip    (dc2_trip),
      .dc_cause   (dc2_cause)
  );

  gq_vote #(
      .N_CAV(N_CAV)
  ) u_vote (
      .cnt0    (dc0_cnt),
      .cnt1    (dc1_cnt),
      .cnt2    (dc2_cnt),
      .trip0   (dc0_trip),
      .trip1   (dc1_trip),
      .trip2   (dc2_trip),
      .cause0  (dc0_cause),
      .cause1  (dc1_cause),
      .cause2  (dc2_cause),
      .phase0  (pmt0_phase),
      .phase1  (pmt1_phase),
      .phase2  (pmt2_phase),
      .vt_cnt  (vt_cnt),
      .vt_trip (vt_trip),
      .vt_cause(vt_cause),
      .vt_phase(vt_phase)
  );

  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(cav_en),
      .pmt_phase (pmt0_phase),
      .pmt_cav   (permit0),
      .pmt_sum   (permit_sum[0])
  );

  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(cav_en),
      .pmt_phase (pmt1_phase),
      .pmt_cav   (permit1),
      .pmt_sum   (permit_sum[1])
  );

  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(cav_en),
      .pmt_phase (pmt2_phase),
      .pmt_cav   (permit2),
      .pmt_sum   (permit_sum[2])
  );

  gq_timebase u_timebase (
      .clk      (clk),
      .rst_n    (rst_n),
      .tm_time  (tm_time),
      .tm_tick  (tm_tick),
      .tm_stamp (tm_stamp),
      .tm_offset(tm_offset)
  );

  gq_trip_fifo #(
      .N_CAV(N_CAV)
  ) u_trip_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .vt_trip      (vt_trip),
      .vt_cause     (vt_cause),
      .dec_vld      (dec_vld),
      .dec_cav      (dec_cav),
      .dec_score    (dec_score),
      .armed        (arm_armed),
      .digest       (digest),
      .tm_stamp     (tm_stamp),
      .tm_offset    (tm_offset),
      .pop          (pop),
      .tf_trip_rise (tf_trip_rise),
      .tf_count     (tf_count),
      .tf_overflow  (tf_overflow),
      .tf_rec       (tf_rec),
      .tf_push_rec  (tf_push_rec),
      .tf_last_score(tf_last_score)
  );

  // REFERENCE MODEL STATE
  // Written from the Arming, Decision path and Trip records sections.
  bit             r_armed;
  bit             r_bank;
  bit             r_pending;
  bit             r_target;
  bit             r_walking;
  bit             r_ready;
  bit [     31:0] r_crc;
  bit [      5:0] r_cause;
  bit [      4:0] r_outcome;
  bit [      7:0] r_swaps;
  bit             r_wk_start;
  bit             r_wk_bank;
  bit             r_swap_done;
  bit             r_bank_change;
  bit             r_disarm;
  int             r_cnt         [N_CAV];
  bit             r_trip        [N_CAV];
  bit [      2:0] r_tcause      [N_CAV];
  bit [      2:0] r_phase;
  bit [N_CAV-1:0] r_pin;
  bit             r_sum;
  bit [     63:0] r_stamp;
  int             r_offset;
  bit [      7:0] r_score       [N_CAV];

  bit [    159:0] r_rise        [    $];  // records of the edges seen this cycle
  bit [    159:0] r_fifo        [    $];
  int             pushes;
  int             losses;
  int             swaps_taken;
  int             upsets;
  int             armed_cycles;
  int             net_trips;
  int             policy_trips;

  function automatic bit high_half(bit [2:0] phase);
    return phase < 4;
  endfunction

  task automatic ref_reset();
    r_armed = 0;
    r_bank = 0;
    r_pending = 0;
    r_target = 0;
    r_walking = 0;
    r_ready = 0;
    r_crc = 0;
    r_cause = 6'h1;
    r_outcome = 0;
    r_swaps = 0;
    r_wk_start = 0;
    r_wk_bank = 0;
    r_swap_done = 0;
    r_bank_change = 0;
    r_disarm = 0;
    for (int c = 0; c < N_CAV; c++) begin
      r_cnt[c] = 0;
      r_trip[c] = 1;
      r_tcause[c] = 0;
      r_score[c] = 0;
    end
    r_rise.delete();
    r_phase = 0;
    r_pin = 0;
    r_sum = 0;
    r_stamp = 0;
    r_offset = 0;
    r_fifo.delete();
  endtask

  // One clock edge of the reference, from the inputs of the closing cycle.
  task automatic ref_step();
    bit take, match, refill_ok, same, no_cause, result, disarm_ev, restart, target_wr, done_ok;
    bit next_armed;
    bit policy_drop;
    int threshold;
    int cnt_new[N_CAV];
    bit trip_new[N_CAV];
    bit [2:0] tcause_new[N_CAV];
    bit [2:0] phase_new;
    bit [159:0] rec;

    // arming
    take = r_pending && r_ready && boundary && !(bank_wr_busy && bank_wr_bank == r_target);
    match = r_crc == digest;
    refill_ok = 1;
    for (int c = 0; c < N_CAV; c++) if (cav_en[c] && !refill_full[c]) refill_ok = 0;
    same = r_target == r_bank;
    no_cause = r_cause == 0;
    result = match && same && cav_en != 0 && refill_ok && no_cause;
    disarm_ev = prot_wr || ev_uncorr || ev_deadline || ev_stream;
    target_wr = bank_wr && bank_wr_bank == r_target;
    restart = swap_req || (r_pending && !take && (prot_wr || target_wr));
    done_ok = wk_done && r_walking && !restart && !r_wk_start;
    next_armed = take ? result && !disarm_ev : r_armed && !disarm_ev;

    // decisions, from the voted state of this cycle
    policy_drop = !r_armed && policy;
    threshold = persist == 0 ? 1 : persist;
    for (int c = 0; c < N_CAV; c++) begin
      bit mine, alarm, set_net, set_any, clear_ok;
      bit [2:0] cause;
      mine = dec_vld && dec_cav == c && cav_en[c];
      cnt_new[c] = r_cnt[c];
      if (!r_armed) cnt_new[c] = 0;
      else if (mine && $signed(dec_score) >= $signed(trip_hi))
        cnt_new[c] = r_cnt[c] == 255 ? 255 : r_cnt[c] + 1;
      else if (mine && $signed(dec_score) < $signed(trip_lo)) cnt_new[c] = 0;
      alarm = r_armed && cnt_new[c] >= threshold;
      set_net = mine && alarm;
      cause = {policy_drop, bs_hit[c], set_net};
      set_any = cav_en[c] && cause != 0;
      clear_ok = clear_vld && clear_mask[c] && !alarm && !bs_level[c] && !policy_drop;
      trip_new[c] = r_trip[c];
      tcause_new[c] = r_tcause[c];
      if (set_any && !r_trip[c]) begin
        trip_new[c]   = 1;
        tcause_new[c] = cause;
      end else if (!set_any && clear_ok) begin
        trip_new[c]   = 0;
        tcause_new[c] = 0;
      end
    end

    // The edges seen in this cycle enter the FIFO at this edge in cavity
    // order, after the pop of the cycle.
    if (pop && r_fifo.size() > 0) void'(r_fifo.pop_front());
    foreach (r_rise[k]) begin
      if (r_fifo.size() < FIFO_DEPTH) begin
        r_fifo.push_back(r_rise[k]);
        pushes++;
      end else begin
        losses++;
      end
    end
    r_rise.delete();

    // trip records, fields from the cycle in which the latch was set
    for (int c = 0; c < N_CAV; c++) begin
      if (trip_new[c] && !r_trip[c]) begin
        rec = '0;
        rec[2:0] = c;
        rec[6:4] = tcause_new[c];
        rec[8] = r_armed;
        rec[23:16] = (dec_vld && dec_cav == c) ? dec_score : r_score[c];
        rec[63:32] = digest;
        rec[127:64] = r_stamp;
        rec[143:128] = r_offset;
        if (tcause_new[c][0]) net_trips++;
        if (tcause_new[c][2]) policy_trips++;
        r_rise.push_back(rec);
      end
    end

    // permits
    phase_new = r_phase + 1;
    for (int c = 0; c < N_CAV; c++) r_pin[c] = high_half(phase_new) && !r_trip[c] && cav_en[c];
    r_sum = high_half(phase_new) && cav_en != 0;
    for (int c = 0; c < N_CAV; c++) if (cav_en[c] && r_trip[c]) r_sum = 0;
    r_phase = phase_new;

    // commit
    for (int c = 0; c < N_CAV; c++) begin
      r_cnt[c] = cnt_new[c];
      r_trip[c] = trip_new[c];
      r_tcause[c] = tcause_new[c];
      if (dec_vld && dec_cav == c) r_score[c] = dec_score;
    end

    r_swap_done = take;
    r_bank_change = take && !same;
    r_disarm = r_armed && !next_armed;
    if (disarm_mid !== r_disarm)
      $fatal(1, "%s: disarm pulse expected %0b seen %0b", stim(), r_disarm, disarm_mid);
    r_wk_start = restart;
    if (restart) r_wk_bank = swap_req ? swap_bank : r_target;
    r_cause = (r_cause & ~cause_clr) |
        {take && !match, ev_stream, ev_deadline, ev_uncorr, prot_wr, 1'b0};
    if (done_ok) r_crc = wk_crc;
    if (take) begin
      r_outcome = {result && !disarm_ev, same, no_cause, refill_ok, match};
      r_swaps++;
      swaps_taken++;
      r_bank = r_target;
      r_pending = 0;
      r_walking = 0;
      r_ready = 0;
    end else if (done_ok) begin
      r_walking = 0;
      r_ready   = 1;
    end
    if (restart) begin
      r_pending = 1;
      r_target  = swap_req ? swap_bank : r_target;
      r_walking = 1;
      r_ready   = 0;
    end
    r_armed = next_armed;
    if (r_armed) armed_cycles++;

    // timebase
    if (tm_tick) begin
      r_stamp  = tm_time;
      r_offset = 0;
    end else if (r_offset != 65535) begin
      r_offset++;
    end
  endtask

  // The disarm pulse leads the edge that clears the flag, so it is taken mid-cycle.
  bit disarm_mid;

  always @(negedge clk) disarm_mid = arm_disarm;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_reset();
    end else begin
      ref_step();
      #2 check_state();
    end
  end

  // STATE CHECKS
  function automatic string stim();
    return $sformatf(
        "cycle %0d inputs: armed=%0b en=%h pol=%0b hi=%0d lo=%0d persist=%0d dec=%0b/%0d/%0d bs_hit=%h bs_level=%h clr=%0b/%h"
            ,
        cycle,
        r_armed,
        cav_en,
        policy,
        $signed(
            trip_hi
        ),
        $signed(
            trip_lo
        ),
        persist,
        dec_vld,
        dec_cav,
        $signed(
            dec_score
        ),
        bs_hit,
        bs_level,
        clear_vld,
        clear_mask
    );
  endfunction

  bit check_copies = 1;

  task automatic check_state();
    bit [31:0] status;
    status = 0;
    status[0] = r_armed;
    status[1] = r_bank;
    status[2] = r_pending;
    status[3] = r_walking;
    status[4] = r_ready;
    status[5] = r_pending && r_target;
    status[12:8] = r_outcome;
    status[23:16] = r_swaps;
    if (arm_armed !== r_armed)
      $fatal(1, "%s: armed expected %0b seen %0b", stim(), r_armed, arm_armed);
    if (arm_active_bank !== r_bank)
      $fatal(1, "%s: active bank expected %0b seen %0b", stim(), r_bank, arm_active_bank);
    if (arm_status !== status)
      $fatal(1, "%s: ARM_STATUS expected %h seen %h", stim(), status, arm_status);
    if (arm_cause !== r_cause)
      $fatal(1, "%s: DISARM_CAUSE expected %h seen %h", stim(), r_cause, arm_cause);
    if (arm_crc_result !== r_crc)
      $fatal(1, "%s: CRC_RESULT expected %h seen %h", stim(), r_crc, arm_crc_result);
    if ({arm_swap_done, arm_bank_change, arm_wk_start} !== {r_swap_done, r_bank_change, r_wk_start})
      $fatal(
          1,
          "%s: swap_done/bank_change/wk_start expected %b seen %b",
          stim(),
          {
            r_swap_done, r_bank_change, r_wk_start
          },
          {
            arm_swap_done, arm_bank_change, arm_wk_start
          }
      );
    if (r_wk_start && arm_wk_bank !== r_wk_bank)
      $fatal(1, "%s: walk bank expected %0b seen %0b", stim(), r_wk_bank, arm_wk_bank);
    for (int c = 0; c < N_CAV; c++) begin
      if (vt_trip[c] !== r_trip[c])
        $fatal(1, "%s: voted trip %0d expected %0b seen %0b", stim(), c, r_trip[c], vt_trip[c]);
      if (vt_cnt[8*c+:8] !== r_cnt[c][7:0])
        $fatal(1, "%s: count %0d expected %0d seen %0d", stim(), c, r_cnt[c], vt_cnt[8*c+:8]);
      if (vt_cause[3*c+:3] !== r_tcause[c])
        $fatal(
            1, "%s: trip cause %0d expected %b seen %b", stim(), c, r_tcause[c], vt_cause[3*c+:3]
        );
      if (tf_last_score[8*c+:8] !== r_score[c])
        $fatal(
            1,
            "%s: last score %0d expected %0d seen %0d",
            stim(),
            c,
            r_score[c],
            tf_last_score[8*c+:8]
        );
    end
    if (check_copies) begin
      if (dc0_trip !== vt_trip || dc1_trip !== vt_trip || dc2_trip !== vt_trip ||
          dc0_cnt !== vt_cnt || dc1_cnt !== vt_cnt || dc2_cnt !== vt_cnt ||
          dc0_cause !== vt_cause || dc1_cause !== vt_cause || dc2_cause !== vt_cause)
        $fatal(1, "%s: decision copies disagree with the vote", stim());
      if (pmt0_phase !== r_phase || pmt1_phase !== r_phase || pmt2_phase !== r_phase)
        $fatal(
            1,
            "%s: phase copies %0d %0d %0d expected %0d",
            stim(),
            pmt0_phase,
            pmt1_phase,
            pmt2_phase,
            r_phase
        );
    end
    if (vt_phase !== r_phase)
      $fatal(1, "%s: voted phase expected %0d seen %0d", stim(), r_phase, vt_phase);
    if (permit0 !== r_pin || permit1 !== r_pin || permit2 !== r_pin)
      $fatal(1, "%s: permits expected %b seen %b %b %b", stim(), r_pin, permit0, permit1, permit2);
    if (permit_sum !== {3{r_sum}})
      $fatal(1, "%s: summary expected %0b seen %b", stim(), r_sum, permit_sum);
    if (tm_stamp !== r_stamp || tm_offset !== r_offset[15:0])
      $fatal(
          1,
          "%s: timebase expected %h/%0d seen %h/%0d",
          stim(),
          r_stamp,
          r_offset,
          tm_stamp,
          tm_offset
      );
    if (tf_count !== r_fifo.size())
      $fatal(1, "%s: FIFO count expected %0d seen %0d", stim(), r_fifo.size(), tf_count);
    if (tf_rec !== (r_fifo.size() ? r_fifo[0] : 160'h0))
      $fatal(
          1,
          "%s: oldest record expected %h seen %h",
          stim(),
          r_fifo.size() ? r_fifo[0] : 160'h0,
          tf_rec
      );
  endtask

  // RECORD SCOREBOARD
  // Sampled mid-cycle, when the edges and the pop request of the cycle are
  // stable.
  always @(negedge clk) begin
    if (rst_n) begin
      bit [N_CAV-1:0] rise;
      int room;
      rise = 0;
      foreach (r_rise[k]) rise[r_rise[k][2:0]] = 1;
      room = FIFO_DEPTH - r_fifo.size() + int'(pop && r_fifo.size() > 0);
      if (tf_trip_rise !== rise)
        $fatal(1, "cycle %0d: trip edges expected %b seen %b", cycle, rise, tf_trip_rise);
      if (r_rise.size() > 0 && tf_push_rec !== r_rise[0])
        $fatal(1, "cycle %0d: first record expected %h seen %h", cycle, r_rise[0], tf_push_rec);
      if (tf_overflow !== (r_rise.size() > room))
        $fatal(
            1,
            "cycle %0d: overflow expected %0b seen %0b with %0d edges and room for %0d",
            cycle,
            r_rise.size() > room,
            tf_overflow,
            r_rise.size(),
            room
        );
    end
  end

  // WALK MODEL
  // Answers every walk request after a delay with the stored digest of the
  // requested bank, unless the test asks for a corrupted answer.
  bit [31:0] bank_crc       [2];
  bit        walk_busy;
  bit        walk_bank;
  int        walk_left;
  int        walk_delay = 3;
  bit        walk_corrupt;
  bit        walk_auto = 1;

  // BANK PORT
  // A write command keeps its bank for the whole access phase and completes
  // in its last cycle.
  int        command_left;

  task automatic start_write(bit bank, int length);
    bank_wr_bank = bank;
    bank_wr_busy = 1;
    command_left = length - 1;
    bank_wr = length == 1;
  endtask

  // CYCLE CONTROL
  task automatic idle_inputs();
    swap_req = 0;
    prot_wr = 0;
    bank_wr = 0;
    bank_wr_busy = 0;
    cause_clr = 0;
    boundary = 0;
    wk_done = 0;
    ev_uncorr = 0;
    ev_deadline = 0;
    ev_stream = 0;
    dec_vld = 0;
    bs_hit = 0;
    clear_vld = 0;
    clear_mask = 0;
    tm_tick = 0;
    pop = 0;
  endtask

  // Ends the current cycle and prepares the default inputs of the next.
  task automatic tick_cycle();
    bit start;
    start = arm_wk_start;
    @(posedge clk);
    #3;
    idle_inputs();
    tm_time = tm_time + 1;
    if (command_left > 0) begin
      bank_wr_busy = 1;
      command_left--;
      bank_wr = command_left == 0;
    end
    if (start) begin
      walk_busy = 1;
      walk_bank = arm_wk_bank;
      walk_left = walk_delay;
    end else if (walk_busy && walk_auto) begin
      if (walk_left == 0) begin
        wk_done = 1;
        wk_crc = bank_crc[walk_bank] ^ (walk_corrupt ? 32'h1 : 32'h0);
        walk_busy = 0;
      end else begin
        walk_left--;
      end
    end
  endtask

  task automatic cycles(int n);
    repeat (n) tick_cycle();
  endtask

  task automatic do_reset();
    rst_n = 0;
    idle_inputs();
    walk_busy = 0;
    command_left = 0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1;
  endtask

  // DIRECTED SEQUENCES
  task automatic clear_all();
    clear_vld  = 1;
    clear_mask = '1;
    tick_cycle();
  endtask

  task automatic wait_walk();
    int guard;
    guard = 0;
    while (!r_ready) begin
      tick_cycle();
      guard++;
      if (guard > 100) $fatal(1, "cycle %0d: walk never finished", cycle);
    end
  endtask

  // Request a swap, let the walk finish and take it at a boundary.
  task automatic swap_to(bit bank);
    swap_req  = 1;
    swap_bank = bank;
    tick_cycle();
    wait_walk();
    boundary = 1;
    tick_cycle();
    tick_cycle();
  endtask

  // DIGEST is protected, so a new value always comes with a protected write.
  task automatic write_digest(bit [31:0] value);
    digest  = value;
    prot_wr = 1;
    tick_cycle();
  endtask

  task automatic arm_block();
    if (digest != bank_crc[r_bank]) write_digest(bank_crc[r_bank]);
    cause_clr = '1;
    tick_cycle();
    swap_to(r_bank);
    if (!arm_armed)
      $fatal(1, "cycle %0d: arming swap left the block disarmed, status %h", cycle, arm_status);
  endtask

  // Every cavity in the mask and the summary must be high in some cycle of a period.
  task automatic expect_toggle(bit [N_CAV-1:0] mask);
    bit [N_CAV-1:0] seen;
    bit sum_seen;
    seen = 0;
    sum_seen = 0;
    for (int k = 0; k < 8; k++) begin
      seen |= permit0 & permit1 & permit2;
      sum_seen |= &permit_sum;
      tick_cycle();
    end
    if ((seen & mask) !== mask || !sum_seen)
      $fatal(
          1, "cycle %0d: permits %b of %b and summary %0b never high", cycle, seen, mask, sum_seen
      );
  endtask

  task automatic expect_bit(bit seen, bit want, string what);
    if (seen !== want) $fatal(1, "cycle %0d: %s expected %0b seen %0b", cycle, what, want, seen);
  endtask

  task automatic decide(int cav, int score);
    dec_vld   = 1;
    dec_cav   = cav;
    dec_score = score;
    tick_cycle();
  endtask

  // PIN DROP
  // A hit in cycle n must leave the pins low from cycle n + 2.
  task automatic check_drop(int cav);
    bs_hit[cav]   = 1;
    bs_level[cav] = 1;
    tick_cycle();
    tick_cycle();
    for (int k = 0; k < 8; k++) begin
      if (permit0[cav] || permit1[cav] || permit2[cav])
        $fatal(1, "cycle %0d: permit %0d high %0d cycles after the hit", cycle, cav, k + 2);
      tick_cycle();
    end
    bs_level[cav] = 0;
  endtask

  // UPSETS
  `define GQ_UPSET(copy, cav) \
  begin \
    u_decide``copy.g_cav[cav].dc_trip_q = ~u_decide``copy.g_cav[cav].dc_trip_q; \
    u_decide``copy.g_cav[cav].dc_count_q = ~u_decide``copy.g_cav[cav].dc_count_q; \
    u_decide``copy.g_cav[cav].dc_cause_q = ~u_decide``copy.g_cav[cav].dc_cause_q; \
    u_permit``copy.pmt_phase_q = ~u_permit``copy.pmt_phase_q; \
    u_decide``copy.u_decide_chk.upset_active = 1'b1; \
    u_permit``copy.u_permit_chk.upset_active = 1'b1; \
  end

  task automatic upset_decide(int copy, int cav);
    check_copies = 0;
    case ({
      copy[1:0], cav[1:0]
    })
      4'h0: `GQ_UPSET(0, 0)
      4'h1: `GQ_UPSET(0, 1)
      4'h2: `GQ_UPSET(0, 2)
      4'h3: `GQ_UPSET(0, 3)
      4'h4: `GQ_UPSET(1, 0)
      4'h5: `GQ_UPSET(1, 1)
      4'h6: `GQ_UPSET(1, 2)
      4'h7: `GQ_UPSET(1, 3)
      4'h8: `GQ_UPSET(2, 0)
      4'h9: `GQ_UPSET(2, 1)
      4'hA: `GQ_UPSET(2, 2)
      default: `GQ_UPSET(2, 3)
    endcase
    #1;
    if ({dc0_trip[cav], dc1_trip[cav], dc2_trip[cav]} == {3{vt_trip[cav]}})
      $fatal(1, "cycle %0d: upset of copy %0d did not reach its trip flop", cycle, copy);
    upsets++;
    tick_cycle();
    check_copies = 1;
    u_decide0.u_decide_chk.upset_active = 1'b0;
    u_decide1.u_decide_chk.upset_active = 1'b0;
    u_decide2.u_decide_chk.upset_active = 1'b0;
    u_permit0.u_permit_chk.upset_active = 1'b0;
    u_permit1.u_permit_chk.upset_active = 1'b0;
    u_permit2.u_permit_chk.upset_active = 1'b0;
    if (dc0_trip !== vt_trip || dc1_trip !== vt_trip || dc2_trip !== vt_trip ||
        dc0_cnt !== vt_cnt || dc1_cnt !== vt_cnt || dc2_cnt !== vt_cnt || dc0_cause !== vt_cause ||
        dc1_cause !== vt_cause || dc2_cause !== vt_cause || pmt0_phase !== vt_phase ||
        pmt1_phase !== vt_phase || pmt2_phase !== vt_phase)
      $fatal(
          1,
          "cycle %0d: copy %0d of cavity %0d not repaired one cycle after the upset",
          cycle,
          copy,
          cav
      );
  endtask

  task automatic upset_arm(int copy);
    // Bits of the disarm causes, walk digest and swap outcome vary with the
    // upset count.
    automatic int copy_bit = upsets % 6;
    check_copies = 0;
    case (copy)
      0: begin
        u_arm.u_armed.u_copy_a.tb_upset(0);
        u_arm.u_active_bank.u_copy_a.tb_upset(0);
        u_arm.u_control.u_copy_a.tb_upset(3);
        u_arm.u_cause.u_copy_a.tb_upset(copy_bit);
        u_arm.u_crc_result.u_copy_a.tb_upset(copy_bit * 5);
        u_arm.u_outcome.u_copy_a.tb_upset(copy_bit % 5);
      end
      1: begin
        u_arm.u_armed.u_copy_b.tb_upset(0);
        u_arm.u_active_bank.u_copy_b.tb_upset(0);
        u_arm.u_control.u_copy_b.tb_upset(3);
        u_arm.u_cause.u_copy_b.tb_upset(copy_bit);
        u_arm.u_crc_result.u_copy_b.tb_upset(copy_bit * 5);
        u_arm.u_outcome.u_copy_b.tb_upset(copy_bit % 5);
      end
      default: begin
        u_arm.u_armed.u_copy_c.tb_upset(0);
        u_arm.u_active_bank.u_copy_c.tb_upset(0);
        u_arm.u_control.u_copy_c.tb_upset(3);
        u_arm.u_cause.u_copy_c.tb_upset(copy_bit);
        u_arm.u_crc_result.u_copy_c.tb_upset(copy_bit * 5);
        u_arm.u_outcome.u_copy_c.tb_upset(copy_bit % 5);
      end
    endcase
    upsets++;
    tick_cycle();
    check_copies = 1;
    if (u_arm.u_armed.u_copy_a.q !== u_arm.u_armed.u_copy_b.q ||
        u_arm.u_armed.u_copy_b.q !== u_arm.u_armed.u_copy_c.q)
      $fatal(1, "cycle %0d: armed copy %0d not repaired", cycle, copy);
    if (u_arm.u_cause.u_copy_a.q !== u_arm.u_cause.u_copy_c.q || u_arm.u_crc_result.u_copy_a.q !==
        u_arm.u_crc_result.u_copy_c.q || u_arm.u_outcome.u_copy_b.q !== u_arm.u_outcome.u_copy_c.q)
      $fatal(1, "cycle %0d: cause, digest or outcome copy %0d not repaired", cycle, copy);
  endtask

  // DIRECTED TESTS
  task automatic test_reset_values();
    expect_bit(arm_armed, 0, "armed after reset");
    if (arm_cause !== 6'h1) $fatal(1, "DISARM_CAUSE after reset expected 01 seen %h", arm_cause);
    if (vt_trip !== '1) $fatal(1, "trip latches after reset expected all set seen %b", vt_trip);
    if (tf_count !== 0 || tf_rec !== 0) $fatal(1, "trip FIFO not empty after reset");
    cycles(8);
    if (permit0 !== 0 || permit_sum !== 0) $fatal(1, "permits high with every trip latched");
  endtask

  task automatic test_swap_outcomes();
    cav_en = 8'h0F;
    refill_full = 8'h0F;
    bank_crc[0] = 32'h1234_5678;
    bank_crc[1] = 32'h9ABC_DEF0;

    // pending reset cause refuses to arm
    write_digest(bank_crc[0]);
    swap_to(0);
    expect_bit(arm_armed, 0, "armed with RESET cause pending");
    expect_bit(arm_status[10], 0, "ARM_STATUS no cause pending");
    expect_bit(arm_status[8], 1, "ARM_STATUS digest matched");

    // clean arming
    arm_block();
    if (arm_status[12:8] !== 5'b11111)
      $fatal(1, "arming outcome expected 1f seen %h", arm_status[12:8]);

    // digest mismatch disarms and sets SWAP
    walk_corrupt = 1;
    swap_to(0);
    walk_corrupt = 0;
    expect_bit(arm_armed, 0, "armed after digest mismatch");
    expect_bit(arm_cause[CAUSE_SWAP], 1, "SWAP cause after mismatch");

    // bank change never arms
    write_digest(bank_crc[1]);
    cause_clr = '1;
    tick_cycle();
    swap_req  = 1;
    swap_bank = 1;
    tick_cycle();
    wait_walk();
    boundary = 1;
    tick_cycle();
    expect_bit(arm_bank_change, 1, "bank change pulse");
    expect_bit(arm_active_bank, 1, "active bank after swap");
    expect_bit(arm_armed, 0, "armed after bank change");
    tick_cycle();

    // refill incomplete
    refill_full = 8'h07;
    arm_block_expect_fail();
    expect_bit(arm_status[9], 0, "ARM_STATUS refill complete");
    refill_full = 8'h0F;

    // no cavity enabled
    cav_en = 0;
    arm_block_expect_fail();
    cav_en = 8'h0F;
    arm_block();

    // protected write in the cycle a swap takes effect
    swap_req  = 1;
    swap_bank = r_bank;
    tick_cycle();
    wait_walk();
    boundary = 1;
    prot_wr  = 1;
    tick_cycle();
    expect_bit(arm_swap_done, 1, "swap done with protected write");
    expect_bit(arm_armed, 0, "armed after protected write in the swap cycle");
    expect_bit(arm_status[12], 0, "ARM_STATUS armed by the swap");
    expect_bit(arm_cause[CAUSE_PROT], 1, "PROT cause");
    tick_cycle();

    // protected write and target bank write while pending restart the walk
    cause_clr = '1;
    tick_cycle();
    swap_req  = 1;
    swap_bank = !r_bank;
    tick_cycle();
    cycles(1);
    prot_wr = 1;
    tick_cycle();
    expect_bit(arm_wk_start, 1, "walk restart on protected write");
    expect_bit(arm_status[3], 1, "walk running after restart");
    cycles(1);
    start_write(!r_bank, 1);
    tick_cycle();
    expect_bit(arm_wk_start, 1, "walk restart on a write to the target bank");

    // a new SWAP replaces the target, and a write to the other bank is ignored
    swap_req  = 1;
    swap_bank = r_bank;
    tick_cycle();
    expect_bit(arm_wk_start, 1, "walk restart on SWAP");
    cause_clr = '1;
    start_write(!r_bank, 1);
    tick_cycle();
    expect_bit(arm_wk_start, 0, "walk restart on a write to the other bank");
    wait_walk();

    // SWAP written in the cycle a swap takes effect
    boundary  = 1;
    swap_req  = 1;
    swap_bank = !r_bank;
    tick_cycle();
    expect_bit(arm_swap_done, 1, "old swap taken");
    expect_bit(arm_armed, 1, "old swap arms");
    expect_bit(arm_status[2], 1, "new swap pending");
    expect_bit(arm_status[5], !r_bank, "new swap target");
    // a walk answer in the restart cycle belongs to the abandoned walk
    walk_auto = 0;
    wk_done = 1;
    wk_crc = 32'hDEAD_BEEF;
    tick_cycle();
    expect_bit(arm_status[4], 0, "stale walk answer taken");
    walk_auto = 1;
    wait_walk();
    boundary = 1;
    #1 expect_bit(arm_disarm, 1, "disarm pulse ahead of the swap edge");
    tick_cycle();
    expect_bit(arm_bank_change, 1, "bank change after second swap");
    expect_bit(arm_armed, 0, "bank-changing swap disarms");
    expect_bit(arm_disarm, 0, "disarm pulse after the swap edge");
    tick_cycle();

    // boundary without a finished walk does nothing
    swap_req  = 1;
    swap_bank = 1;
    tick_cycle();
    boundary = 1;
    tick_cycle();
    expect_bit(arm_swap_done, 0, "swap taken before its walk finished");
    wait_walk();
    cycles(3);
    boundary = 1;
    tick_cycle();
    expect_bit(arm_swap_done, 1, "swap taken after its walk finished");
    tick_cycle();
  endtask

  task automatic arm_block_expect_fail();
    if (digest != bank_crc[r_bank]) write_digest(bank_crc[r_bank]);
    cause_clr = '1;
    tick_cycle();
    swap_to(r_bank);
    expect_bit(arm_armed, 0, "armed with a failing check");
  endtask

  task automatic test_causes();
    // each event sets its bit and disarms in the next cycle
    for (int k = 0; k < 4; k++) begin
      arm_block();
      case (k)
        0: prot_wr = 1;
        1: ev_uncorr = 1;
        2: ev_deadline = 1;
        default: ev_stream = 1;
      endcase
      #1 expect_bit(arm_disarm, 1, "disarm pulse in the cycle of an event");
      tick_cycle();
      expect_bit(arm_armed, 0, "armed after a disarm event");
      expect_bit(arm_cause[k+1], 1, "cause bit of the event");
      tick_cycle();
    end
    // event and W1C of the same bit in one cycle keep it set
    cause_clr = 6'b010000;
    ev_stream = 1;
    tick_cycle();
    expect_bit(arm_cause[CAUSE_STREAM], 1, "STREAM after event and clear");
    cause_clr = 6'b010000;
    tick_cycle();
    expect_bit(arm_cause[CAUSE_STREAM], 0, "STREAM after clear");
    // the reset bit is cleared by software only
    expect_bit(arm_cause[CAUSE_RESET], 0, "RESET after clear");
  endtask

  // Every disarm event at the edge an arming swap takes effect, on a
  // same-bank and on a bank-changing swap.
  task automatic test_event_at_swap();
    cav_en = 8'h0F;
    refill_full = 8'h0F;
    for (int k = 0; k < 8; k++) begin
      bit change;
      bit [1:0] kind;
      bit old_bank;
      change = k >= 4;
      kind   = k[1:0];
      arm_block();
      old_bank = r_bank;
      if (change) write_digest(bank_crc[!old_bank]);
      cause_clr = '1;
      tick_cycle();
      swap_req  = 1;
      swap_bank = change ? !old_bank : old_bank;
      tick_cycle();
      wait_walk();
      boundary = 1;
      case (kind)
        0: prot_wr = 1;
        1: ev_uncorr = 1;
        2: ev_deadline = 1;
        default: ev_stream = 1;
      endcase
      tick_cycle();
      expect_bit(arm_swap_done, 1, "swap taken with a disarm event");
      expect_bit(arm_active_bank, swap_bank, "bank after a swap with a disarm event");
      expect_bit(arm_armed, 0, "armed after a disarm event at the swap");
      expect_bit(arm_status[12], 0, "ARM_STATUS armed by a swap with a disarm event");
      expect_bit(arm_status[10], 1, "ARM_STATUS no cause before the event");
      expect_bit(arm_status[8], 1, "ARM_STATUS digest matched");
      expect_bit(arm_cause[kind+1], 1, "cause of the event at the swap");
      expect_bit(arm_bank_change, change, "bank change with a disarm event");
      tick_cycle();
      if (change) begin
        write_digest(bank_crc[old_bank]);
        cause_clr = '1;
        tick_cycle();
        swap_to(old_bank);
      end
    end
  endtask

  // A write of the target bank with its access phase starting at every
  // offset from a boundary that could take the swap. The write changes the
  // bank's digest, and DIGEST holds the new one. Commands take three cycles,
  // as the shortest bank port write does. A command that starts after the
  // swap finds the bank active and is refused, which is a protected write.
  task automatic test_write_at_swap();
    localparam int LEAD = 6;  // cycles from the finished walk to the boundary
    localparam int LENGTH = 3;
    for (int start = -LENGTH - 1; start <= 1; start++) begin
      bit target;
      bit refused;
      bit [31:0] old_crc;
      bit [31:0] new_crc;
      int taken_at;
      int guard;
      target = !r_bank;
      refused = start > 0;
      old_crc = 32'hC0DE_0000 + start;
      new_crc = old_crc ^ 32'h0F0F_1234;
      bank_crc[target] = old_crc;
      write_digest(new_crc);
      cause_clr = '1;
      tick_cycle();
      swap_req  = 1;
      swap_bank = target;
      tick_cycle();
      wait_walk();
      taken_at = -1;
      for (int k = -LEAD; k <= LENGTH + 2; k++) begin
        bit lands;
        if (k == start && !refused) start_write(target, LENGTH);
        if (k == start + LENGTH - 1 && refused) prot_wr = 1;
        if (k == 0) boundary = 1;
        lands = bank_wr && bank_wr_bank == target;
        tick_cycle();
        if (lands) bank_crc[target] = new_crc;
        if (arm_swap_done) taken_at = k;
      end
      if (refused ? taken_at != 0 : taken_at >= 0)
        $fatal(
            1,
            "cycle %0d: write starting at %0d from the boundary, swap taken at %0d",
            cycle,
            start,
            taken_at
        );
      guard = 0;
      while (taken_at < 0) begin
        wait_walk();
        boundary = 1;
        tick_cycle();
        if (arm_swap_done) taken_at = LENGTH + 3;
        guard++;
        if (guard > 4) $fatal(1, "cycle %0d: swap never taken new_crc the write", cycle);
      end
      expect_bit(arm_active_bank, target, "bank new_crc the swap");
      if (arm_crc_result !== bank_crc[target])
        $fatal(
            1,
            "write starting at %0d from the boundary: CRC_RESULT %h, bank digest %h",
            start,
            arm_crc_result,
            bank_crc[target]
        );
      expect_bit(arm_status[8], !refused, "ARM_STATUS digest match with the write");
      tick_cycle();
    end
  endtask

  // One copy of the voted bank change and walk start state upset in the
  // cycle the pulse is due, and outside it.
  task automatic test_pulse_upsets();
    cav_en = 8'h0F;
    refill_full = 8'h0F;
    for (int copy = 0; copy < 3; copy++) begin
      bit old_bank;
      arm_block();
      old_bank  = r_bank;
      swap_req  = 1;
      swap_bank = !old_bank;
      tick_cycle();
      wait_walk();
      boundary = 1;
      tick_cycle();
      check_copies = 0;
      case (copy)
        0: begin
          u_arm.u_prev_bank.u_copy_a.tb_upset(0);
          u_arm.u_active_bank.u_copy_b.tb_upset(0);
        end
        1: begin
          u_arm.u_prev_bank.u_copy_b.tb_upset(0);
          u_arm.u_active_bank.u_copy_c.tb_upset(0);
        end
        default: begin
          u_arm.u_prev_bank.u_copy_c.tb_upset(0);
          u_arm.u_active_bank.u_copy_a.tb_upset(0);
        end
      endcase
      upsets++;
      #1;
      expect_bit(arm_bank_change, 1, "bank change with one copy upset");
      expect_bit(arm_active_bank, !old_bank, "bank with one copy upset");
      tick_cycle();
      check_copies = 1;
      expect_bit(arm_bank_change, 0, "bank change one cycle later");

      // no pulse raised by one copy
      cycles(2);
      check_copies = 0;
      case (copy)
        0: u_arm.u_prev_bank.u_copy_b.tb_upset(0);
        1: u_arm.u_prev_bank.u_copy_c.tb_upset(0);
        default: u_arm.u_prev_bank.u_copy_a.tb_upset(0);
      endcase
      upsets++;
      #1;
      expect_bit(arm_bank_change, 0, "bank change raised by one copy");
      tick_cycle();
      check_copies = 1;

      // walk start kept with one copy upset, after a protected write
      swap_req = 1;
      swap_bank = r_bank;
      tick_cycle();
      cycles(1);
      prot_wr = 1;
      tick_cycle();
      check_copies = 0;
      case (copy)
        0: u_arm.u_wk_start.u_copy_a.tb_upset(0);
        1: u_arm.u_wk_start.u_copy_b.tb_upset(0);
        default: u_arm.u_wk_start.u_copy_c.tb_upset(0);
      endcase
      upsets++;
      #1;
      expect_bit(arm_wk_start, 1, "walk start with one copy upset");
      tick_cycle();
      check_copies = 1;
      expect_bit(arm_wk_start, 0, "walk start one cycle later");
      tick_cycle();
      check_copies = 0;
      case (copy)
        0: u_arm.u_wk_start.u_copy_b.tb_upset(0);
        1: u_arm.u_wk_start.u_copy_c.tb_upset(0);
        default: u_arm.u_wk_start.u_copy_a.tb_upset(0);
      endcase
      upsets++;
      #1;
      expect_bit(arm_wk_start, 0, "walk start raised by one copy");
      tick_cycle();
      check_copies = 1;
      wait_walk();
      boundary = 1;
      tick_cycle();
      tick_cycle();
      write_digest(bank_crc[r_bank]);
    end
  endtask

  task automatic test_decisions();
    cav_en  = 8'h0F;
    policy  = 0;
    trip_hi = 10;
    trip_lo = 8'hFE;  // -2
    persist = 3;
    arm_block();
    clear_all();
    if (vt_trip[3:0] !== 0)
      $fatal(1, "cycle %0d: clear with conditions gone left %b", cycle, vt_trip);
    expect_toggle(8'h0F);

    // hysteresis at the thresholds
    decide(0, 10);
    decide(0, 10);
    decide(0, -2);  // equal to TRIP_LO holds
    if (vt_cnt[7:0] !== 2) $fatal(1, "count at TRIP_LO expected 2 seen %0d", vt_cnt[7:0]);
    decide(0, 9);
    decide(0, -3);  // below TRIP_LO clears
    if (vt_cnt[7:0] !== 0) $fatal(1, "count below TRIP_LO expected 0 seen %0d", vt_cnt[7:0]);
    decide(0, 127);
    decide(0, 10);
    expect_bit(vt_trip[0], 0, "trip before persistence reached");
    decide(0, 10);
    expect_bit(vt_trip[0], 1, "network trip at persistence");
    if (vt_cause[2:0] !== TRIP_NET) $fatal(1, "network trip cause seen %b", vt_cause[2:0]);

    // a clear while the alarm stands does nothing
    clear_all();
    expect_bit(vt_trip[0], 1, "clear with the network alarm standing");
    decide(0, -100);
    clear_all();
    expect_bit(vt_trip[0], 0, "clear after the alarm went");

    // PERSIST of 0 acts as 1
    persist = 0;
    decide(1, 10);
    expect_bit(vt_trip[1], 1, "trip with PERSIST 0 on one high score");
    decide(1, -100);
    persist = 3;
    clear_all();

    // pin drop from a backstop hit
    check_drop(2);
    clear_all();
    expect_bit(vt_trip[2], 0, "clear after backstop level went");

    // clear refused while the backstop level stands
    bs_hit[3]   = 1;
    bs_level[3] = 1;
    tick_cycle();
    clear_all();
    expect_bit(vt_trip[3], 1, "clear with backstop level standing");
    bs_level[3] = 0;
    clear_all();

    // trip and clear in one cycle
    bs_hit[1]  = 1;
    clear_vld  = 1;
    clear_mask = 8'h02;
    tick_cycle();
    expect_bit(vt_trip[1], 1, "trip and clear in one cycle");
    clear_all();

    // count held at zero while disarmed, backstop still live
    decide(0, 10);
    decide(0, 10);
    ev_deadline = 1;
    tick_cycle();
    tick_cycle();
    if (vt_cnt[7:0] !== 0) $fatal(1, "count while disarmed expected 0 seen %0d", vt_cnt[7:0]);
    decide(0, 100);
    decide(0, 100);
    decide(0, 100);
    expect_bit(vt_trip[0], 0, "network trip while disarmed");
    check_drop(0);
    if (vt_cause[2:0] !== TRIP_BACKSTOP) $fatal(1, "disarmed backstop cause %b", vt_cause[2:0]);
    clear_all();

    // policy drop while disarmed
    // The block is already disarmed, so the policy drops at once, and a
    // backstop hit of cavity 1 in that cycle gives its record both causes.
    policy    = 1;
    prot_wr   = 1;
    bs_hit[1] = 1;
    tick_cycle();
    tick_cycle();
    if (vt_trip[3:0] !== 4'hF) $fatal(1, "policy drop expected trips 1111 seen %b", vt_trip[3:0]);
    if (vt_cause[2:0] !== TRIP_POLICY) $fatal(1, "policy cause %b", vt_cause[2:0]);
    if (vt_cause[5:3] !== (TRIP_POLICY | TRIP_BACKSTOP))
      $fatal(1, "policy and backstop in one cycle gave cause %b", vt_cause[5:3]);
    clear_all();
    if (vt_trip[3:0] !== 4'hF) $fatal(1, "clear accepted while policy drops");
    policy  = 0;
    prot_wr = 1;
    tick_cycle();
    clear_all();

    // disabled cavities ignore trips and stay out of the summary
    clear_vld  = 1;
    clear_mask = 8'hF0;
    tick_cycle();
    bs_hit[5]   = 1;
    bs_level[5] = 1;
    tick_cycle();
    tick_cycle();
    expect_bit(vt_trip[5], 0, "trip of a disabled cavity");
    bs_level[5] = 0;
    for (int k = 0; k < 8; k++) begin
      if (permit0[7:4] !== 0) $fatal(1, "cycle %0d: disabled cavities show a permit", cycle);
      tick_cycle();
    end
    begin
      bit seen_high;
      seen_high = 0;
      for (int k = 0; k < 8; k++) begin
        if (permit_sum === 3'b111) seen_high = 1;
        tick_cycle();
      end
      if (!seen_high) $fatal(1, "cycle %0d: summary never high with enabled cavities clear", cycle);
    end
  endtask

  task automatic test_upsets();
    cav_en = 8'h0F;
    arm_block();
    clear_all();
    cycles(4);
    for (int copy = 0; copy < 3; copy++) begin
      for (int cav = 0; cav < 4; cav++) upset_decide(copy, cav);
      upset_arm(copy);
      cycles(3);
    end
    // also with the latch set
    bs_hit[1]   = 1;
    bs_level[1] = 1;
    tick_cycle();
    bs_level[1] = 0;
    for (int copy = 0; copy < 3; copy++) upset_decide(copy, 1);
    clear_all();
  endtask

  task automatic test_fifo();
    int pushes_then;
    int losses_then;
    cav_en = 8'hFF;
    refill_full = 8'hFF;
    arm_block();
    clear_all();
    while (tf_count != 0) begin
      pop = 1;
      tick_cycle();
    end
    // several cavities in one cycle, pushed in cavity order
    bs_hit = 8'hA5;
    tick_cycle();
    cycles(PUSH_WAIT);
    if (tf_count !== 4) $fatal(1, "four trips expected 4 records seen %0d", tf_count);
    if (tf_rec[2:0] !== 0) $fatal(1, "oldest record cavity expected 0 seen %0d", tf_rec[2:0]);
    clear_all();
    // fill to overflow
    for (int k = 0; k < 4; k++) begin
      bs_hit = 8'hFF;
      tick_cycle();
      cycles(PUSH_WAIT);
      clear_all();
    end
    if (tf_count !== 16) $fatal(1, "FIFO count expected 16 seen %0d", tf_count);
    if (losses == 0) $fatal(1, "no record lost with the FIFO full");
    // push and pop together at full
    bs_hit = 8'h01;
    tick_cycle();
    pushes_then = pushes;
    pop = 1;
    tick_cycle();
    if (pushes != pushes_then + 1) $fatal(1, "push with pop at full did not happen");
    clear_all();
    // three edges in one cycle with one free entry and a pop: the two lowest
    // cavities fit and the third is lost
    pop = 1;
    tick_cycle();
    if (tf_count !== 15) $fatal(1, "FIFO count expected 15 seen %0d", tf_count);
    pushes_then = pushes;
    losses_then = losses;
    bs_hit = 8'h92;
    tick_cycle();
    pop = 1;
    #1;
    if (!tf_overflow) $fatal(1, "cycle %0d: no overflow with three edges and two free", cycle);
    tick_cycle();
    if (pushes != pushes_then + 2 || losses != losses_then + 1 || tf_count !== 16)
      $fatal(
          1,
          "three edges into two free entries: pushed %0d lost %0d count %0d",
          pushes - pushes_then,
          losses - losses_then,
          tf_count
      );
    clear_all();
    while (tf_count != 0) begin
      pop = 1;
      tick_cycle();
    end
    // a pop of the empty FIFO in the push cycle removes nothing
    bs_hit = 8'h0A;
    tick_cycle();
    pop = 1;
    #1;
    if (tf_count !== 0) $fatal(1, "cycle %0d: FIFO not empty before the push", cycle);
    tick_cycle();
    if (tf_count !== 2 || tf_rec[2:0] !== 1 || tf_overflow)
      $fatal(
          1,
          "pop of the empty FIFO in the push cycle: count %0d, oldest cavity %0d",
          tf_count,
          tf_rec[2:0]
      );
    clear_all();
    while (tf_count != 0) begin
      pop = 1;
      tick_cycle();
    end
  endtask

  // CLEAR AND RE-TRIP
  // Every cavity trips, one is cleared and trips again. Each edge must leave
  // its own record, in edge order, with its own cause and time, whatever the
  // distance between the edges. The pending window of the lower cavities'
  // records is where the edges used to merge.
  task automatic drain_fifo();
    while (tf_count != 0) begin
      pop = 1;
      tick_cycle();
    end
  endtask

  // Trips cavity cav by a backstop hit, or by a network decision when net is set.
  task automatic retrip(int cav, bit net);
    if (net) begin
      dec_vld   = 1;
      dec_cav   = cav;
      dec_score = 50;
    end else begin
      bs_hit[cav] = 1;
    end
    tick_cycle();
  endtask

  task automatic check_retrip(int cav, bit net, string what);
    bit [159:0] seen[$];
    int mine[$];
    cycles(PUSH_WAIT);
    if (tf_count !== N_CAV + 1)
      $fatal(1, "cycle %0d: %s: %0d records, expected %0d", cycle, what, tf_count, N_CAV + 1);
    while (tf_count != 0) begin
      seen.push_back(tf_rec);
      pop = 1;
      tick_cycle();
    end
    foreach (seen[k]) if (seen[k][2:0] == cav) mine.push_back(k);
    if (mine.size() != 2)
      $fatal(1, "cycle %0d: %s: %0d records of cavity %0d", cycle, what, mine.size(), cav);
    if (seen[mine[0]][6:4] !== TRIP_BACKSTOP ||
        seen[mine[1]][6:4] !== (net ? TRIP_NET : TRIP_BACKSTOP))
      $fatal(
          1, "cycle %0d: %s: causes %b then %b", cycle, what, seen[mine[0]][6:4], seen[mine[1]][6:4]
      );
    if (seen[mine[1]][143:128] <= seen[mine[0]][143:128])
      $fatal(
          1,
          "cycle %0d: %s: offsets %0d then %0d",
          cycle,
          what,
          seen[mine[0]][143:128],
          seen[mine[1]][143:128]
      );
    if (net) decide(cav, -5);
    clear_all();
  endtask

  task automatic test_retrip();
    cav_en = 8'hFF;
    refill_full = 8'hFF;
    policy = 0;
    trip_hi = 10;
    trip_lo = 0;
    persist = 1;
    arm_block();
    clear_all();
    drain_fifo();
    for (int cav = 0; cav < N_CAV; cav++) begin
      for (int offset = 0; offset < RETRIP_OFFSETS; offset++) begin
        // clear offset cycles after the latch reads set, re-trip at once
        bs_hit = '1;
        tick_cycle();
        cycles(offset);
        clear_vld  = 1;
        clear_mask = 1 << cav;
        tick_cycle();
        retrip(cav, offset[0]);
        check_retrip(cav, offset[0], $sformatf("clear at %0d, cavity %0d", offset, cav));

        // clear at once, re-trip offset cycles later
        bs_hit = '1;
        tick_cycle();
        clear_vld  = 1;
        clear_mask = 1 << cav;
        tick_cycle();
        cycles(offset);
        retrip(cav, !offset[0]);
        check_retrip(cav, !offset[0], $sformatf("re-trip at %0d, cavity %0d", offset, cav));
      end
    end
  endtask

  // SATURATION
  // The persistence count stops at 255, and with no tick the cycle offset stops at 65535, which
  // a trip record then carries.
  task automatic test_saturation();
    bit [159:0] rec;
    cav_en = 8'h01;
    refill_full = 8'hFF;
    policy = 0;
    trip_hi = 10;
    trip_lo = 8'hFE;
    persist = 3;
    arm_block();
    clear_all();
    drain_fifo();
    for (int n = 0; n < 260; n++) decide(0, 20);
    if (vt_cnt[7:0] !== 8'd255) $fatal(1, "count after 260 high scores %0d", vt_cnt[7:0]);
    expect_bit(vt_trip[0], 1, "network trip on the way to saturation");
    decide(0, 11);
    if (vt_cnt[7:0] !== 8'd255) $fatal(1, "saturated count moved to %0d", vt_cnt[7:0]);
    decide(0, -3);
    if (vt_cnt[7:0] !== 0) $fatal(1, "count below TRIP_LO after saturation %0d", vt_cnt[7:0]);
    clear_all();
    drain_fifo();

    cycles(65600);
    if (tm_offset !== 16'hFFFF) $fatal(1, "cycle offset %0d after 65,600 cycles", tm_offset);
    bs_hit[0] = 1;
    tick_cycle();
    cycles(PUSH_WAIT);
    rec = tf_rec;
    if (tf_count !== 1 || rec[143:128] !== 16'hFFFF)
      $fatal(
          1,
          "record of a trip with the offset saturated: %0d records, offset %0d",
          tf_count,
          rec[143:128]
      );
    drain_fifo();
    clear_all();
    tm_tick = 1;
    tick_cycle();
    tick_cycle();
    if (tm_offset !== 16'd1) $fatal(1, "cycle offset %0d one cycle after the tick", tm_offset);
  endtask

  // RANDOM
  task automatic test_random();
    int unsigned seed;
    seed = 32'h5EED_0001;
    void'($urandom(seed));
    cav_en  = 8'h3F;
    trip_hi = 20;
    trip_lo = 0;
    persist = 4;
    policy  = 0;
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      int roll;
      roll = $urandom_range(0, 999);
      if (roll < 250) begin
        dec_vld   = 1;
        dec_cav   = $urandom_range(0, N_CAV - 1);
        dec_score = $urandom_range(0, 60) - 20;
      end
      for (int c = 0; c < N_CAV; c++) begin
        if ($urandom_range(0, 999) < 2) begin
          bs_hit[c]   = 1;
          bs_level[c] = 1;
        end else if ($urandom_range(0, 99) < 5) begin
          bs_level[c] = 0;
        end
      end
      if ($urandom_range(0, 99) < 3) begin
        clear_vld  = 1;
        clear_mask = $urandom;
      end
      if ($urandom_range(0, 99) < 20) pop = 1;
      if ($urandom_range(0, 999) < 3) tm_tick = 1;
      if ($urandom_range(0, 999) < 5) begin
        swap_req  = 1;
        swap_bank = $urandom_range(0, 3) == 0 ? !r_bank : r_bank;
      end
      if ($urandom_range(0, 999) < 30) boundary = 1;
      if ($urandom_range(0, 999) < 8) begin
        cause_clr   = '1;
        refill_full = $urandom_range(0, 3) == 0 ? $urandom : 8'hFF;
      end
      if ($urandom_range(0, 999) < 2) begin
        digest  = $urandom_range(0, 7) == 0 ? $urandom : bank_crc[r_pending?r_target : r_bank];
        prot_wr = 1;
      end
      if ($urandom_range(0, 1999) < 1) prot_wr = 1;
      if ($urandom_range(0, 1999) < 1) ev_stream = 1;
      if ($urandom_range(0, 1999) < 1) ev_uncorr = 1;
      if ($urandom_range(0, 1999) < 1) ev_deadline = 1;
      if ($urandom_range(0, 999) < 3 && command_left == 0 && !bank_wr_busy)
        start_write(!r_bank, $urandom_range(1, 8));
      if ($urandom_range(0, 999) < 1) begin
        policy  = !policy;
        prot_wr = 1;
      end
      if ($urandom_range(0, 1999) < 1) begin
        cav_en  = $urandom;
        prot_wr = 1;
      end
      walk_delay = $urandom_range(1, 12);
      tick_cycle();
    end
  endtask

  initial begin
    rst_n = 0;
    cycle = 0;
    swap_bank = 0;
    bank_wr_bank = 0;
    digest = 0;
    cav_en = 0;
    refill_full = 0;
    wk_crc = 0;
    dec_cav = 0;
    dec_score = 0;
    bs_level = 0;
    policy = 0;
    trip_hi = 8'h7F;
    trip_lo = 8'h7F;
    persist = 4;
    tm_time = 64'h0123_4567_0000_0000;
    walk_corrupt = 0;
    pushes = 0;
    losses = 0;
    swaps_taken = 0;
    upsets = 0;
    armed_cycles = 0;
    net_trips = 0;
    policy_trips = 0;
    do_reset();
    test_reset_values();
    test_swap_outcomes();
    test_causes();
    test_event_at_swap();
    test_write_at_swap();
    test_pulse_upsets();
    test_decisions();
    test_upsets();
    test_fifo();
    test_retrip();
    test_saturation();
    armed_cycles = 0;
    net_trips = 0;
    policy_trips = 0;
    test_random();
    $display("random: armed %0d of %0d cycles, network trips %0d, policy trips %0d", armed_cycles,
             RANDOM_CYCLES, net_trips, policy_trips);
    if (armed_cycles < RANDOM_CYCLES / 10 || net_trips == 0 || policy_trips == 0)
      $fatal(1, "random phase did not reach armed operation and both trip kinds");
    // reset in mid-traffic and an access in the first cycle after it
    do_reset();
    cav_en = 8'h03;
    bs_hit = 8'h01;
    tick_cycle();
    test_reset_values();
    $display("records pushed %0d lost %0d, swaps %0d, upsets %0d", pushes, losses, swaps_taken,
             upsets);
    $display("PASS ctrl");
    $finish;
  end

endmodule
