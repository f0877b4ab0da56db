// Feature front end from LLRF samples to INT8 feature words.
module gq_feature (
    clk,
    rst_n,
    smp_vld,
    smp_cav,
    smp_seq,
    smp_data,
    smp_disc,
    smp_inwin,
    smp_first,
    smp_last,
    cfg_norm_off,
    cfg_norm_scl,
    cfg_norm_shf,
    cfg_cal_kf,
    cfg_cal_kr,
    cfg_cal_ku,
    cfg_phi_ref,
    cfg_touch,
    rd_en,
    rd_slot,
    rd_cav,
    fe_rd_feat,
    fe_smp_vld,
    fe_smp_cav,
    fe_smp_pd,
    fe_smp_d,
    fe_smp_pr,
    fe_sat_vld,
    fe_sat_cav,
    fe_sat_cnt
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam NF = N_CAV * GQ_N_FEAT;
  localparam LANES = GQ_N_FEAT / 2;  // each window takes two passes
  localparam LANE_W = $clog2(LANES);
  localparam MAP_LAT = 6;
  localparam SAT_W = 4;
  localparam SLOTS = 2;
  localparam ENTRIES = SLOTS * N_CAV;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam NF_W = $clog2(NF);

  input wire clk;
  input wire rst_n;
  input wire smp_vld;
  input wire [CAV_W-1:0] smp_cav;
  /* verilator lint_off UNUSEDSIGNAL */  // only bit 3 picks the buffer slot
  input wire [GQ_SEQ_W-1:0] smp_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [GQ_SMP_W-1:0] smp_data;
  input wire smp_disc;
  input wire smp_inwin;
  input wire smp_first;
  input wire smp_last;
  input wire [NF*GQ_RAW_W-1:0] cfg_norm_off;
  input wire [NF*GQ_SCL_W-1:0] cfg_norm_scl;
  input wire [NF*GQ_FSHIFT_W-1:0] cfg_norm_shf;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_kf;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_kr;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_ku;
  input wire [N_CAV*GQ_ANGLE_W-1:0] cfg_phi_ref;
  input wire [N_CAV-1:0] cfg_touch;  // NORM or CAL write completing
  input wire rd_en;
  input wire rd_slot;
  input wire [CAV_W-1:0] rd_cav;
  output reg [GQ_FEAT_W-1:0] fe_rd_feat;
  output wire fe_smp_vld;
  output wire [CAV_W-1:0] fe_smp_cav;
  output wire [GQ_PWR_W-1:0] fe_smp_pd;
  output wire [GQ_D_W-1:0] fe_smp_d;
  output wire [GQ_PWR_W-1:0] fe_smp_pr;
  output reg fe_sat_vld;
  output reg [CAV_W-1:0] fe_sat_cav;
  output reg [SAT_W-1:0] fe_sat_cnt;

  genvar j;

  // PER-SAMPLE VALUES
  wire sc_vld;
  wire [CAV_W-1:0] sc_cav;
  wire sc_inwin;
  wire sc_first;
  wire sc_last;
  wire sc_slot;
  wire [GQ_AMP_W-1:0] sc_a;
  wire [GQ_ANGLE_W-1:0] sc_phi;
  wire [GQ_PWR_W-1:0] sc_pf;
  wire [GQ_PWR_W-1:0] sc_pr;
  wire [GQ_PWR_W-1:0] sc_pd;
  wire [GQ_D_W-1:0] sc_d;

  gq_sample_calc #(
      .N_CAV(N_CAV)
  ) u_sample_calc (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_vld    (smp_vld),
      .smp_cav    (smp_cav),
      .smp_data   (smp_data),
      .smp_disc   (smp_disc),
      .smp_inwin  (smp_inwin),
      .smp_first  (smp_first),
      .smp_last   (smp_last),
      .smp_slot   (smp_seq[GQ_WIN_LOG2]),
      .cfg_cal_kf (cfg_cal_kf),
      .cfg_cal_kr (cfg_cal_kr),
      .cfg_cal_ku (cfg_cal_ku),
      .cfg_phi_ref(cfg_phi_ref),
      .sc_vld     (sc_vld),
      .sc_cav     (sc_cav),
      .sc_inwin   (sc_inwin),
      .sc_first   (sc_first),
      .sc_last    (sc_last),
      .sc_slot    (sc_slot),
      .sc_a       (sc_a),
      .sc_phi     (sc_phi),
      .sc_pf      (sc_pf),
      .sc_pr      (sc_pr),
      .sc_pd      (sc_pd),
      .sc_d       (sc_d)
  );

  // BACKSTOP FEED
  assign fe_smp_vld = sc_vld;
  assign fe_smp_cav = sc_cav;
  assign fe_smp_pd  = sc_pd;
  assign fe_smp_d   = sc_d;
  assign fe_smp_pr  = sc_pr;

  // DECIMATION
  wire dc_vld;
  wire [CAV_W-1:0] dc_cav;
  wire dc_slot;
  wire [GQ_N_FEAT*GQ_RAW_W-1:0] dc_raw;

  gq_decimate #(
      .N_CAV(N_CAV)
  ) u_decimate (
      .clk     (clk),
      .rst_n   (rst_n),
      .sc_vld  (sc_vld),
      .sc_cav  (sc_cav),
      .sc_inwin(sc_inwin),
      .sc_first(sc_first),
      .sc_last (sc_last),
      .sc_slot (sc_slot),
      .sc_a    (sc_a),
      .sc_phi  (sc_phi),
      .sc_pf   (sc_pf),
      .sc_pr   (sc_pr),
      .sc_pd   (sc_pd),
      .sc_d    (sc_d),
      .dc_vld  (dc_vld),
      .dc_cav  (dc_cav),
      .dc_slot (dc_slot),
      .dc_raw  (dc_raw)
  );

  // MAPPER PASSES
  // Four lanes take features 0 to 3 and then 4 to 7. They keep up because
  // closing samples are at least two cycles apart.
  reg  fe_second_m0;
  wire pass;

  assign pass = fe_second_m0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_second_m0 <= 1'b0;
    else fe_second_m0 <= dc_vld;
  end

  // NORMALIZATION VIEWS
  wire [GQ_RAW_W-1:0] off_view[0:NF-1];
  wire [GQ_SCL_W-1:0] scl_view[0:NF-1];
  wire [GQ_FSHIFT_W-1:0] shf_view[0:NF-1];

  generate
    for (j = 0; j < NF; j = j + 1) begin : g_norm
      assign off_view[j] = cfg_norm_off[j*GQ_RAW_W+:GQ_RAW_W];
      assign scl_view[j] = cfg_norm_scl[j*GQ_SCL_W+:GQ_SCL_W];
      assign shf_view[j] = cfg_norm_shf[j*GQ_FSHIFT_W+:GQ_FSHIFT_W];
    end
  endgenerate

  // MAPPER LANES
  wire [LANES*GQ_ACT_W-1:0] lane_q;
  wire [LANES-1:0] lane_sat;

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = j;
      /* verilator lint_off UNUSEDSIGNAL */  // the cavity bit is dropped in a one-cavity build
      wire [CAV_W+LANE_W:0] index_full;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NF_W-1:0] index;
      wire [GQ_RAW_W-1:0] raw;

      assign index_full = {dc_cav, pass, LANE};
      assign index = index_full[NF_W-1:0];
      assign raw = pass ? dc_raw[(j+LANES)*GQ_RAW_W+:GQ_RAW_W] : dc_raw[j*GQ_RAW_W+:GQ_RAW_W];

      gq_featmap u_map (
          .clk      (clk),
          .fm_raw_m0(raw),
          .fm_off_m0(off_view[index]),
          .fm_scl_m0(scl_view[index]),
          .fm_shf_m0(shf_view[index]),
          .fm_q_m6  (lane_q[j*GQ_ACT_W+:GQ_ACT_W]),
          .fm_sat_m6(lane_sat[j])
      );
    end
  endgenerate

  // MAPPER TAGS
  reg [MAP_LAT+1:1] fe_go_q;
  reg [CAV_W-1:0] fe_cav_q[1:MAP_LAT+1];
  reg fe_slot_q[1:MAP_LAT+1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_go_q <= {(MAP_LAT + 1) {1'b0}};
    else fe_go_q <= {fe_go_q[MAP_LAT:1], dc_vld};
  end

  always @(posedge clk) begin
    fe_cav_q[1]  <= dc_cav;
    fe_slot_q[1] <= dc_slot;
    for (stage = 2; stage <= MAP_LAT + 1; stage = stage + 1) begin
      fe_cav_q[stage]  <= fe_cav_q[stage-1];
      fe_slot_q[stage] <= fe_slot_q[stage-1];
    end
  end

  // WRITES DURING A WINDOW
  // A NORM or CAL write from a window's sample 0 to its buffer write would mix
  // old and new values, so that window is written as zeros and reports no
  // saturation. The flag of a slot is safe until the write, because the next
  // closing sample of that slot waits for the buffer to be released.
  reg [N_CAV-1:0] fe_touch_q;  // write completed in the previous cycle
  reg [N_CAV-1:0] fe_open_dirty_q;  // write since sample 0 of the window in progress
  reg [N_CAV-1:0] fe_dirty_q[0:SLOTS-1];  // write since sample 0 of the window being mapped
  integer dirty_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_touch_q      <= {N_CAV{1'b0}};
      fe_open_dirty_q <= {N_CAV{1'b0}};
      for (dirty_slot = 0; dirty_slot < SLOTS; dirty_slot = dirty_slot + 1) begin
        fe_dirty_q[dirty_slot] <= {N_CAV{1'b0}};
      end
    end else begin
      fe_touch_q      <= cfg_touch;
      fe_open_dirty_q <= fe_open_dirty_q | cfg_touch;
      if (smp_vld && smp_first)
        fe_open_dirty_q[smp_cav] <= cfg_touch[smp_cav] || fe_touch_q[smp_cav];
      for (dirty_slot = 0; dirty_slot < SLOTS; dirty_slot = dirty_slot + 1) begin
        fe_dirty_q[dirty_slot] <= fe_dirty_q[dirty_slot] | cfg_touch;
      end
      if (smp_vld && smp_last)
        fe_dirty_q[smp_seq[GQ_WIN_LOG2]][smp_cav] <= fe_open_dirty_q[smp_cav] || cfg_touch[smp_cav];
    end
  end

  // ASSEMBLY
  reg [LANES*GQ_ACT_W-1:0] fe_low_q;
  reg [LANES-1:0] fe_low_sat_q;
  wire write;
  wire write_dirty;
  wire [ENTRY_W-1:0] write_entry;
  wire [SAT_W-1:0] sat_total;

  assign write = fe_go_q[MAP_LAT+1];
  assign write_dirty = fe_dirty_q[fe_slot_q[MAP_LAT+1]][fe_cav_q[MAP_LAT+1]] ||
      cfg_touch[fe_cav_q[MAP_LAT+1]];
  assign write_entry = fe_slot_q[MAP_LAT+1] ?
      N_CAV[ENTRY_W-1:0] + {{(ENTRY_W - CAV_W) {1'b0}}, fe_cav_q[MAP_LAT+1]} :
      {{(ENTRY_W - CAV_W) {1'b0}}, fe_cav_q[MAP_LAT+1]};

  function [SAT_W-1:0] count_ones(input [GQ_N_FEAT-1:0] flags);
    integer bit_index;
    begin
      count_ones = {SAT_W{1'b0}};
      for (bit_index = 0; bit_index < GQ_N_FEAT; bit_index = bit_index + 1)
      count_ones = count_ones + {{(SAT_W - 1) {1'b0}}, flags[bit_index]};
    end
  endfunction

  assign sat_total = count_ones({lane_sat, fe_low_sat_q});

  always @(posedge clk) begin
    if (fe_go_q[MAP_LAT]) begin
      fe_low_q     <= lane_q;
      fe_low_sat_q <= lane_sat;
    end
  end

  // WINDOW BUFFER
  // The two slots per cavity sit in flops with their own read port, so a
  // window write never waits for the network reading the other slot.
  reg [GQ_FEAT_W-1:0] fe_buf_q[0:ENTRIES-1];
  wire [ENTRY_W-1:0] read_entry;

  assign read_entry = rd_slot ? N_CAV[ENTRY_W-1:0] +
      {{(ENTRY_W - CAV_W) {1'b0}}, rd_cav} : {{(ENTRY_W - CAV_W) {1'b0}}, rd_cav};

  always @(posedge clk) begin
    if (write) fe_buf_q[write_entry] <= write_dirty ? {GQ_FEAT_W{1'b0}} : {lane_q, fe_low_q};
    if (rd_en) fe_rd_feat <= fe_buf_q[read_entry];
  end

  // SATURATION REPORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sat_vld <= 1'b0;
      fe_sat_cav <= {CAV_W{1'b0}};
      fe_sat_cnt <= {SAT_W{1'b0}};
    end else begin
      fe_sat_vld <= write;
      if (write) begin
        fe_sat_cav <= fe_cav_q[MAP_LAT+1];
        fe_sat_cnt <= write_dirty ? {SAT_W{1'b0}} : sat_total;
      end
    end
  end

endmodule
