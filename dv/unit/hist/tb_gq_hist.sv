/* verilator lint_off UNUSEDSIGNAL */  // integer indices are wider than the arrays they select
module tb_gq_hist #(
    parameter int    N_CAV     = 8,
    parameter int    N_CH      = 32,
    parameter int    N_LAYERS  = 6,
    parameter string UPSET     = "",     // flop upset case run alone, see FLOP UPSETS and GUARD UPSETS
    parameter string TEST_NAME = "hist"  // name on the PASS line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CODE_W = ACT_VEC_W + gq_secded_r(ACT_VEC_W);
  localparam int TAG_W = GQ_LAYER_W + CAV_W;
  localparam int K = ACT_VEC_W;
  localparam int FLUSH_EVALS = 12;  // recovery cases at the end of the run
  localparam int N_EVAL = RF_TICKS + (1 << N_LAYERS) + 8 + FLUSH_EVALS;
  localparam int IDLE_CYCLES = 70000;  // past the range of the 16-bit latency counters
  localparam int WATCHDOG_CYCLES = N_EVAL * 2500 + IDLE_CYCLES + 20000;
  localparam int WS_INIT_CYCLES = 700;
  localparam int PRE_MARGIN = 160;  // boundary to an idle engine
  localparam int SEED = 32'h4157_0001;

  // Evaluations with planted events, counted from 0.
  localparam int E_TOUCH = 3;
  localparam int E_SINGLE_A = 5;
  localparam int E_DOUBLE_HIGH = 6;
  localparam int E_DISABLE = 8;
  localparam int E_ENABLE = 9;
  localparam int E_SCRUB = 10;
  localparam int E_BANK = 2;
  localparam int E_DEADLINE = 11;
  localparam int E_LAST_INVALID = 12;
  localparam int E_TOUCH_AT_END = 13;
  localparam int E_TOUCH_QUEUED = 4;  // touched while it waits behind the evaluation before it
  localparam int TOUCH_CAV = N_CAV > 2 ? 2 : 0;
  localparam int E_IDLE = 14;
  localparam int E_SINGLE_B = (1 << N_LAYERS) + 2;
  localparam int E_DOUBLE_LOW = (1 << N_LAYERS) + 4;
  localparam int E_L0_SINGLE = 7;
  localparam int E_L0_DOUBLE = 15;
  localparam int E_L0_SCRUB = 16;
  localparam int E_L0_SCRUB_DOUBLE = 17;
  localparam int E_RACE = 20;  // first of RACE_EVALS with scrub races
  localparam int RACE_EVALS = 40;
  localparam int E_FLUSH = N_EVAL - FLUSH_EVALS;

  // Window period of layer 0 and the latency at which an evaluation that
  // did not wait takes the features of cavity 0, both from the specification.
  localparam
      int P0_SPEC = (24 + N_LANE - 1) / N_LANE > N_CH / 8 ? (24 + N_LANE - 1) / N_LANE : N_CH / 8;
  localparam int TAKE_LATENCY = 41;
  localparam int START_LATENCY = 39;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */  // checkers sample the reset in disable iff
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // CLOCK AND WATCHDOG
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // HARNESS NETS, NAMED AS IN THE ENGINE
  logic                      trig;
  logic                      trig_slot;
  logic [         N_CAV-1:0] trig_valid;
  logic                      trig_recover;
  logic                      net_feat_rd;
  logic                      net_feat_slot;
  logic [         CAV_W-1:0] net_feat_cav;
  logic [     GQ_FEAT_W-1:0] feat_data;
  logic                      net_feat_release;
  logic                      net_feat_vld;
  logic [         CAV_W-1:0] net_feat_use_cav;
  logic [     GQ_FEAT_W-1:0] net_feat_use;
  logic [         N_CAV-1:0] cfg_cav_en;
  logic [         N_CAV-1:0] cfg_touch;
  logic [    GQ_LIMIT_W-1:0] cfg_deadline;
  logic                      max_lat_clr;
  logic                      bank_change;
  logic                      sq_ld_start;
  logic [    GQ_LAYER_W-1:0] sq_ld_layer;
  logic                      sq_wt_flip;
  logic                      ws_ld_busy;
  logic                      ws_row_vld;
  logic [    GQ_LAYER_W-1:0] ws_row_layer;
  logic [               6:0] ws_row_idx;
  logic                      ws_init_done;
  logic                      hs_init_done;
  logic                      hs_mac_vld;
  logic                      hs_mac_first;
  logic                      hs_mac_last;
  logic [         TAG_W-1:0] hs_mac_tag;
  logic [    LANE_VEC_W-1:0] hs_mac_act;
  logic                      mc_vld;
  logic [         TAG_W-1:0] mc_tag;
  logic                      rq_vld;
  logic [         TAG_W-1:0] rq_tag;
  logic [               1:0] rq_grp;
  logic                      rq_last;
  logic [              63:0] rq_data;
  logic                      hd_vld;
  logic [         CAV_W-1:0] hd_cav;
  logic [    GQ_SCORE_W-1:0] hd_score;
  logic                      sq_win;
  logic [    GQ_LAYER_W-1:0] sq_win_layer;
  logic [         CAV_W-1:0] sq_win_cav;
  logic                      sq_slot;
  logic [         N_CAV-1:0] sq_valid;
  logic                      sq_end;
  logic [         N_CAV-1:0] sq_skip;
  logic                      sq_flush;
  logic                      net_dec_vld;
  logic [         CAV_W-1:0] net_dec_cav;
  logic [    GQ_SCORE_W-1:0] net_dec_score;
  logic                      net_eval_done;
  logic [         N_CAV-1:0] net_eval_valid;
  logic [  GQ_LATENCY_W-1:0] net_eval_latency;
  logic                      net_boundary;
  logic [N_CAV*REFILL_W-1:0] net_refill_cnt;
  logic [         N_CAV-1:0] net_refill_full;
  logic                      net_deadline_miss;
  logic [  GQ_LATENCY_W-1:0] net_max_latency;
  logic                      net_hs_corr;
  logic                      net_hs_uncorr;
  logic                      net_init_done;

  // REFILL RESTARTS
  // Wired as in the engine, with cfg_touch standing for the NORM and CAL
  // writes and no stream faults.
  logic [         N_CAV-1:0] rf_restart;

  assign rf_restart = cfg_touch | ({N_CAV{sq_end}} & sq_skip);

  // DESIGN UNDER TEST
  gq_hist #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_hist (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_win         (sq_win),
      .sq_win_layer   (sq_win_layer),
      .sq_win_cav     (sq_win_cav),
      .sq_slot        (sq_slot),
      .sq_valid       (sq_valid),
      .sq_end         (sq_end),
      .sq_flush       (sq_flush),
      .hs_feat_rd     (net_feat_rd),
      .hs_feat_slot   (net_feat_slot),
      .hs_feat_cav    (net_feat_cav),
      .feat_data      (feat_data),
      .hs_feat_release(net_feat_release),
      .hs_feat_vld    (net_feat_vld),
      .hs_feat_use_cav(net_feat_use_cav),
      .hs_feat_use    (net_feat_use),
      .rq_vld         (rq_vld),
      .rq_tag         (rq_tag),
      .rq_grp         (rq_grp),
      .rq_data        (rq_data),
      .hs_mac_vld     (hs_mac_vld),
      .hs_mac_first   (hs_mac_first),
      .hs_mac_last    (hs_mac_last),
      .hs_mac_tag     (hs_mac_tag),
      .hs_mac_act     (hs_mac_act),
      .cfg_cav_en     (cfg_cav_en),
      .cfg_touch      (rf_restart),
      .bank_change    (bank_change),
      .hs_refill_cnt  (net_refill_cnt),
      .hs_refill_full (net_refill_full),
      .hs_corr        (net_hs_corr),
      .hs_uncorr      (net_hs_uncorr),
      .hs_init_done   (hs_init_done)
  );

  gq_seq #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .trig            (trig),
      .trig_slot       (trig_slot),
      .trig_valid      (trig_valid),
      .flt_cav         (cfg_touch),
      .trig_recover    (trig_recover),
      .hs_init_done    (hs_init_done),
      .ws_init_done    (ws_init_done),
      .sq_init_done    (net_init_done),
      .sq_win          (sq_win),
      .sq_win_layer    (sq_win_layer),
      .sq_win_cav      (sq_win_cav),
      .sq_slot         (sq_slot),
      .sq_valid        (sq_valid),
      .sq_end          (sq_end),
      .sq_skip         (sq_skip),
      .sq_flush        (sq_flush),
      .ws_ld_busy      (ws_ld_busy),
      .sq_ld_start     (sq_ld_start),
      .sq_ld_layer     (sq_ld_layer),
      .sq_wt_flip      (sq_wt_flip),
      .hd_score        (hd_score),
      .cfg_deadline    (cfg_deadline),
      .max_lat_clr     (max_lat_clr),
      .sq_dec_vld      (net_dec_vld),
      .sq_dec_cav      (net_dec_cav),
      .sq_dec_score    (net_dec_score),
      .sq_eval_done    (net_eval_done),
      .sq_eval_valid   (net_eval_valid),
      .sq_eval_latency (net_eval_latency),
      .sq_boundary     (net_boundary),
      .sq_deadline_miss(net_deadline_miss),
      .sq_max_latency  (net_max_latency)
  );

  // The engine checker binds to gq_net, which this harness stands in for.
  gq_seq_chk #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_seq_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .trig         (trig),
      .cfg_deadline (cfg_deadline),
      .max_lat_clr  (max_lat_clr),
      .sq_win       (sq_win),
      .sq_win_layer (sq_win_layer),
      .sq_win_cav   (sq_win_cav),
      .ws_ld_busy   (ws_ld_busy),
      .sq_ld_start  (sq_ld_start),
      .sq_wt_flip   (sq_wt_flip),
      .row_vld      (ws_row_vld),
      .row_layer    (ws_row_layer),
      .row_idx      (ws_row_idx),
      .mac_vld      (hs_mac_vld),
      .mac_first    (hs_mac_first),
      .mac_last     (hs_mac_last),
      .mac_tag      (hs_mac_tag),
      .mc_vld       (mc_vld),
      .mc_tag       (mc_tag),
      .rq_vld       (rq_vld),
      .rq_tag       (rq_tag),
      .rq_last      (rq_last),
      .dec_vld      (net_dec_vld),
      .dec_cav      (net_dec_cav),
      .eval_done    (net_eval_done),
      .eval_latency (net_eval_latency),
      .boundary     (net_boundary),
      .deadline_miss(net_deadline_miss),
      .max_latency  (net_max_latency)
  );

  // REFERENCE HISTORY
  // xref[l][c][u] is x_l[u] of cavity c as the specification defines it.
  // Layer 0 holds the features used, layers 1 and up the values the
  // requantizer model hands back.
  logic [K-1:0] xref[N_LAYERS][N_CAV][N_EVAL];
  logic [GQ_FEAT_W-1:0] feat_of[N_EVAL][N_CAV];
  logic [N_CAV-1:0] mask_of[N_EVAL];
  logic flushed[N_EVAL];
  int flush_from[N_EVAL];  // first cavity read as zero by a flush
  int trig_count;  // triggers issued so far
  localparam int FLUSH_FULL = 5;  // cases 1, 2, 7, 9 and 10
  localparam int FLUSH_PART = 2;  // cases 3 and 4

  function automatic int flush_count();
    int count = 0;
    for (int e = 0; e < N_EVAL; e++) count += int'(flushed[e]);
    return count;
  endfunction
  int eval_index;  // evaluation in progress, -1 before the first
  int upset_cycle;  // cycle of the flop upset, -1 before it

  // Expected corruption of one tap by a planted double-bit error.
  int corrupt_eval;
  int corrupt_layer;
  int corrupt_cav;
  logic [K-1:0] corrupt_mask;

  function automatic logic [K-1:0] tap_value(int layer, int cav, int eval, int tap);
    int u;
    u = eval - tap * (1 << layer);
    if (u < 0) return '0;
    if (layer == 0 && cav >= flush_from[u]) return '0;
    return xref[layer][cav][u];
  endfunction

  function automatic logic [SLICE_MAX*LANE_VEC_W-1:0] expected_v(int layer, int cav, int eval);
    logic [SLICE_MAX*LANE_VEC_W-1:0] v;
    logic [K-1:0] tap;
    int cin;
    v   = '0;
    cin = layer == 0 ? GQ_N_FEAT : N_CH;
    for (int k = 0; k < GQ_TAPS; k++) begin
      tap = tap_value(layer, cav, eval, k);
      if (k == 2 && eval == corrupt_eval && layer == corrupt_layer && cav == corrupt_cav)
        tap = tap ^ corrupt_mask;
      for (int i = 0; i < cin * 8; i++) v[k*cin*8+i] = tap[i];
    end
    return v;
  endfunction

  function automatic int used_bits(int layer);
    return GQ_TAPS * (layer == 0 ? GQ_N_FEAT : N_CH) * 8;
  endfunction

  // RING GEOMETRY
  // A ring over GQ_HS_PORT_WORDS words is split by cavity into two ports.
  function automatic int ring_port(int layer, int cav, int eval);
    int depth;
    if (layer == 0) return ((eval % 2) + 2) % 2;
    depth = 2 << layer;
    if (N_CAV * depth > GQ_HS_PORT_WORDS) return cav >= GQ_HS_PORT_WORDS / depth ? 1 : 0;
    return 0;
  endfunction

  // The layer-0 ring keeps one memory per slot, addressed by cavity.
  function automatic int ring_addr(int layer, int cav, int eval);
    int depth;
    int local_cav;
    if (layer == 0) return cav;
    depth     = 2 << layer;
    local_cav = ring_port(layer, cav, eval) == 1 ? cav - GQ_HS_PORT_WORDS / depth : cav;
    return local_cav * depth + ((eval % depth) + depth) % depth;
  endfunction

  // RING ACCESS
  // Bit flips and peeks reach the RAM models through these generated
  // handlers, which answer requests for their own layer and port.
  event              flip_req;
  event              peek_req;
  int                req_layer;
  int                req_port;
  int                req_addr;
  int                req_bit;
  logic [CODE_W-1:0] peek_word;
  logic [CODE_W-1:0] peek_word0;  // layer 0

  for (genvar l = 1; l < N_LAYERS; l++) begin : g_access
    for (genvar p = 0; p < 2; p++) begin : g_port
      if (p == 0 || N_CAV * (2 << l) > GQ_HS_PORT_WORDS) begin : g_on
        always @(flip_req) begin
          if (req_layer == l && req_port == p)
            u_hist.g_layer[l].g_ring.g_port[p].g_mem.u_ring.u_ram.tb_flip(req_addr, req_bit);
        end
        always @(peek_req) begin
          if (req_layer == l && req_port == p)
            peek_word = u_hist.g_layer[l].g_ring.g_port[p].g_mem.u_ring.u_ram.g_array.mem[req_addr];
        end
      end
    end
  end

  always @(flip_req) begin
    if (req_layer == 0 && req_port == 0)
      u_hist.g_layer[0].g_ring0.u_ring.g_slot[0].u_ram.tb_flip(req_addr, req_bit);
    if (req_layer == 0 && req_port == 1)
      u_hist.g_layer[0].g_ring0.u_ring.g_slot[1].u_ram.tb_flip(req_addr, req_bit);
  end
  always @(peek_req) begin
    if (req_layer == 0 && req_port == 0)
      peek_word0 = CODE_W'(u_hist.g_layer[0].g_ring0.u_ring.g_slot[0].u_ram.g_array.mem[req_addr]);
    if (req_layer == 0 && req_port == 1)
      peek_word0 = CODE_W'(u_hist.g_layer[0].g_ring0.u_ring.g_slot[1].u_ram.g_array.mem[req_addr]);
  end

  // Write-backs cancelled by a ring write, seen in the layer 1 ring.
  int wb_cancels;
  wire ring1_cancel = u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.u_scrub.sc_wb_q &&
      u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.op_wr &&
      u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.op_addr ==
      u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.u_scrub.sc_wb_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_cancels <= 0;
    else if (ring1_cancel) wb_cancels <= wb_cancels + 1;
  end

  // The same for the two slots of the layer-0 ring.
  int l0_cancels;
  wire [1:0] ring0_cancel;

  for (genvar s = 0; s < 2; s++) begin : g_l0_cancel
    assign ring0_cancel[s] = u_hist.g_layer[0].g_ring0.u_ring.g_slot[s].u_scrub.sc_wb_q &&
        u_hist.g_layer[0].g_ring0.u_ring.g_slot[s].wr && u_hist.g_layer[0].g_ring0.u_ring.op_wr_cav
        == u_hist.g_layer[0].g_ring0.u_ring.g_slot[s].u_scrub.sc_wb_addr_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l0_cancels <= 0;
    else l0_cancels <= l0_cancels + $countones(ring0_cancel);
  end

  // Scrub corrections and flags of the layer-0 ring, for the attribution of
  // planted errors to this ring.
  wire [1:0] ring0_corr = u_hist.g_layer[0].g_ring0.u_ring.hs_corr;
  wire [1:0] ring0_uncorr = u_hist.g_layer[0].g_ring0.u_ring.hs_uncorr;

  task automatic flip_bit(int layer, int cav, int eval, int bitpos);
    req_layer = layer;
    req_port  = ring_port(layer, cav, eval);
    req_addr  = ring_addr(layer, cav, eval);
    req_bit   = bitpos;
    ->flip_req;
    #1;
  endtask

  task automatic peek(int layer, int cav, int eval, output logic [CODE_W-1:0] word);
    req_layer = layer;
    req_port  = ring_port(layer, cav, eval);
    req_addr  = ring_addr(layer, cav, eval);
    ->peek_req;
    #1;
    word = layer == 0 ? peek_word0 : peek_word;
  endtask

  // FEATURE UNIT MODEL
  // A slot holds stale features until GQ_FE_LATENCY cycles after the
  // reference, so an early read is caught by the pass checks.
  logic [GQ_FEAT_W-1:0] feat_table[2][N_CAV];

  always @(posedge clk) begin
    if (net_feat_rd) feat_data <= feat_table[net_feat_slot][net_feat_cav];
    else feat_data <= {$urandom, $urandom};
  end

  // WEIGHT STORE MODEL
  int                    ws_count;
  int                    ld_left;
  int                    ld_idx;
  logic [GQ_LAYER_W-1:0] ld_layer_q;
  logic [           1:0] row_pipe_vld;
  logic [GQ_LAYER_W-1:0] row_pipe_layer[2];
  logic [           6:0] row_pipe_idx  [2];

  function automatic int block_rows(logic [GQ_LAYER_W-1:0] layer);
    if (layer == 0) return LROWS_L0;
    if (int'(layer) >= N_LAYERS) return 1;
    return LROWS_LN;
  endfunction

  assign ws_init_done = ws_count >= WS_INIT_CYCLES;
  assign ws_ld_busy   = ld_left > 0;
  assign ws_row_vld   = row_pipe_vld[1];
  assign ws_row_layer = row_pipe_layer[1];
  assign ws_row_idx   = row_pipe_idx[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_count     <= 0;
      ld_left      <= 0;
      ld_idx       <= 0;
      ld_layer_q   <= '0;
      row_pipe_vld <= '0;
    end else begin
      if (!ws_init_done) ws_count <= ws_count + 1;
      row_pipe_vld      <= {row_pipe_vld[0], ld_left > 0};
      row_pipe_layer[0] <= ld_layer_q;
      row_pipe_idx[0]   <= 7'(ld_idx);
      row_pipe_layer[1] <= row_pipe_layer[0];
      row_pipe_idx[1]   <= row_pipe_idx[0];
      if (sq_ld_start) begin
        ld_left    <= block_rows(sq_ld_layer);
        ld_idx     <= 0;
        ld_layer_q <= sq_ld_layer;
      end else if (ld_left > 0) begin
        ld_left <= ld_left - 1;
        ld_idx  <= ld_idx + 1;
      end
    end
  end

  // MAC ARRAY MODEL
  // Collects every pass and compares it with the reference concatenation.
  logic [SLICE_MAX*LANE_VEC_W-1:0] pass_v;
  int pass_slice;
  int pass_count;
  int expect_layer;
  int expect_cav;
  logic [GQ_MC_LATENCY-1:0] mc_pipe_vld;
  logic [TAG_W-1:0] mc_pipe_tag[GQ_MC_LATENCY];

  assign mc_vld = mc_pipe_vld[GQ_MC_LATENCY-1];
  assign mc_tag = mc_pipe_tag[GQ_MC_LATENCY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_slice   <= 0;
      pass_count   <= 0;
      expect_layer <= 0;
      expect_cav   <= 0;
      mc_pipe_vld  <= '0;
    end else begin
      automatic logic [SLICE_MAX*LANE_VEC_W-1:0] v = pass_v;
      automatic int layer = int'(hs_mac_tag[TAG_W-1:CAV_W]);
      automatic int cav = int'(hs_mac_tag[CAV_W-1:0]);

      mc_pipe_vld    <= {mc_pipe_vld[GQ_MC_LATENCY-2:0], hs_mac_vld && hs_mac_last};
      mc_pipe_tag[0] <= hs_mac_tag;
      for (int i = 1; i < GQ_MC_LATENCY; i++) mc_pipe_tag[i] <= mc_pipe_tag[i-1];

      if (hs_mac_vld) begin
        v[(hs_mac_first?0 : pass_slice)*LANE_VEC_W+:LANE_VEC_W] = hs_mac_act;
        pass_v     <= v;
        pass_slice <= hs_mac_first ? 1 : pass_slice + 1;
        if (hs_mac_last) begin
          automatic logic [SLICE_MAX*LANE_VEC_W-1:0] want = expected_v(layer, cav, eval_index);
          automatic int bits = used_bits(layer);
          if (layer != expect_layer || cav != expect_cav)
            $fatal(
                1,
                "pass of layer %0d cavity %0d, expected layer %0d cavity %0d",
                layer,
                cav,
                expect_layer,
                expect_cav
            );
          for (int i = 0; i < bits; i++) begin
            if (v[i] !== want[i]) begin
              if (upset_cycle >= 0)
                $display("%0d cycles after the upset, nothing flagged", cycle - upset_cycle);
              $fatal(1, "evaluation %0d layer %0d cavity %0d: input bit %0d is %b, expected %b",
                     eval_index, layer, cav, i, v[i], want[i]);
            end
          end
          pass_count <= pass_count + 1;
          if (cav == N_CAV - 1) begin
            expect_cav   <= 0;
            expect_layer <= layer == N_LAYERS - 1 ? 0 : layer + 1;
          end else begin
            expect_cav <= cav + 1;
          end
        end
      end
    end
  end

  // REQUANTIZER MODEL
  // Hands back the reference activations of the next layer, one group of
  // eight channels a cycle, GQ_RQ_LATENCY cycles after the accumulator.
  logic [GQ_RQ_LATENCY-1:0] rq_start_vld;
  logic [TAG_W-1:0] rq_start_tag[GQ_RQ_LATENCY];
  int rq_left;
  int rq_group;
  logic [TAG_W-1:0] rq_cur_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_start_vld <= '0;
      rq_left      <= 0;
      rq_group     <= 0;
      rq_vld       <= 1'b0;
      rq_last      <= 1'b0;
      rq_grp       <= '0;
      rq_tag       <= '0;
    end else begin
      automatic logic [TAG_W-1:0] tag = rq_cur_tag;
      automatic int group = rq_group;
      automatic logic go = 1'b0;
      rq_start_vld    <= {rq_start_vld[GQ_RQ_LATENCY-2:0], mc_vld};
      rq_start_tag[0] <= mc_tag;
      for (int i = 1; i < GQ_RQ_LATENCY; i++) rq_start_tag[i] <= rq_start_tag[i-1];

      if (rq_start_vld[GQ_RQ_LATENCY-2]) begin
        if (rq_left > 0) $fatal(1, "accumulators faster than the requantizer takes them");
        tag   = rq_start_tag[GQ_RQ_LATENCY-2];
        group = 0;
        go    = 1'b1;
      end else if (rq_left > 0) begin
        go = 1'b1;
      end

      rq_vld <= go;
      if (go) begin
        automatic int layer = int'(tag[TAG_W-1:CAV_W]);
        automatic int cav = int'(tag[CAV_W-1:0]);
        rq_tag <= tag;
        rq_grp <= 2'(group);
        rq_last <= group == RQ_GROUPS - 1;
        rq_data <= layer < N_LAYERS - 1 ?
            xref[layer+1][cav][eval_index][group*64+:64] : {$urandom, $urandom};
        rq_cur_tag <= tag;
        rq_group <= group + 1;
        rq_left <= RQ_GROUPS - 1 - group;
      end else begin
        rq_last <= 1'b0;
      end
    end
  end

  // HEAD MODEL
  logic [GQ_HD_LATENCY-1:0] hd_pipe_vld;
  logic [CAV_W-1:0] hd_pipe_cav[GQ_HD_LATENCY];

  assign hd_vld   = hd_pipe_vld[GQ_HD_LATENCY-1];
  assign hd_cav   = hd_pipe_cav[GQ_HD_LATENCY-1];
  assign hd_score = 8'(hd_cav) ^ 8'h5A;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_pipe_vld <= '0;
    end else begin
      hd_pipe_vld <= {
        hd_pipe_vld[GQ_HD_LATENCY-2:0],
        rq_vld && rq_last && int'(rq_tag[TAG_W-1:CAV_W]) == N_LAYERS - 1
      };
      hd_pipe_cav[0] <= rq_tag[CAV_W-1:0];
      for (int i = 1; i < GQ_HD_LATENCY; i++) hd_pipe_cav[i] <= hd_pipe_cav[i-1];
    end
  end

  // EVALUATION TRACKING
  // A new evaluation draws fresh activations for every layer above 0.
  int releases;
  int feat_uses;
  int corr_events;
  int uncorr_events;
  int decisions;
  int misses;
  int evals_done;
  int boundaries;
  int lat_min;
  int lat_max;
  int eval_ref[N_EVAL];
  int last_lat[N_CAV];  // latest figure of a non-held evaluation
  logic eval_held[N_EVAL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_index    <= -1;
      releases      <= 0;
      feat_uses     <= 0;
      corr_events   <= 0;
      uncorr_events <= 0;
      decisions     <= 0;
      misses        <= 0;
      evals_done    <= 0;
      boundaries    <= 0;
      lat_min       <= 1 << 30;
      lat_max       <= 0;
    end else begin
      if (sq_win && sq_win_layer == 0 && sq_win_cav == 0) begin
        automatic int e = eval_index + 1;
        if (e >= N_EVAL) $fatal(1, "more evaluations than triggers");
        for (int l = 1; l < N_LAYERS; l++)
        for (int c = 0; c < N_CAV; c++)
        for (int w = 0; w < K / 32; w++) xref[l][c][e][w*32+:32] <= $urandom;
        for (int c = 0; c < N_CAV; c++) xref[0][c][e] <= K'(mask_of[e][c] ? feat_of[e][c] : '0);
        eval_held[e] <= cycle - eval_ref[e] > GQ_FE_LATENCY;
        eval_index   <= e;
      end

      if (net_feat_vld) begin
        if (net_feat_use !== tap_value(0, int'(net_feat_use_cav), eval_index, 0) [GQ_FEAT_W-1:0])
          $fatal(1, "features used for cavity %0d differ from the window", net_feat_use_cav);
        feat_uses <= feat_uses + 1;
      end
      if (net_feat_release) begin
        if (flushed[eval_index])
          $fatal(1, "flushed evaluation %0d released its buffer", eval_index);
        if (feat_uses + int'(net_feat_vld) != (eval_index + 1) * N_CAV)
          $fatal(1, "slot released before every feature was read");
        releases <= releases + 1;
      end

      if (net_hs_corr) corr_events <= corr_events + 1;
      if (net_hs_uncorr) uncorr_events <= uncorr_events + 1;
      if (net_deadline_miss) misses <= misses + 1;
      if (net_boundary) boundaries <= boundaries + 1;

      if (net_dec_vld) begin
        automatic int latency = cycle - eval_ref[eval_index];
        if (net_dec_score !== hd_score) $fatal(1, "decision score does not come from the head");
        decisions <= decisions + 1;
        if (!eval_held[eval_index]) begin
          last_lat[net_dec_cav] <= latency;
          if (latency < lat_min) lat_min <= latency;
          if (latency > lat_max) lat_max <= latency;
        end
      end

      if (net_eval_done) begin
        if (net_eval_valid !== mask_of[eval_index])
          $fatal(1, "evaluation %0d reports the wrong valid mask", eval_index);
        evals_done <= evals_done + 1;
      end
    end
  end

  // REFILL MODEL
  // Counts follow the refill rules. A cavity with a planted double-bit error
  // is left out of the comparison until the evaluation that reads the word
  // has ended, because the scrubber may find the word first. The trigger
  // pulse comes in the cycle after the trigger reference cycle, so an
  // evaluation whose pulse came in or before the cycle of a touch was
  // triggered before it and must not count when it ends after it.
  int refill_model[N_CAV];
  logic [N_CAV-1:0] refill_skip;
  logic [N_CAV-1:0] en_q;
  int saturated;
  int eval_trig[N_EVAL];  // cycle of the trigger pulse
  int touch_at[N_CAV];  // latest touch
  int broken_valid;  // valid windows left at 0 by a touch before their end
  int broken_queued;  // the same, for the evaluation queued at the touch
  int broken_running;  // and for the one before it
  bit running_at_touch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N_CAV; c++) refill_model[c] <= 0;
      for (int c = 0; c < N_CAV; c++) touch_at[c] <= -1;
      en_q           <= '0;
      saturated      <= 0;
      broken_valid   <= 0;
      broken_queued  <= 0;
      broken_running <= 0;
    end else begin
      en_q <= cfg_cav_en;
      for (int c = 0; c < N_CAV; c++) begin
        automatic int count = refill_model[c];
        automatic int seen = int'(net_refill_cnt[c*REFILL_W+:REFILL_W]);
        automatic bit broken = 0;
        if (!refill_skip[c]) begin
          if (seen != count) $fatal(1, "refill of cavity %0d is %0d, expected %0d", c, seen, count);
          if (net_refill_full[c] !== (count == RF_TICKS))
            $fatal(1, "refill full flag of cavity %0d wrong", c);
        end
        if (net_eval_done) begin
          broken = touch_at[c] >= eval_trig[eval_index];
          count  = mask_of[eval_index][c] && !broken ? (count == RF_TICKS ? count : count + 1) : 0;
          if (broken && mask_of[eval_index][c] && !cfg_touch[c]) begin
            broken_valid <= broken_valid + 1;
            if (eval_index == E_TOUCH_QUEUED) broken_queued <= broken_queued + 1;
            if (eval_index == E_TOUCH_QUEUED - 1) broken_running <= broken_running + 1;
          end
        end
        if (cfg_touch[c]) touch_at[c] <= cycle;
        if (cfg_touch[c] || (cfg_cav_en[c] && !en_q[c]) || bank_change) count = 0;
        if (net_eval_done && refill_skip[c]) count = mask_of[eval_index][c] ? 1 : 0;
        if (count == RF_TICKS && refill_model[c] != RF_TICKS) saturated <= saturated + 1;
        refill_model[c] <= count;
      end
    end
  end

  // STIMULUS
  task automatic trigger(int e, bit with_recover = 1'b0);
    logic [N_CAV-1:0] mask;
    bit valid;
    @(negedge clk);
    eval_ref[e] = cycle;
    for (int c = 0; c < N_CAV; c++) begin
      feat_of[e][c] = {$urandom, $urandom};
      valid         = ($urandom % 100) < 85;
      mask[c]       = c == N_CAV - 1 ? e != E_LAST_INVALID : valid;
      if (c == TOUCH_CAV && (e == E_TOUCH_QUEUED - 1 || e == E_TOUCH_QUEUED)) mask[c] = 1'b1;
    end
    mask_of[e] = mask;
    fork
      begin
        automatic int slot = e % 2;
        automatic int eval = e;
        repeat (GQ_FE_LATENCY) @(negedge clk);
        for (int c = 0; c < N_CAV; c++) feat_table[slot][c] = feat_of[eval][c];
      end
    join_none
    repeat (GQ_TRIG_DELAY) @(negedge clk);
    eval_trig[e] = cycle;
    trig         = 1'b1;
    trig_slot    = 1'(e % 2);
    trig_valid   = mask;
    trig_count   = trig_count + 1;
    if (with_recover) recover(N_CAV);
    @(negedge clk);
    trig         = 1'b0;
    trig_recover = 1'b0;
  endtask

  // RECOVERY
  // Raises the recovery pulse in the coming cycle and flushes the reference:
  // every triggered evaluation that has not started loses all its features
  // and valid marks, and the running one those of cavity first_cav and up.
  task automatic recover(int first_cav);
    trig_recover = 1'b1;
    if (eval_index >= 0 && first_cav < N_CAV) begin
      flush_from[eval_index] = first_cav;
      for (int c = first_cav; c < N_CAV; c++) mask_of[eval_index][c] = 1'b0;
      flushed[eval_index] = 1'b1;
    end
    for (int e = eval_index + 1; e < trig_count; e++) begin
      mask_of[e] = '0;
      flushed[e] = 1'b1;
    end
  endtask

  task automatic pulse_recover(int first_cav);
    recover(first_cav);
    @(negedge clk);
    trig_recover = 1'b0;
  endtask

  // The negedge inside the cycle in which the evaluation takes the features
  // of a cavity, checked against the specified latency when it did not wait.
  task automatic wait_take(int e, int cav);
    wait_l0_window(cav);
    @(negedge clk);
    if (cycle - eval_ref[e] != TAKE_LATENCY + cav * P0_SPEC)
      $fatal(
          1,
          "evaluation %0d took cavity %0d at latency %0d, expected %0d",
          e,
          cav,
          cycle - eval_ref[e],
          TAKE_LATENCY + cav * P0_SPEC
      );
  endtask

  // Recovery cases, each evaluation triggered with the engine idle unless
  // noted. The pulse comes:
  //   0  with no evaluation in the engine,
  //   1  in the cycle of the trigger pulse,
  //   2  in the cycle in which the evaluation starts,
  //   3  as the evaluation takes the features of the middle cavity,
  //   4  as it takes those of the last cavity,
  //   5  in the cycle after that, which flushes nothing,
  //   6  while evaluation 7 waits behind it,
  //   8  while evaluations 9 and 10 wait behind it,
  //   11 not at all, so the engine must run normally after the flushes.
  task automatic flush_cases();
    int e;
    for (int i = 0; i < FLUSH_EVALS; i++) begin
      e = E_FLUSH + i;
      if (i == 7 || i == 9) begin
        // past the reads of the running evaluation, and too young to start
        @(posedge clk iff (sq_win && sq_win_layer == 0 && sq_win_cav == 0));
        repeat (40) @(negedge clk);
        trigger(e);
        repeat (10) @(negedge clk);
        if (i == 7) pulse_recover(N_CAV);
      end else if (i == 10) begin
        trigger(e);
        repeat (10) @(negedge clk);
        pulse_recover(N_CAV);
      end else begin
        wait_boundary(e);
        repeat (PRE_MARGIN) @(negedge clk);
        if (i == 0) begin
          pulse_recover(N_CAV);
          repeat (20) @(negedge clk);
        end
        if (i == 2 || i == 3 || i == 4 || i == 5) begin
          fork
            begin
              automatic int eval = e;
              automatic int index = i;
              if (index == 2) begin
                do @(negedge clk); while (!u_seq.sq_start);
                if (cycle - eval_ref[eval] != START_LATENCY)
                  $fatal(1, "evaluation %0d started at latency %0d", eval, cycle - eval_ref[eval]);
                pulse_recover(N_CAV);
              end else if (index == 3) begin
                wait_take(eval, N_CAV / 2);
                pulse_recover(N_CAV / 2);
              end else begin
                wait_take(eval, N_CAV - 1);
                if (index == 4) begin
                  pulse_recover(N_CAV - 1);
                end else begin
                  @(negedge clk);
                  pulse_recover(N_CAV);
                end
              end
            end
          join_none
        end
        trigger(e, i == 1);
      end
    end
  endtask

  task automatic pulse_touch(int cav);
    @(negedge clk);
    cfg_touch[cav] = 1'b1;
    @(negedge clk);
    cfg_touch[cav] = 1'b0;
  endtask

  // The boundary after evaluation e - 1 is the (e + 1)th, counting the one
  // after the init pass.
  task automatic wait_boundary(int e);
    wait (boundaries > e);
    @(negedge clk);
  endtask

  int l0_lead;

  // The negedge inside the layer-0 window of a cavity, before its read.
  task automatic wait_l0_window(int cav);
    do @(negedge clk); while (!(sq_win && sq_win_layer == 0 && int'(sq_win_cav) == cav));
  endtask

  // Events planted between evaluation e - 1 and evaluation e.
  task automatic plant(int e);
    logic [CODE_W-1:0] word_before;
    logic [CODE_W-1:0] word_after;
    int layer;
    int cav;

    if (e == E_BANK) begin
      @(negedge clk);
      bank_change = 1'b1;
      @(negedge clk);
      bank_change = 1'b0;
    end
    if (e == E_TOUCH) pulse_touch(N_CAV > 1 ? 1 : 0);
    if (e == E_DISABLE) begin
      @(negedge clk);
      cfg_cav_en[0] = 1'b0;
    end
    if (e == E_ENABLE) begin
      @(negedge clk);
      cfg_cav_en[0] = 1'b1;
    end

    // Single-bit errors in the x[t-d] word of every layer.
    if (e == E_SINGLE_A || e == E_SINGLE_B) begin
      for (int l = 1; l < N_LAYERS; l++) flip_bit(l, l % N_CAV, e - (1 << l), (7 * l + e) % K);
      fork
        begin
          automatic int before_count = corr_events;
          @(posedge clk iff net_eval_done);
          if (corr_events == before_count) $fatal(1, "single-bit errors raised no correction");
        end
      join_none
    end

    // Double-bit error in the x[t-2d] word of the deepest ring.
    if (e == E_DOUBLE_HIGH || e == E_DOUBLE_LOW) begin
      layer             = N_LAYERS - 1;
      cav               = e == E_DOUBLE_HIGH ? N_CAV - 1 : 0;
      corrupt_eval      = e;
      corrupt_layer     = layer;
      corrupt_cav       = cav;
      corrupt_mask      = '0;
      corrupt_mask[3]   = 1'b1;
      corrupt_mask[K-5] = 1'b1;
      refill_skip[cav]  = 1'b1;
      flip_bit(layer, cav, e - (2 << layer), 3);
      flip_bit(layer, cav, e - (2 << layer), K - 5);
      fork
        begin
          automatic int before_count = uncorr_events;
          automatic int skip_cav = cav;
          @(posedge clk iff net_eval_done);
          @(negedge clk);
          refill_skip[skip_cav] = 1'b0;
          if (uncorr_events == before_count) $fatal(1, "double-bit error raised no flag");
        end
      join_none
    end

    // Single-bit errors in both layer-0 words of one cavity, planted in the
    // cycle of its window so that the schedule read finds them before the
    // scrubber does. The pass checks prove the taps corrected, and the
    // correction must be counted.
    if (e == E_L0_SINGLE) begin
      fork
        begin
          automatic int eval = e;
          automatic int l0_cav = N_CAV - 1;
          automatic int before_count;
          wait_l0_window(l0_cav);
          flip_bit(0, l0_cav, eval - 1, 11);
          flip_bit(0, l0_cav, eval - 2, 70);
          before_count = corr_events;
          @(negedge clk);
          if (ring0_corr !== 2'b11)
            $fatal(1, "layer-0 read of two single-bit errors gave corrections %b", ring0_corr);
          repeat (2) @(negedge clk);
          if (corr_events != before_count + 1)
            $fatal(
                1,
                "layer-0 corrections counted %0d times, expected once",
                corr_events - before_count
            );
        end
      join_none
    end

    // Double-bit error in the layer-0 x[t-2] word of one cavity, planted in
    // the cycle of its window. The word is used as read and flagged, and the
    // cavity's refill restarts.
    if (e == E_L0_DOUBLE) begin
      cav              = N_CAV - 1;
      corrupt_eval     = e;
      corrupt_layer    = 0;
      corrupt_cav      = cav;
      corrupt_mask     = '0;
      corrupt_mask[5]  = 1'b1;
      corrupt_mask[58] = 1'b1;
      refill_skip[cav] = 1'b1;
      fork
        begin
          automatic int eval = e;
          automatic int l0_cav = cav;
          automatic int before_count;
          wait_l0_window(l0_cav);
          flip_bit(0, l0_cav, eval - 2, 5);
          flip_bit(0, l0_cav, eval - 2, 58);
          before_count = uncorr_events;
          @(negedge clk);
          if (ring0_uncorr[eval%2] !== 1'b1) $fatal(1, "layer-0 double-bit error not flagged");
          repeat (2) @(negedge clk);
          if (uncorr_events != before_count + 1)
            $fatal(1, "layer-0 double-bit error counted %0d times", uncorr_events - before_count);
          @(posedge clk iff net_eval_done);
          @(negedge clk);
          refill_skip[l0_cav] = 1'b0;
        end
      join_none
    end

    // Single-bit error in an idle layer-0 word, which the scrubber must
    // count and write back before the next evaluation.
    if (e == E_L0_SCRUB) begin
      cav = N_CAV / 2;
      peek(0, cav, e - 1, word_before);
      fork
        begin
          automatic logic [CODE_W-1:0] original = word_before;
          automatic logic [CODE_W-1:0] word;
          automatic int l0_cav = cav;
          automatic int eval = e;
          automatic int before_count = corr_events;
          automatic int waited = 0;
          flip_bit(0, l0_cav, eval - 1, 40);
          peek(0, l0_cav, eval - 1, word);
          if (word == original) $fatal(1, "bit flip did not reach the layer-0 memory");
          do begin
            @(negedge clk);
            waited++;
            peek(0, l0_cav, eval - 1, word);
          end while (word != original && waited < PRE_MARGIN - 10);
          if (word != original) $fatal(1, "scrubber did not repair the layer-0 word");
          if (corr_events <= before_count) $fatal(1, "layer-0 scrub correction not counted");
          $display("scrub repaired layer 0 cavity %0d within %0d cycles", l0_cav, waited);
        end
      join_none
    end

    // Double-bit error in an idle layer-0 word. The scrubber flags it and
    // restarts the owner's refill before the evaluation, which then uses the
    // word as read.
    if (e == E_L0_SCRUB_DOUBLE) begin
      cav              = 0;
      corrupt_eval     = e;
      corrupt_layer    = 0;
      corrupt_cav      = cav;
      corrupt_mask     = '0;
      corrupt_mask[17] = 1'b1;
      corrupt_mask[33] = 1'b1;
      refill_skip[cav] = 1'b1;
      fork
        begin
          automatic int l0_cav = cav;
          automatic int before_count = uncorr_events;
          flip_bit(0, l0_cav, e - 2, 17);
          flip_bit(0, l0_cav, e - 2, 33);
          repeat (PRE_MARGIN - 10) @(negedge clk);
          if (uncorr_events <= before_count) $fatal(1, "scrubber did not flag the layer-0 word");
          if (net_refill_cnt[l0_cav*REFILL_W+:REFILL_W] != '0)
            $fatal(1, "layer-0 double-bit error left the refill of cavity %0d running", l0_cav);
          @(posedge clk iff net_eval_done);
          @(negedge clk);
          refill_skip[l0_cav] = 1'b0;
        end
      join_none
    end

    // Double-bit error in word 1 of a layer-0 memory of the one-cavity
    // build, which holds no cavity's data. The scrubber flags it and no
    // refill count restarts, which the refill model checks. The word is
    // repaired once flagged.
    if (N_CAV == 1 && e == E_L0_SCRUB_DOUBLE + 1) begin
      fork
        begin
          automatic int before_count = uncorr_events;
          req_layer = 0;
          req_port  = 0;
          req_addr  = 1;
          req_bit   = 9;
          ->flip_req;
          #1;
          req_bit = 40;
          ->flip_req;
          #1;
          repeat (PRE_MARGIN - 10) @(negedge clk);
          if (uncorr_events <= before_count)
            $fatal(1, "scrubber did not flag the unused layer-0 word");
          req_bit = 9;
          ->flip_req;
          #1;
          req_bit = 40;
          ->flip_req;
          #1;
        end
      join_none
    end

    // Cycles from a plant to the layer-0 window of cavity 0, measured once
    // with the engine idle, for the timed layer-0 races below.
    if (e == E_RACE - 1) begin
      fork
        begin
          automatic int start = cycle;
          wait_l0_window(0);
          l0_lead = cycle - start;
        end
      join_none
    end

    // Single-bit error in the layer-0 word that the window of cavity 0 reads
    // and then overwrites, planted one to three cycles before the window, so
    // that a scrub correction of it meets the ring write.
    if (e >= E_RACE && e < E_RACE + RACE_EVALS && l0_lead > 3) begin
      fork
        begin
          automatic int eval = e;
          repeat (l0_lead - 1 - eval % 3) @(negedge clk);
          flip_bit(0, 0, eval - 2, (eval * 7) % 72);
        end
      join_none
    end

    // Single-bit errors in the layer 1 words this evaluation overwrites,
    // planted at varying points just before layer 1 starts, so that scrub
    // corrections meet ring writes of the same word.
    if (e >= E_RACE && e < E_RACE + RACE_EVALS) begin
      fork
        begin
          automatic int eval = e;
          @(posedge clk iff (sq_win && sq_win_layer == 0 && sq_win_cav == 0));
          repeat (eval % 24) @(negedge clk);
          for (int c = 0; c < N_CAV; c++) flip_bit(1, c, eval, (eval * 5 + c) % K);
          for (int c = 0; c < N_CAV; c++) flip_bit(0, c, eval, (eval * 3 + c) % 72);
        end
      join_none
    end

    // Scrubber write-back of a word that no window touches for a while.
    if (e == E_SCRUB) begin
      layer = N_LAYERS - 1;
      cav   = N_CAV / 2;
      peek(layer, cav, e + (1 << layer) / 2, word_before);
      flip_bit(layer, cav, e + (1 << layer) / 2, K / 2);
      peek(layer, cav, e + (1 << layer) / 2, word_after);
      if (word_after == word_before) $fatal(1, "bit flip did not reach the ring memory");
      fork
        begin
          automatic logic [CODE_W-1:0] word;
          automatic int waited = 0;
          do begin
            repeat (20) @(negedge clk);
            waited += 20;
            peek(layer, cav, e + (1 << layer) / 2, word);
          end while (word != word_before && waited < 3000);
          if (word != word_before) $fatal(1, "scrubber did not repair the word within 3000 cycles");
          $display("scrub repaired layer %0d cavity %0d within %0d cycles", layer, cav, waited);
        end
      join_none
    end
  endtask

  // FLOP UPSETS
  // Each case runs clean evaluations, upsets one flop of a ring memory by a
  // deposit at the boundary before evaluation E_UPSET, and runs on until the
  // ring has been read. The pass checks must then see the reference history,
  // or an uncorrectable error must have been flagged, which ends the run.
  localparam int E_UPSET = 8;
  localparam int UPSET_EVALS = E_UPSET + 4;

  always @(posedge clk) begin
    if (upset_cycle >= 0 && net_hs_uncorr) begin
      if (guard_on) $fatal(1, "uncorrectable error after a guard upset");
      $display("uncorrectable error flagged %0d cycles after the upset", cycle - upset_cycle);
      $display("PASS %s", TEST_NAME);
      $finish;
    end
  end

  // The word that evaluation E_UPSET - 1 overwrites in the layer 1 ring is
  // corrected by the scrubber first, so the write-back buffer keeps its old
  // value.
  task automatic upset_prepare();
    logic [CODE_W-1:0] original;
    logic [CODE_W-1:0] word;
    int eval = E_UPSET - 1 - 4;
    int waited = 0;
    int before_count = corr_events;
    peek(1, 0, eval, original);
    flip_bit(1, 0, eval, K / 3);
    do begin
      @(negedge clk);
      waited++;
      peek(1, 0, eval, word);
    end while (word != original && waited < PRE_MARGIN);
    if (word != original || corr_events == before_count)
      $fatal(1, "scrubber did not correct the layer 1 word");
  endtask

  // The bound checkers compare every write-back with the ring data, so
  // assertions are off from a flip of the write-back flag and the pass checks
  // give the verdict.
  task automatic upset_flip();
    @(negedge clk);
    case (UPSET)
      "init":  u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.u_init.u_copy_a.tb_upset(0);
      "init0": u_hist.g_layer[0].g_ring0.u_ring.u_init.u_copy_a.tb_upset(0);
      "wb": begin
        $assertoff;
        u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring.u_scrub.sc_wb_q = 1'b1;
      end
      default: $fatal(1, "no upset case %s", UPSET);
    endcase
    upset_cycle = cycle;
    upset_report();
  endtask

  // What the ring holds once the pass or the write-back is over
  task automatic upset_report();
    logic [CODE_W-1:0] word;
    int layer = UPSET == "init0" ? 0 : 1;
    int slots = layer == 0 ? 2 : 4;
    int low_cycles = 0;
    int zero_words = 0;
    repeat (40) begin
      #1;
      low_cycles += int'(!hs_init_done);
      @(negedge clk);
    end
    if (UPSET != "wb") begin
      for (int c = 0; c < N_CAV; c++) begin
        for (int e = E_UPSET - slots; e < E_UPSET; e++) begin
          peek(layer, c, e, word);
          zero_words += int'(word == '0);
        end
      end
      $display("init done low for %0d cycles, %0d of %0d layer %0d ring words zero", low_cycles,
               zero_words, N_CAV * slots, layer);
    end else begin
      peek(1, 0, E_UPSET - 1, word);
      if (word[K-1:0] == xref[1][0][E_UPSET-5])
        $display("the word of evaluation %0d holds its data before the write", E_UPSET - 1);
    end
  endtask

  task automatic upset_run();
    for (int e = 0; e < UPSET_EVALS; e++) begin
      wait_boundary(e);
      if (UPSET == "wb" && e == E_UPSET - 1) upset_prepare();
      if (e == E_UPSET) upset_flip();
      repeat (PRE_MARGIN) @(negedge clk);
      trigger(e);
    end
    wait (evals_done == UPSET_EVALS);
    repeat (50) @(negedge clk);
    $display("%0d evaluations after the upset read the reference history", UPSET_EVALS - E_UPSET);
  endtask

  // GUARD UPSETS
  // Each episode plants a single-bit error in one word of a target memory and
  // upsets one flop of a scrubber guard group as the correction of that word
  // passes it. The layer 1 ring behind port 0 stands for the memories with a
  // registered decoder, and the slot-1 memory of layer 0 for the
  // unregistered one. Every write-back in the cycles after the upset and
  // every word of the memory are then compared with the testbench's own
  // shadow of the ring writes.
`define GQ_RING1 u_hist.g_layer[1].g_ring.g_port[0].g_mem.u_ring
`define GQ_SLOT u_hist.g_layer[0].g_ring0.u_ring.g_slot[1]

  typedef enum int {
    WB_ADDR,
    WB_CODE,
    WB_GUARD,
    S1_VALID,
    S1_ADDR,
    S1_GUARD,
    S2_VALID,
    S2_ADDR,
    S2_DIRTY,
    S2_GUARD,
    L0_VALID,
    L0_ADDR,
    L0_GUARD
  } flop_e;

  localparam int SLOT_TARGET = 1;
  localparam int RING1_DEPTH = N_CAV * 4;
  localparam int RING1_ADDR_W = $clog2(RING1_DEPTH);
  localparam int RING0_DEPTH = 1 << CAV_W;
  localparam int OBSERVE_CYCLES = 8;
  localparam int REPAIR_LIMIT = 2000;

  flop_e guard_flops[$];
  bit guard_on;
  logic [K-1:0] ring1_shadow[RING1_DEPTH];
  logic [GQ_FEAT_W-1:0] slot_shadow[RING0_DEPTH];

  function automatic void guard_cases();
    case (UPSET)
      "wb_addr":  guard_flops = '{WB_ADDR, WB_ADDR};
      "wb_code":  guard_flops = '{WB_CODE, WB_CODE};
      "wb_guard": guard_flops = '{WB_GUARD, WB_GUARD};
      "stage":    guard_flops = '{S1_VALID, S1_ADDR, S1_GUARD, S2_VALID, S2_ADDR, S2_DIRTY, S2_GUARD};
      "stage0":   guard_flops = '{L0_VALID, L0_ADDR, L0_GUARD};
      default:    guard_flops = '{};
    endcase
    guard_on = guard_flops.size() != 0;
  endfunction

  // Shadows of the target memories, written from the reference history at
  // every ring write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < RING1_DEPTH; a++) ring1_shadow[a] <= '0;
      for (int a = 0; a < RING0_DEPTH; a++) slot_shadow[a] <= '0;
    end else if (guard_on) begin
      if (`GQ_RING1.op_wr) begin
        automatic int address = int'(`GQ_RING1.op_addr);
        if (address != ring_addr(1, address / 4, eval_index))
          $fatal(1, "layer 1 ring write of evaluation %0d at word %0d", eval_index, address);
        ring1_shadow[address] <= xref[1][address/4][eval_index];
      end
      if (`GQ_SLOT.wr) begin
        automatic int cav = int'(u_hist.g_layer[0].g_ring0.u_ring.op_wr_cav);
        slot_shadow[cav] <= xref[0][cav][eval_index][GQ_FEAT_W-1:0];
      end
    end
  end

  `include "tb_ref_code.svh"

  // TARGET ACCESS
  function automatic bit on_slot(flop_e flop);
    return flop inside {L0_VALID, L0_ADDR, L0_GUARD};
  endfunction

  function automatic int target_depth(flop_e flop);
    return on_slot(flop) ? RING0_DEPTH : RING1_DEPTH;
  endfunction

  function automatic logic [CODE_W-1:0] stored(flop_e flop, int address);
    if (on_slot(flop)) return CODE_W'(`GQ_SLOT.u_ram.g_array.mem[address]);
    return `GQ_RING1.u_ram.g_array.mem[address];
  endfunction

  function automatic logic [CODE_W-1:0] expected(flop_e flop, int address);
    if (on_slot(flop)) return ref_code(K'(slot_shadow[address]), GQ_FEAT_W);
    return ref_code(ring1_shadow[address], K);
  endfunction

  task automatic plant_word(flop_e flop, int address, int bitpos);
    if (on_slot(flop)) `GQ_SLOT.u_ram.tb_flip(address, bitpos);
    else `GQ_RING1.u_ram.tb_flip(address, bitpos);
  endtask

  // The write-back in the coming edge, if any
  function automatic bit wb_now(flop_e flop, output int address, output logic [CODE_W-1:0] code);
    if (on_slot(flop)) begin
      address = int'(`GQ_SLOT.ram_addr);
      code    = CODE_W'(`GQ_SLOT.ram_wdata);
      return `GQ_SLOT.wb_go;
    end
    address = int'(`GQ_RING1.hs_ram_addr);
    code    = `GQ_RING1.hs_ram_wdata;
    return `GQ_RING1.hs_wb_go;
  endfunction

  // DEPOSITS
  task automatic upset_guard(flop_e flop);
    case (flop)
      WB_ADDR:
      `GQ_RING1.u_scrub.sc_wb_addr_q[RING1_ADDR_W-1] = ~`GQ_RING1.u_scrub.sc_wb_addr_q[RING1_ADDR_W-1];
      WB_CODE: `GQ_RING1.u_scrub.sc_wb_code_q[K/2] = ~`GQ_RING1.u_scrub.sc_wb_code_q[K/2];
      WB_GUARD: `GQ_RING1.u_scrub.sc_wb_par_q = ~`GQ_RING1.u_scrub.sc_wb_par_q;
      S1_VALID: `GQ_RING1.u_scrub.sc_rd_s1 = 1'b1;
      S1_ADDR:
      `GQ_RING1.u_scrub.sc_addr_s1[RING1_ADDR_W-1] = ~`GQ_RING1.u_scrub.sc_addr_s1[RING1_ADDR_W-1];
      S1_GUARD: `GQ_RING1.u_scrub.sc_par_s1 = ~`GQ_RING1.u_scrub.sc_par_s1;
      S2_VALID: `GQ_RING1.u_scrub.g_pipe.sc_rd_s2 = 1'b1;
      S2_ADDR:
      `GQ_RING1.u_scrub.g_pipe.sc_addr_s2[RING1_ADDR_W-1] =
          ~`GQ_RING1.u_scrub.g_pipe.sc_addr_s2[RING1_ADDR_W-1];
      S2_DIRTY: `GQ_RING1.u_scrub.g_pipe.sc_dirty_s2 = 1'b1;
      S2_GUARD: `GQ_RING1.u_scrub.g_pipe.sc_par_s2 = ~`GQ_RING1.u_scrub.g_pipe.sc_par_s2;
      L0_VALID: `GQ_SLOT.u_scrub.sc_rd_s1 = 1'b1;
      L0_ADDR:
      `GQ_SLOT.u_scrub.sc_addr_s1[CAV_W-1] = ~`GQ_SLOT.u_scrub.sc_addr_s1[CAV_W-1];
      default: `GQ_SLOT.u_scrub.sc_par_s1 = ~`GQ_SLOT.u_scrub.sc_par_s1;
    endcase
    upset_cycle = cycle;
  endtask

  // The negedge before the edge at which the planted word's corrected scrub
  // read would be taken by the upset stage
  function automatic bit stage_holds(flop_e flop, int address);
    case (flop)
      S1_ADDR, S1_GUARD:
      return `GQ_RING1.u_scrub.sc_rd_s1 && int'(`GQ_RING1.u_scrub.sc_addr_s1) == address;
      S2_ADDR, S2_DIRTY, S2_GUARD:
      return `GQ_RING1.u_scrub.g_pipe.sc_rd_s2 &&
          int'(`GQ_RING1.u_scrub.g_pipe.sc_addr_s2) == address && `GQ_RING1.hs_dec_corr;
      default:
      return `GQ_SLOT.u_scrub.sc_rd_s1 && int'(`GQ_SLOT.u_scrub.sc_addr_s1) == address &&
          `GQ_SLOT.dec_corr;
    endcase
  endfunction

  function automatic int scrub_pointer(flop_e flop);
    if (on_slot(flop)) return int'(`GQ_SLOT.u_scrub.sc_ptr_q);
    return int'(`GQ_RING1.u_scrub.sc_ptr_q);
  endfunction

  // CHECKS
  // Write-backs in the cycles after the upset must carry the shadow of their
  // word as a clean code word, except the one of a flipped buffer bit.
  task automatic watch_writebacks(flop_e flop, int planted, output string seen);
    int address;
    logic [CODE_W-1:0] code;
    int distance;
    seen = "";
    for (int step = 0; step <= OBSERVE_CYCLES; step++) begin
      // the edge that ends the cycle of the upset comes first
      if (step == 0) #1;
      else @(negedge clk);
      if (wb_now(flop, address, code)) begin
        distance = $countones(code ^ expected(flop, address));
        if (distance != 0 && !(flop == WB_CODE && address == planted && distance == 1))
          $fatal(1, "%s: write-back of word %0d is %0d bits from its shadow, planted word %0d",
                 flop.name(), address, distance, planted);
        seen = {seen, $sformatf(" %0d", address)};
      end
    end
    if (seen == "") seen = " none";
  endtask

  // Every word must match its shadow, and only the planted one may still
  // hold one flipped bit.
  function automatic int memory_check(flop_e flop, int planted, string where);
    int distance;
    int pending = 0;
    for (int a = 0; a < target_depth(flop); a++) begin
      distance = $countones(stored(flop, a) ^ expected(flop, a));
      if (distance != 0 && !(a == planted && distance == 1))
        $fatal(1, "%s, %s: word %0d is %0d bits from its shadow, planted word %0d", flop.name(),
               where, a, distance, planted);
      pending += distance;
    end
    return pending;
  endfunction

  task automatic await_repair(flop_e flop, int planted, output int waited);
    waited = 0;
    while (memory_check(flop, planted, "repair") != 0) begin
      @(negedge clk);
      waited++;
      if (waited > REPAIR_LIMIT)
        $fatal(1, "%s: word %0d not repaired within %0d cycles", flop.name(), planted, waited);
    end
  endtask

  // A word written back with a flipped bit must be found and corrected
  // again, and that correction counted.
  task automatic guard_verdict(flop_e flop, string label, int planted, string writebacks,
                               int corr_before);
    int pending;
    int waited;
    int corr_watched = corr_events;
    pending = memory_check(flop, planted, "after the upset");
    await_repair(flop, planted, waited);
    if (flop == WB_CODE && corr_events == corr_watched)
      $fatal(1, "%s: word %0d repaired with no correction counted", flop.name(), planted);
    $display("%s: write-backs after the upset:%s, planted word %0d %s, clean %0d cycles later",
             label, writebacks, planted, pending != 0 ? "held one flipped bit" : "was clean",
             waited);
    $display("%s: %0d corrections counted, %0d of them in the pass that cleaned it, memory matches the shadow",
             label, corr_events - corr_before, corr_events - corr_watched);
  endtask

  // EPISODES
  // Scrub read stages: the word a few reads ahead of the pointer is planted
  // with the ring idle, and the flop is upset as its read reaches the stage.
  task automatic scrub_episode(flop_e flop, int eval);
    int planted = (scrub_pointer(flop) + 6) % target_depth(flop);
    int waited = 0;
    int corr_before = corr_events;
    string writebacks;
    if (!on_slot(flop)) while (planted % 4 == eval % 4) planted = (planted + 1) % RING1_DEPTH;
    plant_word(flop, planted, (7 * int'(flop) + 3) % (on_slot(flop) ? GQ_FEAT_W : K));
    while (!stage_holds(flop, planted)) begin
      @(negedge clk);
      if (++waited > REPAIR_LIMIT) $fatal(1, "%s: read of word %0d never came", flop.name(), planted);
    end
    upset_guard(flop);
    watch_writebacks(flop, planted, writebacks);
    guard_verdict(flop, flop.name(), planted, writebacks, corr_before);
  endtask

  // Held write-back: the scrub read in the third cycle before a window of
  // the layer 1 ring is planted, so the corrected word waits behind the
  // window's two reads and write. The flop is upset while it waits, or in
  // the free cycle in which it would be written.
  task automatic hold_episode(flop_e flop, int eval, bit at_write);
    int start[$];
    int period;
    int planted = -1;
    int corr_before = corr_events;
    string writebacks;
    bit was_read = 1'b0;
    while (start.size() < 2) begin
      @(negedge clk);
      if (`GQ_RING1.op_rd && !was_read) start.push_back(cycle);
      was_read = `GQ_RING1.op_rd;
    end
    period = start[1] - start[0];
    for (int cav = 2; cav < N_CAV && planted < 0; cav++) begin
      while (cycle < start[1] + (cav - 1) * period - 3) @(negedge clk);
      if (`GQ_RING1.hs_sc_go && scrub_pointer(flop) / 4 != cav && scrub_pointer(flop) % 4 != eval % 4) begin
        planted = scrub_pointer(flop);
        plant_word(flop, planted, K / 3);
      end
    end
    if (planted < 0) $fatal(1, "%s: no window left a scrub read to plant", flop.name());
    repeat (4) @(negedge clk);
    if (!(`GQ_RING1.u_scrub.sc_wb_q && int'(`GQ_RING1.u_scrub.sc_wb_addr_q) == planted &&
          `GQ_RING1.op_rd))
      $fatal(1, "%s: the write-back of word %0d does not wait for the port", flop.name(), planted);
    if (at_write) while (`GQ_RING1.op_rd || `GQ_RING1.op_wr) @(negedge clk);
    if (!(`GQ_RING1.u_scrub.sc_wb_q && int'(`GQ_RING1.u_scrub.sc_wb_addr_q) == planted))
      $fatal(1, "%s: the write-back of word %0d was not held to the free cycle", flop.name(),
             planted);
    // The bound checkers take every write-back as a clean code word of the
    // ring data, so they are off while the flipped word is written back.
    if (flop == WB_CODE) $assertoff;
    upset_guard(flop);
    watch_writebacks(flop, planted, writebacks);
    if (flop == WB_CODE) $asserton;
    guard_verdict(flop, {flop.name(), at_write ? " at the write" : " while waiting"}, planted,
                  writebacks, corr_before);
  endtask

  // Raised valid: the first word a window reads is planted in the cycle of
  // its read, with the scrub pointer on neither word of the window, and the
  // stage's valid bit is raised as the corrected read passes it.
  task automatic read_episode(flop_e flop, int eval);
    int planted = -1;
    int corr_before = corr_events;
    string writebacks;
    bit was_read = 1'b0;
    int pointer;
    if (on_slot(flop) && eval % 2 == SLOT_TARGET)
      $fatal(1, "%s: evaluation %0d writes the target slot", flop.name(), eval);
    while (planted < 0) begin
      @(negedge clk);
      pointer = scrub_pointer(flop);
      if (on_slot(flop)) begin
        if (u_hist.g_layer[0].g_ring0.u_ring.op_rd &&
            pointer != int'(u_hist.g_layer[0].g_ring0.u_ring.op_rd_cav))
          planted = int'(u_hist.g_layer[0].g_ring0.u_ring.op_rd_cav);
      end else if (`GQ_RING1.op_rd && !was_read && pointer != int'(`GQ_RING1.op_addr) &&
                   pointer != (int'(`GQ_RING1.op_addr) ^ 2)) begin
        planted = int'(`GQ_RING1.op_addr);
      end
      was_read = `GQ_RING1.op_rd;
    end
    plant_word(flop, planted, on_slot(flop) ? 23 : K / 5);
    repeat (flop == S2_VALID ? 2 : 1) @(negedge clk);
    case (flop)
      S1_VALID: was_read = `GQ_RING1.hs_sched_s1 && !`GQ_RING1.u_scrub.sc_rd_s1;
      S2_VALID:
      was_read = `GQ_RING1.hs_sched_s2 && `GQ_RING1.hs_dec_corr && !`GQ_RING1.u_scrub.g_pipe.sc_rd_s2;
      default: was_read = `GQ_SLOT.sched_s1 && `GQ_SLOT.dec_corr && !`GQ_SLOT.u_scrub.sc_rd_s1;
    endcase
    if (!was_read) $fatal(1, "%s: the read of word %0d is not in the stage", flop.name(), planted);
    upset_guard(flop);
    watch_writebacks(flop, planted, writebacks);
    guard_verdict(flop, flop.name(), planted, writebacks, corr_before);
  endtask

  // One episode per evaluation from E_UPSET on. Scrub read cases run in the
  // gap before it, and the others in its windows.
  bit episode_busy;

  task automatic guard_run();
    int count = guard_flops.size();
    episode_busy = 1'b0;
    for (int e = 0; e < E_UPSET + count + 4; e++) begin
      wait_boundary(e);
      wait (!episode_busy);
      if (e >= E_UPSET && e < E_UPSET + count) begin
        automatic flop_e flop = guard_flops[e-E_UPSET];
        automatic int eval = e;
        if (flop inside {S1_ADDR, S1_GUARD, S2_ADDR, S2_DIRTY, S2_GUARD, L0_ADDR, L0_GUARD}) begin
          scrub_episode(flop, eval);
        end else begin
          episode_busy = 1'b1;
          fork
            begin
              if (flop inside {WB_ADDR, WB_CODE, WB_GUARD}) hold_episode(flop, eval, eval > E_UPSET);
              else read_episode(flop, eval);
              episode_busy = 1'b0;
            end
          join_none
        end
      end
      repeat (PRE_MARGIN) @(negedge clk);
      trigger(e);
    end
    wait (evals_done == E_UPSET + count + 4);
    repeat (50) @(negedge clk);
    if (memory_check(WB_ADDR, -1, "end of run") + memory_check(L0_ADDR, -1, "end of run") != 0)
      $fatal(1, "a word of a target memory still holds a flipped bit");
    $display("%0d evaluations after the first upset read the reference history", count + 4);
  endtask

  initial begin
    rst_n        = 1'b0;
    trig         = 1'b0;
    trig_slot    = 1'b0;
    trig_valid   = '0;
    trig_recover = 1'b0;
    trig_count   = 0;
    for (int e = 0; e < N_EVAL; e++) begin
      flushed[e]    = 1'b0;
      flush_from[e] = N_CAV;
    end
    cfg_cav_en    = '1;
    cfg_touch     = '0;
    cfg_deadline  = GQ_DEADLINE_RST;
    max_lat_clr   = 1'b0;
    bank_change   = 1'b0;
    refill_skip   = '0;
    l0_lead       = 0;
    corrupt_eval  = -1;
    corrupt_layer = 0;
    corrupt_cav   = 0;
    corrupt_mask  = '0;
    upset_cycle   = -1;
    guard_cases();
    for (int s = 0; s < 2; s++)
    for (int c = 0; c < N_CAV; c++) feat_table[s][c] = {$urandom(SEED), $urandom};
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (guard_on) begin
      guard_run();
      $display("PASS %s", TEST_NAME);
      $finish;
    end else if (UPSET != "") begin
      upset_run();
      $display("PASS %s", TEST_NAME);
      $finish;
    end

    // Two triggers during the init pass, both held.
    repeat (20) @(negedge clk);
    trigger(0);
    repeat (200) @(negedge clk);
    trigger(1);

    for (int e = 2; e < E_FLUSH; e++) begin
      if (e % 9 == 4) begin
        // Held trigger, issued while the previous evaluation runs.
        @(posedge clk iff (sq_win && sq_win_layer == 0 && sq_win_cav == 0));
        repeat (100) @(negedge clk);
      end else begin
        wait_boundary(e);
        plant(e);
        repeat (PRE_MARGIN) @(negedge clk);
      end

      // A deadline equal to one cavity's figure, so that cavity is on time
      // and every later one misses.
      if (e == E_DEADLINE) cfg_deadline = 16'(last_lat[N_CAV/2]);
      if (e == E_DEADLINE + 1) cfg_deadline = GQ_DEADLINE_RST;
      // The clear starts in the cycle of a decision, whose figure must be kept.
      if (e == E_DEADLINE + 2) begin
        fork
          begin
            do @(negedge clk); while (!net_dec_vld);
            max_lat_clr = 1'b1;
            repeat (20) @(negedge clk);
            max_lat_clr = 1'b0;
          end
        join_none
      end
      if (e == E_TOUCH_AT_END + 1) begin
        fork
          begin
            @(posedge clk iff (net_dec_vld && net_dec_cav == CAV_W'(N_CAV - 1)));
            @(negedge clk);
            cfg_touch[0] = 1'b1;
            @(negedge clk);
            cfg_touch[0] = 1'b0;
          end
        join_none
      end
      // A stream outage longer than the latency counters can count, after
      // which the figures must again follow the schedule.
      if (e == E_IDLE) repeat (IDLE_CYCLES) @(negedge clk);
      trigger(e);

      // A touch with this evaluation queued, and in the default build the
      // previous one still running
      if (e == E_TOUCH_QUEUED) begin
        if (eval_index != e - 1) $fatal(1, "evaluation %0d started before the touch", e);
        running_at_touch = evals_done == e - 1;
        pulse_touch(TOUCH_CAV);
      end
    end
    flush_cases();

    wait (evals_done == N_EVAL);
    repeat (50) @(negedge clk);

    if (net_init_done !== 1'b1) $fatal(1, "init done never rose");
    if (decisions != N_EVAL * N_CAV)
      $fatal(1, "%0d decisions, expected %0d", decisions, N_EVAL * N_CAV);
    if (releases != N_EVAL - flush_count())
      $fatal(1, "%0d slot releases, expected %0d", releases, N_EVAL - flush_count());
    if (flush_count() != FLUSH_FULL + FLUSH_PART)
      $fatal(
          1, "%0d evaluations flushed, the cases plan %0d", flush_count(), FLUSH_FULL + FLUSH_PART
      );
    if (misses == 0) $fatal(1, "no deadline miss was raised");
    if (wb_cancels == 0) $fatal(1, "no scrub write-back was cancelled by a ring write");
    if (l0_cancels == 0) $fatal(1, "no layer-0 write-back was cancelled by a ring write");
    if (saturated == 0) $fatal(1, "no refill count reached %0d", RF_TICKS);
    if (broken_queued != 1 || broken_running != int'(running_at_touch))
      $fatal(
          1,
          "touch with evaluation %0d queued left %0d and %0d valid windows at 0",
          E_TOUCH_QUEUED,
          broken_running,
          broken_queued
      );
    $display("evaluations %0d, passes %0d, corrections %0d, uncorrectable %0d, misses %0d", N_EVAL,
             pass_count, corr_events, uncorr_events, misses);
    $display("recovery pulses flushed %0d evaluations whole and %0d after their first take",
             FLUSH_FULL, FLUSH_PART);
    $display("write-backs cancelled by ring writes in layer 1: %0d, in layer 0: %0d", wb_cancels,
             l0_cancels);
    $display(
        "decision latency from the reference: %0d to %0d cycles (N_CAV %0d N_CH %0d N_LAYERS %0d)",
        lat_min, lat_max, N_CAV, N_CH, N_LAYERS);
    $display("PASS %s", TEST_NAME);
    $finish;
  end

`undef GQ_RING1
`undef GQ_SLOT

endmodule
/* verilator lint_on UNUSEDSIGNAL */
