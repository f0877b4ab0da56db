// History rings, activation buffers and MAC feed of the network engine.
module gq_hist (
    clk,
    rst_n,
    sq_win,
    sq_win_layer,
    sq_win_cav,
    sq_slot,
    sq_valid,
    sq_end,
    sq_flush,
    hs_feat_rd,
    hs_feat_slot,
    hs_feat_cav,
    feat_data,
    hs_feat_release,
    hs_feat_vld,
    hs_feat_use_cav,
    hs_feat_use,
    rq_vld,
    rq_tag,
    rq_grp,
    rq_data,
    hs_mac_vld,
    hs_mac_first,
    hs_mac_last,
    hs_mac_tag,
    hs_mac_act,
    cfg_cav_en,
    cfg_touch,
    bank_change,
    hs_refill_cnt,
    hs_refill_full,
    hs_corr,
    hs_uncorr,
    hs_init_done
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = GQ_LAYER_W + CAV_W;
  localparam GRP_W = 2;
  localparam K = ACT_VEC_W;
  localparam CODE_W = K + gq_secded_r(K);
  localparam NPORT = 2 * N_LAYERS;  // ring ports, two per layer at most
  localparam SLICE_W = $clog2(SLICE_MAX);
  localparam V_W = SLICE_MAX * LANE_VEC_W;  // one cavity pass
  localparam L0_END = SLICES_L0 - 1;
  localparam LN_END = SLICES_LN - 1;
  localparam LAYER_END = N_LAYERS - 1;
  localparam CAV_END = N_CAV - 1;
  localparam [SLICE_W-1:0] LAST_L0 = L0_END[SLICE_W-1:0];
  localparam [SLICE_W-1:0] LAST_LN = LN_END[SLICE_W-1:0];
  localparam [GQ_LAYER_W-1:0] LAST_LAYER = LAYER_END[GQ_LAYER_W-1:0];
  localparam [CAV_W-1:0] LAST_CAV = CAV_END[CAV_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sq_win;
  input wire [GQ_LAYER_W-1:0] sq_win_layer;
  input wire [CAV_W-1:0] sq_win_cav;
  input wire sq_slot;
  input wire [N_CAV-1:0] sq_valid;
  input wire sq_end;
  input wire sq_flush;
  output wire hs_feat_rd;
  output wire hs_feat_slot;
  output wire [CAV_W-1:0] hs_feat_cav;
  input wire [GQ_FEAT_W-1:0] feat_data;
  output wire hs_feat_release;
  output reg hs_feat_vld;
  output reg [CAV_W-1:0] hs_feat_use_cav;
  output reg [GQ_FEAT_W-1:0] hs_feat_use;
  input wire rq_vld;
  input wire [TAG_W-1:0] rq_tag;
  input wire [GRP_W-1:0] rq_grp;
  input wire [GQ_RQ_LANES*GQ_ACT_W-1:0] rq_data;
  output wire hs_mac_vld;
  output wire hs_mac_first;
  output wire hs_mac_last;
  output wire [TAG_W-1:0] hs_mac_tag;
  output reg [LANE_VEC_W-1:0] hs_mac_act;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [N_CAV-1:0] cfg_touch;
  input wire bank_change;
  output wire [N_CAV*REFILL_W-1:0] hs_refill_cnt;
  output wire [N_CAV-1:0] hs_refill_full;
  output reg hs_corr;
  output reg hs_uncorr;
  output wire hs_init_done;

  // EVALUATION COUNT
  // Voted, because a flipped count would shift the ring slots of every later
  // evaluation, which then sees its history out of order.
  wire [N_LAYERS-1:0] hs_t_q;  // t mod 2^N_LAYERS covers the deepest ring

  gq_tmr_reg #(
      .W  (N_LAYERS),
      .RST({N_LAYERS{1'b0}})
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (sq_end),
      .d    (hs_t_q + 1'b1),
      .q    (hs_t_q)
  );

  // WINDOW EVENTS
  // The delayed events are voted like the schedule, because they pick the
  // ring, cavity and slot of every ring write and the tag of the pass.
  localparam EV_W = 3 + 3 * GQ_LAYER_W + 2 * CAV_W;

  wire                  hs_ev1_q;
  wire                  hs_ev2_q;
  wire                  hs_ev3_q;
  wire [GQ_LAYER_W-1:0] hs_ev1_layer_q;
  wire [GQ_LAYER_W-1:0] hs_ev2_layer_q;
  wire [GQ_LAYER_W-1:0] hs_ev3_layer_q;
  wire [     CAV_W-1:0] hs_ev1_cav_q;
  wire [     CAV_W-1:0] hs_ev2_cav_q;

  gq_tmr_reg #(
      .W  (EV_W),
      .RST({EV_W{1'b0}})
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({
        sq_win,
        hs_ev1_q,
        hs_ev2_q,
        sq_win_layer,
        hs_ev1_layer_q,
        hs_ev2_layer_q,
        sq_win_cav,
        hs_ev1_cav_q
      }),
      .q({
        hs_ev1_q,
        hs_ev2_q,
        hs_ev3_q,
        hs_ev1_layer_q,
        hs_ev2_layer_q,
        hs_ev3_layer_q,
        hs_ev1_cav_q,
        hs_ev2_cav_q
      })
  );

  wire hs_ev0_l0;
  wire hs_ev0_ln;
  wire hs_ev1_l0;
  wire hs_ev1_ln;
  wire hs_ev2_ln;
  wire hs_ev3_ln;

  assign hs_ev0_l0 = sq_win && sq_win_layer == 0;
  assign hs_ev0_ln = sq_win && sq_win_layer != 0;
  assign hs_ev1_l0 = hs_ev1_q && hs_ev1_layer_q == 0;
  assign hs_ev1_ln = hs_ev1_q && hs_ev1_layer_q != 0;
  assign hs_ev2_ln = hs_ev2_q && hs_ev2_layer_q != 0;
  assign hs_ev3_ln = hs_ev3_q && hs_ev3_layer_q != 0;

  // FEATURE READ
  assign hs_feat_rd = hs_ev0_l0;
  assign hs_feat_slot = sq_slot;
  assign hs_feat_cav = sq_win_cav;

  wire [GQ_FEAT_W-1:0] hs_x0;

  assign hs_x0 = sq_valid[hs_ev1_cav_q] && !sq_flush ? feat_data : {GQ_FEAT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_feat_vld     <= 1'b0;
      hs_feat_use_cav <= {CAV_W{1'b0}};
    end else begin
      hs_feat_vld <= hs_ev1_l0;
      if (hs_ev1_l0) hs_feat_use_cav <= hs_ev1_cav_q;
    end
  end

  // BUFFER RELEASE
  // Voted, because a false release frees a waiting window buffer early and a
  // lost one stalls the stream. A flushed evaluation releases nothing, since
  // its buffer may already hold a window that opened after the recovery.
  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_release (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (hs_ev1_l0 && hs_ev1_cav_q == LAST_CAV && !sq_flush),
      .q    (hs_feat_release)
  );

  always @(posedge clk) begin
    if (hs_ev1_l0) hs_feat_use <= hs_x0;
  end

  // LAYER 0 RING
  // Slot t mod 2 holds x[t-2] and the other slot x[t-1]. Both are read at the
  // window, and x[t] replaces x[t-2] in the next cycle.
  wire                   hs_slot0_b;
  wire [2*GQ_FEAT_W-1:0] hs_ring0_data;
  wire [  GQ_FEAT_W-1:0] hs_ring0_a;
  wire [  GQ_FEAT_W-1:0] hs_ring0_b;

  assign hs_slot0_b = hs_t_q[0];
  assign hs_ring0_a = hs_slot0_b ? hs_ring0_data[GQ_FEAT_W-1:0] :
      hs_ring0_data[2*GQ_FEAT_W-1:GQ_FEAT_W];
  assign hs_ring0_b = hs_slot0_b ? hs_ring0_data[2*GQ_FEAT_W-1:GQ_FEAT_W] :
      hs_ring0_data[GQ_FEAT_W-1:0];

  // ACTIVATION BUFFERS
  // Layer l reads buffer l mod 2 and fills the other one. The last layer's
  // outputs go to the head only.
  reg     [    K-1:0] hs_buf_q     [0:2*N_CAV-1];
  wire                hs_rq_take;
  wire                hs_rq_parity;
  wire    [CAV_W-1:0] hs_rq_cav;
  integer             hs_rq_idx;

  assign hs_rq_take   = rq_vld && rq_tag[TAG_W-1:CAV_W] != LAST_LAYER;
  assign hs_rq_parity = ~rq_tag[CAV_W];
  assign hs_rq_cav    = rq_tag[CAV_W-1:0];

  always @* begin
    hs_rq_idx = {{(32 - CAV_W) {1'b0}}, hs_rq_cav};
    if (hs_rq_parity) hs_rq_idx = hs_rq_idx + N_CAV;
  end

  always @(posedge clk) begin
    if (hs_rq_take)
      hs_buf_q[hs_rq_idx][rq_grp*GQ_RQ_LANES*GQ_ACT_W+:GQ_RQ_LANES*GQ_ACT_W] <= rq_data;
  end

  integer hs_rd_idx;

  always @* begin
    hs_rd_idx = {{(32 - CAV_W) {1'b0}}, sq_win_cav};
    if (sq_win_layer[0]) hs_rd_idx = hs_rd_idx + N_CAV;
  end

  // TAPS AND RING WRITE DATA
  reg  [     K-1:0] hs_tap0_q;
  reg  [     K-1:0] hs_tap1_q;
  reg  [     K-1:0] hs_tap2_q;
  reg  [CODE_W-1:0] hs_wcode_q;
  wire [CODE_W-1:0] hs_wcode;
  reg  [     K-1:0] hs_ring_data;

  gq_secded_enc #(
      .K(K)
  ) u_wr_enc (
      .data(hs_tap0_q),
      .code(hs_wcode)
  );

  always @(posedge clk) begin
    if (hs_ev0_ln) hs_tap0_q <= hs_buf_q[hs_rd_idx];
    else if (hs_ev1_l0) hs_tap0_q[GQ_FEAT_W-1:0] <= hs_x0;

    if (hs_ev1_ln) hs_wcode_q <= hs_wcode;

    if (hs_ev2_ln) hs_tap1_q <= hs_ring_data;
    else if (hs_ev1_l0) hs_tap1_q[GQ_FEAT_W-1:0] <= hs_ring0_a;

    if (hs_ev3_ln) hs_tap2_q <= hs_ring_data;
    else if (hs_ev1_l0) hs_tap2_q[GQ_FEAT_W-1:0] <= hs_ring0_b;
  end

  // RING MEMORIES
  wire [      NPORT-1:0] hs_rg_corr;
  wire [      NPORT-1:0] hs_rg_uncorr;
  wire [      NPORT-1:0] hs_rg_init;
  wire [    NPORT*K-1:0] hs_rg_data;
  wire [NPORT*N_CAV-1:0] hs_rg_uncorr_cav;

  genvar layer;
  genvar port;
  generate
    for (layer = 0; layer < N_LAYERS; layer = layer + 1) begin : g_layer
      if (layer == 0) begin : g_ring0
        gq_hist_ring0 #(
            .N_CAV   (N_CAV),
            .N_CH    (N_CH),
            .N_LAYERS(N_LAYERS)
        ) u_ring (
            .clk          (clk),
            .rst_n        (rst_n),
            .op_rd        (hs_ev0_l0),
            .op_rd_cav    (sq_win_cav),
            .op_wr        (hs_ev1_l0),
            .op_wr_cav    (hs_ev1_cav_q),
            .op_wr_slot   (hs_slot0_b),
            .op_data      (hs_x0),
            .hs_rd_data   (hs_ring0_data),
            .hs_corr      (hs_rg_corr[1:0]),
            .hs_uncorr    (hs_rg_uncorr[1:0]),
            .hs_uncorr_cav(hs_rg_uncorr_cav[2*N_CAV-1:0]),
            .hs_init_done (hs_rg_init[0])
        );

        // no shared read data
        assign hs_rg_init[1]       = 1'b1;
        assign hs_rg_data[2*K-1:0] = {(2 * K) {1'b0}};
      end else begin : g_ring
        localparam SLOT_W = layer + 1;
        localparam WORDS = N_CAV << SLOT_W;
        localparam PORTS = WORDS > GQ_HS_PORT_WORDS ? 2 : 1;
        localparam CAV_SPLIT = PORTS == 2 ? GQ_HS_PORT_WORDS >> SLOT_W : N_CAV;
        localparam [GQ_LAYER_W-1:0] LAYER = layer;
        localparam [CAV_W-1:0] SPLIT = CAV_SPLIT[CAV_W-1:0];

        // Slot t mod 2d holds x[t-2d] and slot (t-d) mod 2d holds x[t-d].
        wire [SLOT_W-1:0] slot_b;
        wire [SLOT_W-1:0] slot_a;
        wire              ev0;
        wire              ev1;
        wire              ev2;
        wire [ CAV_W-1:0] op_cav;
        wire [SLOT_W-1:0] op_slot;

        assign slot_b  = hs_t_q[layer:0];
        assign slot_a  = slot_b ^ (1'b1 << layer);
        assign ev0     = sq_win && sq_win_layer == LAYER;
        assign ev1     = hs_ev1_q && hs_ev1_layer_q == LAYER;
        assign ev2     = hs_ev2_q && hs_ev2_layer_q == LAYER;
        assign op_cav  = ev0 ? sq_win_cav : ev1 ? hs_ev1_cav_q : hs_ev2_cav_q;
        assign op_slot = ev0 ? slot_a : slot_b;

        for (port = 0; port < 2; port = port + 1) begin : g_port
          localparam INDEX = 2 * layer + port;

          if (port < PORTS) begin : g_mem
            localparam CAV_LO = port == 0 ? 0 : CAV_SPLIT;
            localparam CAV_N = port == 0 ? CAV_SPLIT : N_CAV - CAV_SPLIT;
            localparam DEPTH = CAV_N << SLOT_W;
            localparam ADDR_W = $clog2(DEPTH);

            wire                    sel;
            wire [       CAV_W-1:0] cav_local;
            /* verilator lint_off UNUSEDSIGNAL */  // upper cavity bits are zero for a full ring
            wire [CAV_W+SLOT_W-1:0] addr_full;
            /* verilator lint_on UNUSEDSIGNAL */

            if (PORTS == 1) begin : g_whole
              assign sel       = 1'b1;
              assign cav_local = op_cav;
            end else if (port == 0) begin : g_low
              assign sel       = op_cav < SPLIT;
              assign cav_local = op_cav;
            end else begin : g_high
              assign sel       = op_cav >= SPLIT;
              assign cav_local = op_cav - SPLIT;
            end

            assign addr_full = {cav_local, op_slot};

            gq_hist_ring #(
                .N_CAV   (N_CAV),
                .N_CH    (N_CH),
                .N_LAYERS(N_LAYERS),
                .DEPTH   (DEPTH),
                .SLOT_W  (SLOT_W),
                .CAV_BASE(CAV_LO)
            ) u_ring (
                .clk          (clk),
                .rst_n        (rst_n),
                .op_rd        ((ev0 || ev1) && sel),
                .op_wr        (ev2 && sel),
                .op_addr      (addr_full[ADDR_W-1:0]),
                .op_code      (hs_wcode_q),
                .hs_rd_data   (hs_rg_data[INDEX*K+:K]),
                .hs_corr      (hs_rg_corr[INDEX]),
                .hs_uncorr    (hs_rg_uncorr[INDEX]),
                .hs_uncorr_cav(hs_rg_uncorr_cav[INDEX*N_CAV+:N_CAV]),
                .hs_init_done (hs_rg_init[INDEX])
            );
          end else begin : g_none
            assign hs_rg_corr[INDEX]                    = 1'b0;
            assign hs_rg_uncorr[INDEX]                  = 1'b0;
            assign hs_rg_init[INDEX]                    = 1'b1;
            assign hs_rg_data[INDEX*K+:K]               = {K{1'b0}};
            assign hs_rg_uncorr_cav[INDEX*N_CAV+:N_CAV] = {N_CAV{1'b0}};
          end
        end
      end
    end
  endgenerate

  // Only the ring that was read drives its data, so the ports are ORed.
  reg     [N_CAV-1:0] hs_uncorr_cav;
  integer             hs_port;

  always @* begin
    hs_ring_data  = {K{1'b0}};
    hs_uncorr_cav = {N_CAV{1'b0}};
    for (hs_port = 0; hs_port < NPORT; hs_port = hs_port + 1) begin
      hs_ring_data  = hs_ring_data | hs_rg_data[hs_port*K+:K];
      hs_uncorr_cav = hs_uncorr_cav | hs_rg_uncorr_cav[hs_port*N_CAV+:N_CAV];
    end
  end

  assign hs_init_done = &hs_rg_init;

  // ERROR EVENTS
  reg [N_CAV-1:0] hs_uncorr_cav_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_corr         <= 1'b0;
      hs_uncorr       <= 1'b0;
      hs_uncorr_cav_q <= {N_CAV{1'b0}};
    end else begin
      hs_corr         <= |hs_rg_corr;
      hs_uncorr       <= |hs_rg_uncorr;
      hs_uncorr_cav_q <= hs_uncorr_cav;
    end
  end

  // MAC FEED
  // The pass control is voted, because a lost or extra slice strobe would turn
  // the weight rotation against every later pass of the layer.
  localparam FD_W = 5 + SLICE_W + 2 * TAG_W;

  wire               hs_fd_busy_q;
  wire               hs_fd_l0_q;
  wire [SLICE_W-1:0] hs_fd_slice_q;
  wire [  TAG_W-1:0] hs_fd_tag_q;
  wire               hs_fd_go;
  wire               hs_fd_l0;
  wire [SLICE_W-1:0] hs_fd_slice;
  wire [  TAG_W-1:0] hs_fd_tag;
  wire               hs_fd_last;
  wire [  TAG_W-1:0] hs_mac_tag_d;
  wire [    V_W-1:0] hs_v_l0;
  wire [    V_W-1:0] hs_v_ln;
  wire [    V_W-1:0] hs_v;

  assign hs_fd_go = hs_ev2_q || hs_fd_busy_q;
  assign hs_fd_l0 = hs_ev2_q ? hs_ev2_layer_q == 0 : hs_fd_l0_q;
  assign hs_fd_slice = hs_ev2_q ? {SLICE_W{1'b0}} : hs_fd_slice_q;
  assign hs_fd_tag = hs_ev2_q ? {hs_ev2_layer_q, hs_ev2_cav_q} : hs_fd_tag_q;
  assign hs_fd_last = hs_fd_slice == (hs_fd_l0 ? LAST_L0 : LAST_LN);
  assign hs_mac_tag_d = hs_fd_go ? hs_fd_tag : hs_mac_tag;

  assign hs_v_l0 = {
    {(V_W - GQ_TAPS * GQ_FEAT_W) {1'b0}},
    hs_tap2_q[GQ_FEAT_W-1:0],
    hs_tap1_q[GQ_FEAT_W-1:0],
    hs_tap0_q[GQ_FEAT_W-1:0]
  };
  assign hs_v_ln = {hs_tap2_q, hs_tap1_q, hs_tap0_q};
  assign hs_v = hs_fd_l0 ? hs_v_l0 : hs_v_ln;

  gq_tmr_reg #(
      .W  (FD_W),
      .RST({FD_W{1'b0}})
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({
        hs_fd_go && !hs_fd_last,
        hs_fd_l0,
        hs_fd_slice + 1'b1,
        hs_fd_tag,
        hs_fd_go,
        hs_ev2_q,
        hs_fd_go && hs_fd_last,
        hs_mac_tag_d
      }),
      .q({
        hs_fd_busy_q,
        hs_fd_l0_q,
        hs_fd_slice_q,
        hs_fd_tag_q,
        hs_mac_vld,
        hs_mac_first,
        hs_mac_last,
        hs_mac_tag
      })
  );

  always @(posedge clk) begin
    if (hs_fd_go) hs_mac_act <= hs_v[hs_fd_slice*LANE_VEC_W+:LANE_VEC_W];
  end

  // REFILL COUNTS
  gq_refill #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_refill (
      .clk        (clk),
      .rst_n      (rst_n),
      .eval_end   (sq_end),
      .eval_valid (sq_valid),
      .cfg_cav_en (cfg_cav_en),
      .cfg_touch  (cfg_touch),
      .bank_change(bank_change),
      .uncorr_cav (hs_uncorr_cav_q),
      .rf_cnt     (hs_refill_cnt),
      .rf_full    (hs_refill_full)
  );

endmodule
