/* verilator lint_off BLKSEQ */  // the monitor keeps its expected state in blocking variables
/* verilator lint_off WIDTHEXPAND */  // expectations are computed in int and longint
/* verilator lint_off WIDTHTRUNC */  // same reason as above
/* verilator lint_off UNUSEDSIGNAL */  // task arguments are wider than the fields they fill
/* verilator lint_off SYNCASYNCNET */  // monitors sample the reset synchronously
module tb_gq_front;

  localparam int N_CAV = 8;
  localparam int CAV_W = 3;
  localparam int NF = N_CAV * 8;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BS_TARGET = 42;  // bs_hit edge after the accepting edge

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "gq_model.svh"

  // CLOCK, RESET AND WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DUT SIGNALS
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [63:0] s_axis_tdata;
  logic s_axis_tlast;
  logic [N_CAV-1:0] cav_en;
  logic [15:0] stale_limit;
  logic [15:0] skew_limit;
  logic [N_CAV-1:0] touch;
  logic feat_release;
  logic [NF*32-1:0] norm_off;
  logic [NF*16-1:0] norm_scl;
  logic [NF*6-1:0] norm_shf;
  logic [N_CAV*32-1:0] cal_kf;
  logic [N_CAV*32-1:0] cal_kr;
  logic [N_CAV*32-1:0] cal_ku;
  logic [N_CAV*16-1:0] phi_ref;
  logic [N_CAV*32-1:0] bs_pd;
  logic [N_CAV*32-1:0] bs_d;
  logic [N_CAV*32-1:0] bs_pr;
  logic rd_en;
  logic rd_slot;
  logic [CAV_W-1:0] rd_cav;

  logic ing_smp_vld;
  logic [CAV_W-1:0] ing_smp_cav;
  logic [15:0] ing_smp_seq;
  logic [95:0] ing_smp_data;
  logic ing_smp_disc;
  logic ing_smp_inwin;
  logic ing_smp_first;
  logic ing_smp_last;
  logic ing_trig;
  logic ing_trig_slot;
  logic [N_CAV-1:0] ing_trig_valid;
  logic ing_recover;
  logic [N_CAV-1:0] ing_flt_gap;
  logic [N_CAV-1:0] ing_flt_order;
  logic [N_CAV-1:0] ing_flt_stale;
  logic ing_flt_frame;
  logic ing_drop;
  logic fe_smp_vld;
  logic [CAV_W-1:0] fe_smp_cav;
  logic [31:0] fe_smp_pd;
  logic [16:0] fe_smp_d;
  logic [31:0] fe_smp_pr;
  logic [63:0] fe_rd_feat;
  logic fe_sat_vld;
  logic [CAV_W-1:0] fe_sat_cav;
  logic [3:0] fe_sat_cnt;
  logic [N_CAV-1:0] bs_hit;
  logic [N_CAV-1:0] bs_level;

  // DUTS
  gq_ingest #(
      .N_CAV(N_CAV)
  ) u_ingest (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_port_n     (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .cfg_cav_en     (cav_en),
      .cfg_stale_limit(stale_limit),
      .cfg_skew_limit (skew_limit),
      .cfg_touch      (touch),
      .feat_release   (feat_release),
      .ing_smp_vld    (ing_smp_vld),
      .ing_smp_cav    (ing_smp_cav),
      .ing_smp_seq    (ing_smp_seq),
      .ing_smp_data   (ing_smp_data),
      .ing_smp_disc   (ing_smp_disc),
      .ing_smp_inwin  (ing_smp_inwin),
      .ing_smp_first  (ing_smp_first),
      .ing_smp_last   (ing_smp_last),
      .ing_trig       (ing_trig),
      .ing_trig_slot  (ing_trig_slot),
      .ing_trig_valid (ing_trig_valid),
      .ing_recover    (ing_recover),
      .ing_flt_gap    (ing_flt_gap),
      .ing_flt_order  (ing_flt_order),
      .ing_flt_stale  (ing_flt_stale),
      .ing_flt_frame  (ing_flt_frame),
      .ing_drop       (ing_drop)
  );

  gq_feature #(
      .N_CAV(N_CAV)
  ) u_feature (
      .clk         (clk),
      .rst_n       (rst_n),
      .smp_vld     (ing_smp_vld),
      .smp_cav     (ing_smp_cav),
      .smp_seq     (ing_smp_seq),
      .smp_data    (ing_smp_data),
      .smp_disc    (ing_smp_disc),
      .smp_inwin   (ing_smp_inwin),
      .smp_first   (ing_smp_first),
      .smp_last    (ing_smp_last),
      .cfg_norm_off(norm_off),
      .cfg_norm_scl(norm_scl),
      .cfg_norm_shf(norm_shf),
      .cfg_cal_kf  (cal_kf),
      .cfg_cal_kr  (cal_kr),
      .cfg_cal_ku  (cal_ku),
      .cfg_phi_ref (phi_ref),
      .cfg_touch   (norm_touch),
      .rd_en       (rd_en),
      .rd_slot     (rd_slot),
      .rd_cav      (rd_cav),
      .fe_rd_feat  (fe_rd_feat),
      .fe_smp_vld  (fe_smp_vld),
      .fe_smp_cav  (fe_smp_cav),
      .fe_smp_pd   (fe_smp_pd),
      .fe_smp_d    (fe_smp_d),
      .fe_smp_pr   (fe_smp_pr),
      .fe_sat_vld  (fe_sat_vld),
      .fe_sat_cav  (fe_sat_cav),
      .fe_sat_cnt  (fe_sat_cnt)
  );

  gq_backstop #(
      .N_CAV(N_CAV)
  ) u_backstop (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_vld   (fe_smp_vld),
      .smp_cav   (fe_smp_cav),
      .smp_pd    (fe_smp_pd),
      .smp_d     (fe_smp_d),
      .smp_pr    (fe_smp_pr),
      .cfg_cav_en(cav_en),
      .cfg_bs_pd (bs_pd),
      .cfg_bs_d  (bs_d),
      .cfg_bs_pr (bs_pr),
      .bs_hit    (bs_hit),
      .bs_level  (bs_level)
  );

  // STANDALONE CORDIC AND MAPPER LANE
  logic cr_in_vld;
  logic [15:0] cr_in_i;
  logic [15:0] cr_in_q;
  logic cr_vld;
  logic [15:0] cr_amp;
  logic [15:0] cr_ang;
  logic [31:0] fm_raw;
  logic [31:0] fm_off;
  logic [15:0] fm_scl;
  logic [5:0] fm_shf;
  logic [7:0] fm_q;
  logic fm_sat;

  gq_cordic u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .in_vld(cr_in_vld),
      .in_i  (cr_in_i),
      .in_q  (cr_in_q),
      .cr_vld(cr_vld),
      .cr_amp(cr_amp),
      .cr_ang(cr_ang)
  );

  gq_featmap u_featmap (
      .clk      (clk),
      .fm_raw_m0(fm_raw),
      .fm_off_m0(fm_off),
      .fm_scl_m0(fm_scl),
      .fm_shf_m0(fm_shf),
      .fm_q_m6  (fm_q),
      .fm_sat_m6(fm_sat)
  );

  // UTILITIES
  function automatic int sext16(logic [15:0] v);
    return int'($signed(v));
  endfunction

  function automatic logic [15:0] cfg16(logic [N_CAV*16-1:0] vec, int c);
    return vec[c*16+:16];
  endfunction

  function automatic logic [31:0] cfg32(logic [N_CAV*32-1:0] vec, int c);
    return vec[c*32+:32];
  endfunction

  // CORDIC AND MAPPER CASES
  typedef struct {
    int i;
    int q;
  } iq_t;
  iq_t cr_sent[$];
  int cr_checked;

  typedef struct {
    longint raw;
    int off;
    int scl;
    int shf;
  } map_t;
  map_t fm_sent[$];
  logic fm_in_vld;
  logic [5:0] fm_vld_pipe;
  int fm_checked;
  int fm_ties;
  int fm_sats;

  always @(posedge clk) begin
    int amp;
    int ang;
    if (rst_n && cr_vld) begin
      iq_t v;
      if (cr_sent.size() == 0) $fatal(1, "CORDIC output with no input");
      v = cr_sent.pop_front();
      dpi_cordic(v.i, v.q, amp, ang);
      if (amp != int'(cr_amp) || ang != sext16(cr_ang))
        $fatal(
            1,
            "CORDIC (%0d, %0d): expected amp %0d ang %0d, seen amp %0d ang %0d",
            v.i,
            v.q,
            amp,
            ang,
            cr_amp,
            sext16(
                cr_ang
            )
        );
      cr_checked++;
    end
  end

  always @(posedge clk) begin
    int q;
    int sat;
    fm_vld_pipe <= {fm_vld_pipe[4:0], fm_in_vld};
    if (fm_vld_pipe[5]) begin
      map_t m;
      m = fm_sent.pop_front();
      q = dpi_feature_map(m.raw, m.off, m.scl, m.shf, sat);
      if (q != int'($signed(fm_q)) || sat != int'(fm_sat))
        $fatal(
            1,
            "mapper raw %0d off %0d scl %0d shf %0d: expected %0d sat %0d, seen %0d sat %0d",
            m.raw,
            m.off,
            m.scl,
            m.shf,
            q,
            sat,
            $signed(
                fm_q
            ),
            fm_sat
        );
      fm_checked++;
      if (sat != 0) fm_sats++;
    end
  end

  task automatic cordic_case(int i, int q);
    iq_t v;
    v.i = i;
    v.q = q;
    cr_sent.push_back(v);
    cr_in_vld = 1'b1;
    cr_in_i   = i[15:0];
    cr_in_q   = q[15:0];
    @(posedge clk);
    #1;
    cr_in_vld = 1'b0;
  endtask

  task automatic map_case(longint raw, int off, int scl, int shf);
    map_t   m;
    longint product;
    m.raw   = raw;
    m.off   = off;
    m.scl   = scl;
    m.shf   = shf;
    product = (raw - longint'(off)) * longint'(scl);
    if (shf > 0 && (product & ((64'sd1 <<< shf) - 1)) == (64'sd1 <<< (shf - 1))) fm_ties++;
    fm_sent.push_back(m);
    fm_in_vld = 1'b1;
    fm_raw = raw[31:0];
    fm_off = off;
    fm_scl = scl[15:0];
    fm_shf = shf[5:0];
    @(posedge clk);
    #1;
  endtask

  task automatic run_arith_cases();
    int values[10] = '{0, 1, -1, 32767, -32768, 100, -100, 23170, -23170, 12345};
    for (int a = 0; a < 10; a++) for (int b = 0; b < 10; b++) cordic_case(values[a], values[b]);
    for (int n = 0; n < 2000; n++) begin
      int i;
      int q;
      i = sext16(16'($urandom));
      q = sext16(16'($urandom));
      case (n % 4)
        0: cordic_case(i, q);
        1: cordic_case(i >>> ($urandom % 15), q >>> ($urandom % 15));
        2: cordic_case(-32768 + int'($urandom % 4), q >>> ($urandom % 15));
        default: cordic_case(i >>> ($urandom % 15), -32768 + int'($urandom % 3));
      endcase
    end

    map_case(0, 0, 1, 0);
    map_case(127, 0, 1, 0);
    map_case(128, 0, 1, 0);
    map_case(-129, 0, 1, 0);
    map_case(32'h7FFF_FFFF, 32'sh8000_0000, -32768, 0);
    map_case(-32'sd2147483648, 32'sh7FFF_FFFF, -32768, 63);
    map_case(-32'sd2147483648, 32'sh7FFF_FFFF, 32767, 63);
    map_case(-5, 0, 1, 63);
    for (int s = 1; s < 8; s++) begin
      for (int k = -20; k <= 20; k++) map_case(longint'(k) <<< (s - 1), 0, 1, s);
    end
    for (int n = 0; n < 4000; n++) begin
      longint raw;
      int off;
      int scl;
      int shf;
      raw = longint'($signed($urandom)) >>> ($urandom % 32);
      off = $signed($urandom) >>> ($urandom % 32);
      scl = sext16(16'($urandom)) >>> ($urandom % 16);
      shf = (n % 3 == 0) ? int'($urandom % 64) : int'($urandom % 40);
      map_case(raw, off, scl, shf);
    end
    fm_in_vld = 1'b0;
    repeat (30) @(posedge clk);
    if (cr_sent.size() != 0 || fm_sent.size() != 0) $fatal(1, "arithmetic results missing");
    $display("cordic %0d cases, mapper %0d cases (%0d ties, %0d saturated)", cr_checked,
             fm_checked, fm_ties, fm_sats);
  endtask

  // EXPECTED STREAM BEHAVIOUR
  // Ingest rules as the specification states them, tracked from the accepted beats.
  typedef struct {
    int cav;
    int pd;
    int d;
    int pr;
    int hit;
    longint accept;
  } smp_t;
  smp_t exp_smp[$];
  smp_t exp_hit[$];

  typedef struct {
    int cav;
    int seq;
    bit disc;
    bit inwin;
    bit first;
    bit last;
  } ing_t;
  ing_t exp_ing[$];

  typedef struct {
    int cav;
    int cnt;
    longint open;
    longint close;
  } sat_t;
  sat_t exp_sat[$];

  typedef struct {
    int win;
    int slot;
    int valid;
    int complete;
    longint at;
    logic [63:0] feat[N_CAV];
    longint open[N_CAV];
    longint close[N_CAV];
  } trig_t;
  trig_t trig_q[$];

  int state;  // 0 beat 0, 1 beat 1, 2 skip
  logic [63:0] beat0;
  bit beat0_bad;

  bit tb_sync[N_CAV];
  bit tb_have[N_CAV];
  int tb_next[N_CAV];
  int tb_prev_seq[N_CAV];
  int tb_prev_a[N_CAV];
  int tb_prev_e[N_CAV];
  longint tb_last_smp[N_CAV];
  longint tb_wait_start[N_CAV];
  bit tb_clean[N_CAV];
  bit tb_done[N_CAV];
  bit tb_complete[N_CAV];
  int tb_vals[N_CAV][8][8];
  logic [63:0] tb_feat[2][N_CAV];
  bit tb_open;
  int tb_open_win;
  longint tb_open_at;
  bit tb_trig_seen;
  int tb_trig_win;
  logic [N_CAV-1:0] tb_en_q;
  logic [15:0] tb_stale_q;  // limits of the previous cycle
  logic [15:0] tb_skew_q;
  logic [15:0] tb_skew_qq;  // the window limit is registered once more

  // INPUT SLICE AND WINDOW BUFFERS
  // Beats are accepted when they leave the two-entry slice, which a closing
  // beat 0 leaves only while no other window holds the buffer of its parity.
  logic [64:0] tb_slice[$];
  bit tb_held[2];
  int tb_held_win[2];
  int tb_triggered[$];

  logic [N_CAV-1:0] exp_gap;
  logic [N_CAV-1:0] exp_order;
  bit exp_frame;
  bit exp_drop;
  int frame_faults;
  int gap_faults;
  int order_faults;
  int stale_faults;
  int drops;
  int samples_seen;
  int triggers;
  int windows_checked;
  int hits_seen;
  int smp_lat;
  int bs_lat_max;
  int feat_lat_max;
  longint close_at[N_CAV];
  int tready_low;
  int stall_expected;

  function automatic bit expected_in(int c);
    return tb_open && tb_en_q[c] && tb_sync[c] && ((tb_next[c] >> 3) & 16'h1FFF) == tb_open_win;
  endfunction

  // Window features as the model gives them, stored by slot and cavity.
  function automatic void close_window(int c, int win);
    int a[8];
    int phi[8];
    int pf[8];
    int pr[8];
    int pd[8];
    int d[8];
    int raw[8];
    int sats;
    logic [63:0] feat;
    sat_t s;
    for (int k = 0; k < 8; k++) begin
      a[k]   = tb_vals[c][k][0];
      phi[k] = tb_vals[c][k][1];
      pf[k]  = tb_vals[c][k][3];
      pr[k]  = tb_vals[c][k][4];
      pd[k]  = tb_vals[c][k][6];
      d[k]   = tb_vals[c][k][7];
    end
    dpi_window_features(a, phi, pf, pr, pd, d, raw);
    sats = 0;
    for (int j = 0; j < 8; j++) begin
      int q;
      int sat;
      int f;
      f = c * 8 + j;
      q = dpi_feature_map(
          longint'(raw[j]),
          int'($signed(
              norm_off[f*32+:32]
          )),
          sext16(
              norm_scl[f*16+:16]
          ),
          int'(norm_shf[f*6+:6]),
          sat
      );
      feat[j*8+:8] = q[7:0];
      sats += sat;
    end
    tb_feat[win&1][c] = feat;
    tb_span_open[win&1][c] = tb_first_at[c];
    tb_span_close[win&1][c] = close_at[c];
    s.cav = c;
    s.cnt = sats;
    s.open = tb_first_at[c];
    s.close = close_at[c];
    exp_sat.push_back(s);
  endfunction

  function automatic void take_sample(logic [63:0] b0, logic [63:0] b1, longint at);
    int c;
    int seq;
    int pos;
    int win;
    int iq[6];
    int vals[8];
    bit disc;
    bit fault;
    bit inwin;
    smp_t s;
    ing_t g;
    int ahead;
    c   = int'(b0[47:40]);
    seq = int'(b0[63:48]);
    pos = seq & 7;
    win = seq >> 3;
    if (!cav_en[c]) begin
      exp_drop = 1'b1;
      return;
    end
    iq[0] = sext16(b0[31:16]);
    iq[1] = sext16(b0[15:0]);
    iq[2] = sext16(b1[63:48]);
    iq[3] = sext16(b1[47:32]);
    iq[4] = sext16(b1[31:16]);
    iq[5] = sext16(b1[15:0]);
    disc  = !tb_have[c] || seq != ((tb_prev_seq[c] + 1) & 16'hFFFF);
    dpi_sample_values(iq, int'(cfg32(cal_kf, c)), int'(cfg32(cal_kr, c)), int'(cfg32(cal_ku, c)),
                      int'(cfg16(phi_ref, c)), !disc, tb_prev_a[c], tb_prev_e[c], vals);
    tb_have[c] = 1'b1;
    tb_prev_seq[c] = seq;
    tb_prev_a[c] = vals[0];
    tb_prev_e[c] = vals[2];
    tb_last_smp[c] = at;
    s.cav = c;
    s.pd = vals[6];
    s.d = vals[7];
    s.pr = vals[4];
    s.hit = (vals[6] > int'($signed(cfg32(bs_pd, c)))) || (
        vals[7] > int'($signed(cfg32(bs_d, c)))) || (longint'(vals[4]) > longint'(cfg32(bs_pr, c)));
    s.accept = at;
    exp_smp.push_back(s);
    if (s.hit) exp_hit.push_back(s);

    fault = 1'b0;
    if (tb_sync[c]) begin
      ahead = (seq - tb_next[c]) & 16'hFFFF;
      if (ahead != 0) begin
        fault = 1'b1;
        if (ahead < 32768) exp_gap[c] = 1'b1;
        else exp_order[c] = 1'b1;
      end else if (pos == 7 &&
                   (tb_open ? win != tb_open_win : (tb_trig_seen && win == tb_trig_win))) begin
        fault = 1'b1;
        exp_order[c] = 1'b1;
      end
    end
    inwin = !fault && (tb_sync[c] || pos == 0);
    if (inwin && !tb_sync[c]) tb_wait_start[c] = at;
    tb_sync[c] = inwin;
    tb_next[c] = (seq + 1) & 16'hFFFF;
    g.cav = c;
    g.seq = seq;
    g.disc = disc;
    g.inwin = inwin;
    g.first = inwin && pos == 0;
    g.last = inwin && pos == 7;
    exp_ing.push_back(g);

    if (inwin) begin
      if (pos == 0) tb_clean[c] = !touch[c];
      if (pos == 0) tb_first_at[c] = at;
      if (pos == 7 && c == touch_cav && touch_on_close) begin
        touch_due = at + touch_offset;
        touch_due_cav = c;
      end
      for (int k = 0; k < 8; k++) tb_vals[c][pos][k] = vals[k];
      if (pos == 7) begin
        close_at[c] = at;
        close_window(c, win);
        tb_done[c] = tb_clean[c] && !touch[c];
        tb_complete[c] = 1'b1;
        tb_wait_start[c] = at;
        if (!tb_open) begin
          tb_open = 1'b1;
          tb_open_win = win;
          tb_open_at = at;
          tb_held[win&1] = 1'b1;
          tb_held_win[win&1] = win;
        end
      end
    end
  endfunction

  function automatic void take_beat(logic [63:0] data, logic last, longint at);
    case (state)
      0: begin
        if (last) exp_frame = 1'b1;
        else begin
          beat0 = data;
          beat0_bad = data[47:40] >= N_CAV;
          if (beat0_bad) exp_frame = 1'b1;
          state = 1;
        end
      end
      1: begin
        if (!last) begin
          exp_frame = 1'b1;
          state = 2;
        end else begin
          state = 0;
          if (!beat0_bad) take_sample(beat0, data, at);
        end
      end
      default: if (last) state = 0;
    endcase
  endfunction

  // NORM AND CAL WRITES
  // A write to a cavity's NORM or CAL registers that completes from the
  // acceptance of a window's sample 0 up to and including FEAT_WRITE cycles
  // after that of its closing sample zeroes the window and its saturations.
  localparam int FEAT_WRITE = 33;
  logic [N_CAV-1:0] norm_touch;
  longint touch_at[N_CAV][$];
  longint tb_first_at[N_CAV];
  longint tb_span_open[2][N_CAV];
  longint tb_span_close[2][N_CAV];
  int zeroed_windows;
  int touch_cav;  // cavity of the planned touch, -1 for none
  int touch_sample0;  // cycles after beat 0 of sample 0 is sent, -1 for none
  bit touch_on_close;  // touch_offset cycles after the closing sample
  int touch_offset;
  int touch_due_cav;
  longint touch_due;

  function automatic bit touched(int c, longint open, longint close);
    foreach (touch_at[c][k])
    if (touch_at[c][k] >= open && touch_at[c][k] <= close + FEAT_WRITE) return 1;
    return 0;
  endfunction

  always @(negedge clk) begin
    norm_touch = '0;
    if (touch_due == cycle) norm_touch[touch_due_cav] = 1'b1;
  end

  always @(posedge clk) begin
    for (int c = 0; c < N_CAV; c++) if (rst_n && norm_touch[c]) touch_at[c].push_back(cycle);
  end

  // MONITOR
  // Runs at every edge on the values of the cycle that the edge ends.
  always @(posedge clk) begin
    logic [N_CAV-1:0] stale_exp;
    bit trig_exp;
    int expected;
    if (!rst_n) begin
      state = 0;
      tb_open = 0;
      tb_trig_seen = 0;
      for (int c = 0; c < N_CAV; c++) begin
        tb_sync[c] = 0;
        tb_have[c] = 0;
        tb_done[c] = 0;
        tb_complete[c] = 0;
        tb_clean[c] = 0;
      end
      exp_gap = '0;
      exp_order = '0;
      exp_frame = 0;
      exp_drop = 0;
      tb_en_q = '0;
      tb_stale_q = stale_limit;
      tb_skew_q = skew_limit;
      tb_skew_qq = GQ_SKEW_RST;
      tb_slice.delete();
      tb_held = '{0, 0};
      tb_triggered.delete();
    end else begin
      // faults revealed by the samples of the previous edge
      if (ing_flt_gap !== exp_gap || ing_flt_order !== exp_order || ing_flt_frame !== exp_frame ||
          ing_drop !== exp_drop)
        $fatal(
            1,
            "cycle %0d: faults gap %b order %b frame %b drop %b, expected %b %b %b %b",
            cycle,
            ing_flt_gap,
            ing_flt_order,
            ing_flt_frame,
            ing_drop,
            exp_gap,
            exp_order,
            exp_frame,
            exp_drop
        );
      gap_faults += $countones(ing_flt_gap);
      order_faults += $countones(ing_flt_order);
      frame_faults += int'(ing_flt_frame);
      drops += int'(ing_drop);
      exp_gap   = '0;
      exp_order = '0;
      exp_frame = 0;
      exp_drop  = 0;

      // stale declarations of the previous cycle
      for (int c = 0; c < N_CAV; c++) begin
        longint decided;
        decided = cycle - 1;
        stale_exp[c] = tb_en_q[c] && tb_sync[c] && tb_last_smp[c] != decided &&
            ((((tb_next[c] & 7) != 0) && decided - tb_last_smp[c] >= tb_stale_q) ||
             decided - tb_wait_start[c] >= GQ_TICK_CYCLES + tb_skew_qq ||
             (expected_in(c) && decided - tb_open_at >= tb_skew_q));
      end
      if (ing_flt_stale !== stale_exp) begin
        for (int c = 0; c < N_CAV; c++)
        $display(
            "cavity %0d: sync %b next %0d last sample %0d wait start %0d open %b at %0d expected %b limits %0d %0d"
                ,
            c,
            tb_sync[c],
            tb_next[c],
            tb_last_smp[c],
            tb_wait_start[c],
            tb_open,
            tb_open_at,
            expected_in(
                c
            ),
            stale_limit,
            skew_limit
        );
        $fatal(1, "cycle %0d: stale faults %b, expected %b", cycle, ing_flt_stale, stale_exp);
      end
      for (int c = 0; c < N_CAV; c++) if (stale_exp[c]) tb_sync[c] = 0;
      stale_faults += $countones(ing_flt_stale);

      // a cavity disabled in the previous cycle waits
      for (int c = 0; c < N_CAV; c++) begin
        if (!tb_en_q[c]) begin
          tb_sync[c] = 0;
          tb_have[c] = 0;
        end
      end

      // trigger
      expected = 0;
      for (int c = 0; c < N_CAV; c++) if (expected_in(c)) expected++;
      trig_exp = tb_open && expected == 0;
      if (ing_trig !== trig_exp)
        $fatal(
            1,
            "cycle %0d: trigger %b, expected %b (open %0d window %0d)",
            cycle,
            ing_trig,
            trig_exp,
            tb_open,
            tb_open_win
        );
      if (trig_exp) begin
        trig_t t;
        logic [N_CAV-1:0] valid;
        logic [N_CAV-1:0] complete;
        for (int c = 0; c < N_CAV; c++) begin
          valid[c] = tb_done[c];
          complete[c] = tb_complete[c];
          t.feat[c] = tb_feat[tb_open_win&1][c];
          t.open[c] = tb_span_open[tb_open_win&1][c];
          t.close[c] = tb_span_close[tb_open_win&1][c];
        end
        if (ing_trig_slot !== tb_open_win[0] || ing_trig_valid !== valid)
          $fatal(
              1,
              "cycle %0d: trigger slot %b valid %b, expected %b %b",
              cycle,
              ing_trig_slot,
              ing_trig_valid,
              tb_open_win[0],
              valid
          );
        t.win = tb_open_win;
        t.slot = tb_open_win & 1;
        t.valid = int'(valid);
        t.complete = int'(complete);
        t.at = cycle;
        trig_q.push_back(t);
        tb_triggered.push_back(tb_open_win & 1);
        triggers++;
        tb_open = 0;
        tb_trig_seen = 1;
        tb_trig_win = tb_open_win;
        for (int c = 0; c < N_CAV; c++) begin
          tb_done[c] = 0;
          tb_complete[c] = 0;
        end
      end

      // touches and enables seen at this edge
      for (int c = 0; c < N_CAV; c++) begin
        if (touch[c] || (cav_en[c] && !tb_en_q[c])) begin
          tb_clean[c] = 0;
          tb_done[c]  = 0;
        end
      end
      tb_en_q = cav_en;
      tb_stale_q = stale_limit;
      tb_skew_qq = tb_skew_q;
      tb_skew_q = skew_limit;

      // ingest sample outputs
      if (ing_smp_vld) begin
        ing_t g;
        if (exp_ing.size() == 0) $fatal(1, "cycle %0d: unexpected ingest sample", cycle);
        g = exp_ing.pop_front();
        if (int'(ing_smp_cav) != g.cav || int'(ing_smp_seq) != g.seq || ing_smp_disc != g.disc ||
            ing_smp_inwin != g.inwin || ing_smp_first != g.first || ing_smp_last != g.last)
          $fatal(
              1,
              "cycle %0d: ingest sample cav %0d seq %0d disc %b inwin %b first %b last %b, expected %0d %0d %b %b %b %b"
                  ,
              cycle,
              ing_smp_cav,
              ing_smp_seq,
              ing_smp_disc,
              ing_smp_inwin,
              ing_smp_first,
              ing_smp_last,
              g.cav,
              g.seq,
              g.disc,
              g.inwin,
              g.first,
              g.last
          );
      end

      // per-sample values at the backstop
      if (fe_smp_vld) begin
        smp_t s;
        int   lat;
        if (exp_smp.size() == 0) $fatal(1, "cycle %0d: unexpected backstop sample", cycle);
        s = exp_smp.pop_front();
        if (int'(fe_smp_cav) != s.cav || int'(fe_smp_pd) != s.pd || int'($signed(
                fe_smp_d
            )) != s.d || int'(fe_smp_pr) != s.pr)
          $fatal(
              1,
              "cycle %0d: sample of cavity %0d: pd %0d d %0d pr %0d, expected cav %0d pd %0d d %0d pr %0d"
                  ,
              cycle,
              fe_smp_cav,
              int'(fe_smp_pd),
              $signed(
                  fe_smp_d
              ),
              fe_smp_pr,
              s.cav,
              s.pd,
              s.d,
              s.pr
          );
        lat = int'(cycle - s.accept);
        if (smp_lat == 0) smp_lat = lat;
        else if (lat != smp_lat)
          $fatal(1, "cycle %0d: sample latency %0d, earlier %0d", cycle, lat, smp_lat);
        samples_seen++;
      end

      // backstop hits, seen here one edge after they are asserted
      for (int c = 0; c < N_CAV; c++) begin
        if (bs_hit[c]) begin
          smp_t s;
          int   lat;
          if (exp_hit.size() == 0 || exp_hit[0].cav != c)
            $fatal(1, "cycle %0d: unexpected backstop hit on cavity %0d", cycle, c);
          s   = exp_hit.pop_front();
          lat = int'(cycle - s.accept) - 1;
          if (lat > bs_lat_max) bs_lat_max = lat;
          if (lat > BS_TARGET) $fatal(1, "backstop hit %0d cycles after the sample", lat);
          if (bs_level[c] !== 1'b1) $fatal(1, "cycle %0d: backstop level low on a hit", cycle);
          hits_seen++;
        end
      end
      if (exp_hit.size() > 0 && cycle - exp_hit[0].accept > BS_TARGET + 1)
        $fatal(1, "backstop hit on cavity %0d missing", exp_hit[0].cav);

      // window features written to the buffer at this edge
      if (u_feature.write) begin
        int lat;
        lat = int'(cycle - close_at[u_feature.fe_cav_q[7]]);
        if (lat > feat_lat_max) feat_lat_max = lat;
        if (lat > GQ_FE_LATENCY)
          $fatal(1, "features written %0d cycles after the closing beat", lat);
        if (lat != FEAT_WRITE)
          $fatal(
              1,
              "features written %0d cycles after the closing beat, the specification gives %0d",
              lat,
              FEAT_WRITE
          );
      end

      // saturation reports
      if (fe_sat_vld) begin
        sat_t s;
        if (exp_sat.size() == 0) $fatal(1, "cycle %0d: unexpected saturation report", cycle);
        s = exp_sat.pop_front();
        if (touched(s.cav, s.open, s.close)) s.cnt = 0;
        if (int'(fe_sat_cav) != s.cav || int'(fe_sat_cnt) != s.cnt)
          $fatal(
              1,
              "cycle %0d: saturation cav %0d count %0d, expected %0d %0d",
              cycle,
              fe_sat_cav,
              fe_sat_cnt,
              s.cav,
              s.cnt
          );
      end

      // beats accepted at this edge
      if (s_axis_tready !== (tb_slice.size() < 2))
        $fatal(
            1,
            "cycle %0d: s_axis_tready %b with %0d beats in the slice",
            cycle,
            s_axis_tready,
            tb_slice.size()
        );
      if (!s_axis_tready) tready_low++;
      if (tb_slice.size() > 0) begin
        int head_seq;
        bit head_waits;
        head_seq = int'(tb_slice[0][63:48]);
        head_waits = state == 0 && (head_seq & 7) == 7 && tb_held[(head_seq>>3)&1] &&
            tb_held_win[(head_seq>>3)&1] != (head_seq >> 3);
        if (!head_waits) begin
          take_beat(tb_slice[0][63:0], tb_slice[0][64], cycle);
          void'(tb_slice.pop_front());
        end
      end
      if (s_axis_tvalid && s_axis_tready) tb_slice.push_back({s_axis_tlast, s_axis_tdata});
      if (feat_release && tb_triggered.size() > 0) tb_held[tb_triggered.pop_front()] = 1'b0;
    end
  end

  // NETWORK STAND-IN
  // Reads every cavity once the features must be in place, then frees the buffer.
  bit hold_release;

  initial begin
    rd_en = 0;
    rd_slot = 0;
    rd_cav = '0;
    feat_release = 0;
    forever begin
      trig_t t;
      @(posedge clk);
      #1;
      if (trig_q.size() > 0 && cycle >= trig_q[0].at + GQ_FE_LATENCY) begin
        t = trig_q.pop_front();
        for (int c = 0; c < N_CAV; c++) begin
          rd_en   = 1;
          rd_slot = t.slot[0];
          rd_cav  = c[CAV_W-1:0];
          @(posedge clk);
          #1;
          rd_en = 0;
          if (t.complete[c] && touched(c, t.open[c], t.close[c])) begin
            t.feat[c] = '0;
            zeroed_windows++;
          end
          if (t.complete[c] && fe_rd_feat !== t.feat[c])
            $fatal(
                1,
                "window %0d cavity %0d: features %h, expected %h",
                t.win,
                c,
                fe_rd_feat,
                t.feat[c]
            );
          if (t.complete[c]) windows_checked++;
        end
        while (hold_release) begin
          @(posedge clk);
          #1;
        end
        feat_release = 1;
        @(posedge clk);
        #1;
        feat_release = 0;
      end
    end
  end

  // STREAM DRIVER
  task automatic send_beat(logic [63:0] data, logic last);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tlast  = last;
    do @(posedge clk); while (!s_axis_tready);
    #1;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = 'x;
    s_axis_tlast  = 1'bx;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Probe vectors lean on the negative I axis so that phases wrap at half a turn.
  function automatic logic [63:0] make_beat1();
    logic [15:0] v[4];
    for (int k = 0; k < 4; k++) v[k] = 16'($urandom);
    if ($urandom % 4 == 0) v[0] = 16'h8000;
    return {v[0], v[1], v[2], v[3]};
  endfunction

  task automatic send_sample(int c, int seq, int gap_after);
    logic [15:0] pi;
    logic [15:0] pq;
    case ($urandom % 4)
      0: begin
        pi = 16'(-20000 - int'($urandom % 12000));
        pq = 16'(int'($urandom % 2000) - 1000);
      end
      1: begin
        pi = 16'h8000;
        pq = 16'($urandom);
      end
      default: begin
        pi = 16'($urandom);
        pq = 16'($urandom);
      end
    endcase
    if (c == touch_cav && (seq & 7) == 0 && touch_sample0 >= 0) begin
      touch_due = cycle + touch_sample0;
      touch_due_cav = c;
    end
    send_beat({seq[15:0], c[7:0], 8'h00, pi, pq}, 1'b0);
    send_beat(make_beat1(), 1'b1);
    idle(gap_after);
  endtask

  // One sample period: every cavity once, in a shuffled order.
  task automatic period(int seq, int spacing, int skip_cav = -1);
    int order[N_CAV];
    for (int c = 0; c < N_CAV; c++) order[c] = c;
    order.shuffle();
    for (int k = 0; k < N_CAV; k++) begin
      if (order[k] != skip_cav) send_sample(order[k], seq & 16'hFFFF, spacing);
    end
  endtask

  // Cavity c's sample of this period gets a Pd exactly on BS_PD (offset 0) or one above it
  // (offset 1). The model gives Pd from the cavity's own history, and the Pd and Pr
  // thresholds are put out of reach for the period.
  task automatic threshold_period(int seq_any, int c, int offset);
    logic [63:0] first_beat;
    logic [63:0] second_beat;
    int iq[6];
    int vals[8];
    bit disc;
    int order[N_CAV];
    int seq;
    seq = seq_any & 16'hFFFF;
    first_beat = {
      seq[15:0], c[7:0], 8'h00, 16'(-22000 - int'($urandom % 8000)), 16'($urandom % 3000)
    };
    second_beat = make_beat1();
    iq[0] = sext16(first_beat[31:16]);
    iq[1] = sext16(first_beat[15:0]);
    iq[2] = sext16(second_beat[63:48]);
    iq[3] = sext16(second_beat[47:32]);
    iq[4] = sext16(second_beat[31:16]);
    iq[5] = sext16(second_beat[15:0]);
    disc = !tb_have[c] || seq != ((tb_prev_seq[c] + 1) & 16'hFFFF);
    dpi_sample_values(iq, int'(cfg32(cal_kf, c)), int'(cfg32(cal_kr, c)), int'(cfg32(cal_ku, c)),
                      int'(cfg16(phi_ref, c)), !disc, tb_prev_a[c], tb_prev_e[c], vals);
    bs_pd[c*32+:32] = 32'(vals[6] - offset);
    bs_d[c*32+:32]  = 32'h7FFF_FFFF;
    bs_pr[c*32+:32] = 32'hFFFF_FFFF;

    for (int k = 0; k < N_CAV; k++) order[k] = k;
    order.shuffle();
    for (int k = 0; k < N_CAV; k++) begin
      if (order[k] == c) begin
        send_beat(first_beat, 1'b0);
        send_beat(second_beat, 1'b1);
        idle(6);
      end else begin
        send_sample(order[k], seq, 6);
      end
    end
  endtask

  // Every I and Q of every cavity at -32768, so that each power sum is 2^31 and saturates.
  task automatic corner_period(int seq);
    for (int c = 0; c < N_CAV; c++) begin
      send_beat({seq[15:0], c[7:0], 8'h00, 32'h8000_8000}, 1'b0);
      send_beat(64'h8000_8000_8000_8000, 1'b1);
      idle(6);
    end
  endtask

  task automatic drain(int cycles);
    idle(cycles);
    if (exp_smp.size() != 0 || exp_hit.size() != 0 || exp_ing.size() != 0)
      $fatal(
          1, "samples left unchecked: %0d %0d %0d", exp_smp.size(), exp_hit.size(), exp_ing.size()
      );
  endtask

  // CONFIGURATION
  task automatic random_config();
    for (int f = 0; f < NF; f++) begin
      norm_off[f*32+:32] = $signed($urandom) >>> ($urandom % 32);
      norm_scl[f*16+:16] = 16'($signed(16'($urandom)) >>> ($urandom % 16));
      norm_shf[f*6+:6]   = 6'($urandom % 48);
    end
    for (int c = 0; c < N_CAV; c++) begin
      // half the cavities near the envelope model's range, the rest anywhere
      if (c % 2 == 0) begin
        cal_kf[c*32+:32] = $urandom % (1 << 17);
        cal_kr[c*32+:32] = $urandom % (1 << 17);
        cal_ku[c*32+:32] = $urandom % (1 << 30) >> ($urandom % 12);
      end else begin
        cal_kf[c*32+:32] = $urandom;
        cal_kr[c*32+:32] = $urandom;
        cal_ku[c*32+:32] = $urandom;
      end
      phi_ref[c*16+:16] = 16'($urandom);
      bs_pd[c*32+:32]   = 32'h7000_0000 + ($urandom % 32'h0800_0000);
      bs_d[c*32+:32]    = 32'd30000 + ($urandom % 20000);
      bs_pr[c*32+:32]   = 32'h6000_0000 + ($urandom % 32'h2000_0000);
    end
  endtask

  // SCENARIOS
  int seq;
  int hits_before;
  logic [N_CAV*32-1:0] saved_pd;
  logic [N_CAV*32-1:0] saved_d;
  logic [N_CAV*32-1:0] saved_pr;

  initial begin
    void'($urandom(1));
    rst_n = 0;
    s_axis_tvalid = 0;
    s_axis_tdata = 'x;
    s_axis_tlast = 0;
    cav_en = '0;
    stale_limit = GQ_STALE_RST;
    skew_limit = GQ_SKEW_RST;
    touch = '0;
    hold_release = 0;
    touch_cav = -1;
    touch_sample0 = -1;
    touch_on_close = 0;
    touch_offset = 0;
    touch_due = -1;
    touch_due_cav = 0;
    zeroed_windows = 0;
    cr_in_vld = 0;
    cr_in_i = '0;
    cr_in_q = '0;
    fm_raw = '0;
    fm_in_vld = 0;
    fm_off = '0;
    fm_scl = '0;
    fm_shf = '0;
    fm_vld_pipe = '0;
    random_config();
    idle(5);
    rst_n = 1;
    idle(2);

    // arithmetic against the model
    run_arith_cases();

    // back-to-back cavities, windows closing two cycles apart, sequence wrap
    cav_en = '1;
    idle(2);
    seq = 16'hFFD5;
    for (int n = 0; n < 40; n++) period(seq + n, 0);
    seq += 40;
    drain(200);
    $display("back to back: %0d triggers, %0d windows checked", triggers, windows_checked);

    // cavities spread over the sample period
    for (int n = 0; n < 32; n++) period(seq + n, 14);
    seq += 32;
    drain(200);
    $display("spread: %0d triggers, %0d windows checked", triggers, windows_checked);

    // gap on cavity 2, order on cavity 3, then resynchronization
    while ((seq & 7) != 3) begin
      period(seq, 6);
      seq++;
    end
    for (int c = 0; c < N_CAV; c++) begin
      if (c == 2) send_sample(c, seq + 1, 6);
      else if (c == 3) send_sample(c, seq - 1, 6);
      else send_sample(c, seq, 6);
    end
    seq++;
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    drain(200);
    if (gap_faults != 1 || order_faults != 1)
      $fatal(1, "gap %0d order %0d faults, expected one each", gap_faults, order_faults);

    // framing faults and a cavity index out of range
    send_beat({seq[15:0], 8'd1, 8'h00, 32'h1234_5678}, 1'b1);
    send_beat({seq[15:0], 8'd1, 8'h00, 32'h1234_5678}, 1'b0);
    send_beat(64'h0, 1'b0);
    send_beat(64'h0, 1'b0);
    send_beat(64'h0, 1'b1);
    send_beat({seq[15:0], 8'(N_CAV), 8'h00, 32'h1234_5678}, 1'b0);
    send_beat(64'h0, 1'b1);
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    drain(200);
    if (frame_faults != 3) $fatal(1, "%0d framing faults, expected 3", frame_faults);

    // disabled cavity dropped, then enabled again
    cav_en[6] = 1'b0;
    for (int n = 0; n < 16; n++) period(seq + n, 6);
    seq += 16;
    cav_en[6] = 1'b1;
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    drain(200);
    if (drops != 16) $fatal(1, "%0d dropped samples, expected 16", drops);

    // stale inside a window: cavity 4 pauses past STALE_LIMIT
    do begin
      period(seq, 6);
      seq++;
    end while ((seq & 7) != 2);
    stale_limit = 16'd200;
    for (int n = 0; n < 4; n++) period(seq + n, 6, 4);
    seq += 4;
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    stale_limit = GQ_STALE_RST;
    drain(200);
    if (stale_faults != 1) $fatal(1, "%0d stale faults, expected 1", stale_faults);

    // skew timeout: cavity 5 misses a closing sample
    while ((seq & 7) != 7) begin
      period(seq, 6);
      seq++;
    end
    period(seq, 6, 5);
    seq++;
    idle(250);
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    drain(300);
    if (stale_faults != 2) $fatal(1, "%0d stale faults, expected 2", stale_faults);

    // a calibration write mid-window invalidates that cavity's window
    while ((seq & 7) != 4) begin
      period(seq, 6);
      seq++;
    end
    touch[1] = 1'b1;
    idle(1);
    touch[1] = 1'b0;
    for (int n = 0; n < 20; n++) period(seq + n, 6);
    seq += 20;
    drain(200);

    // Pd on the backstop threshold, which must not hit, then one above it
    saved_pd = bs_pd;
    saved_d = bs_d;
    saved_pr = bs_pr;
    bs_pd = {N_CAV{32'h7FFF_FFFF}};
    bs_d = {N_CAV{32'h7FFF_FFFF}};
    bs_pr = {N_CAV{32'hFFFF_FFFF}};
    for (int n = 0; n < 4; n++) begin
      hits_before = hits_seen;
      threshold_period(seq, 2, n % 2);
      seq++;
      drain(200);
      if (hits_seen - hits_before != n % 2)
        $fatal(
            1,
            "%0d backstop hits with Pd %s BS_PD",
            hits_seen - hits_before,
            n % 2 ? "one above" : "equal to"
        );
    end
    bs_pd = saved_pd;
    bs_d  = saved_d;
    bs_pr = saved_pr;
    for (int n = 0; n < 8; n++) period(seq + n, 6);
    seq += 8;
    drain(200);

    // full beat rate: TREADY stays high while the buffers are freed in time
    tready_low = 0;
    for (int n = 0; n < 48; n++) period(seq + n, 0);
    seq += 48;
    if (tready_low != 0) $fatal(1, "TREADY low for %0d cycles at full rate", tready_low);
    drain(200);

    // two windows ahead: with the buffers held TREADY drops at the closing beat 0
    hold_release = 1;
    fork
      begin
        for (int n = 0; n < 24; n++) period(seq + n, 0);
      end
      begin
        wait (tready_low > 0);
        stall_expected = tready_low;
        idle(300);
        hold_release = 0;
      end
    join
    seq += 24;
    drain(300);
    if (stall_expected == 0) $fatal(1, "TREADY never dropped with both buffers held");
    $display("TREADY dropped for %0d cycles with both buffers held", tready_low);

    // full-scale samples in the middle of a window
    while ((seq & 7) != 3) begin
      period(seq, 6);
      seq++;
    end
    corner_period(seq);
    seq++;
    for (int n = 0; n < 12; n++) period(seq + n, 6);
    seq += 12;
    drain(200);

    // a silence longer than the idle and wait timers can count, then resynchronization
    idle(140000);
    for (int n = 0; n < 24; n++) period(seq + n, 6);
    seq += 24;
    drain(200);

    // NORM and CAL writes one cycle before sample 0, at it, and 1, 33 and 34
    // cycles after the closing sample, each on its own window. Sample 0 is
    // accepted when its beat 1 leaves the input slice, two cycles after its
    // beat 0 is sent.
    begin
      automatic int from_close[5] = '{0, 0, 1, 1, 1};
      automatic int offsets[5] = '{1, 2, 1, FEAT_WRITE, FEAT_WRITE + 1};
      int zeroed_before;
      zeroed_before = zeroed_windows;
      while ((seq & 7) != 0) begin
        period(seq, 6);
        seq++;
      end
      for (int k = 0; k < 5; k++) begin
        touch_cav = k % N_CAV;
        touch_sample0 = from_close[k] ? -1 : offsets[k];
        touch_on_close = from_close[k] == 1;
        touch_offset = offsets[k];
        for (int n = 0; n < 8; n++) period(seq + n, 6);
        seq += 8;
      end
      touch_cav = -1;
      touch_sample0 = -1;
      touch_on_close = 0;
      for (int n = 0; n < 8; n++) period(seq + n, 6);
      seq += 8;
      drain(200);
      if (zeroed_windows - zeroed_before != 3)
        $fatal(1, "%0d windows zeroed by the writes, expected 3", zeroed_windows - zeroed_before);
      $display("NORM and CAL writes zeroed %0d windows", zeroed_windows - zeroed_before);
    end

    if (exp_sat.size() != 0) $fatal(1, "%0d saturation reports missing", exp_sat.size());
    if (trig_q.size() != 0) $fatal(1, "%0d triggers not read", trig_q.size());
    $display(
        "samples %0d, triggers %0d, windows %0d, hits %0d, faults gap %0d order %0d stale %0d frame %0d, drops %0d",
        samples_seen, triggers, windows_checked, hits_seen, gap_faults, order_faults, stale_faults,
        frame_faults, drops);
    $display("sample latency %0d edges, backstop hit latency at most %0d edges", smp_lat,
             bs_lat_max);
    $display("features written at most %0d edges after the closing beat", feat_lat_max);
    $display("PASS front");
    $finish;
  end

endmodule
