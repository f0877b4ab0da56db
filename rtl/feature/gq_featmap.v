// One feature mapper lane from raw feature to INT8.
module gq_featmap (
    clk,
    fm_raw_m0,
    fm_off_m0,
    fm_scl_m0,
    fm_shf_m0,
    fm_q_m6,
    fm_sat_m6
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DIFF_W = GQ_RAW_W + 1;
  localparam HALF_W = GQ_SCL_W;
  localparam PART_W = DIFF_W;  // 17 x 16 and 17 x 16 signed products
  localparam PROD_W = DIFF_W + GQ_SCL_W;
  localparam EXT_W = 1 << GQ_FSHIFT_W;  // holds the product, one guard bit and every shift
  localparam GROUP_W = 8;
  localparam GROUPS = EXT_W / GROUP_W;
  localparam FINE_W = 3;
  localparam Q_W = GQ_ACT_W + 1;  // results from -256 to 255 before rounding
  localparam SUM_Q_W = Q_W + 1;

  input wire clk;
  input wire [GQ_RAW_W-1:0] fm_raw_m0;
  input wire [GQ_RAW_W-1:0] fm_off_m0;
  input wire [GQ_SCL_W-1:0] fm_scl_m0;
  input wire [GQ_FSHIFT_W-1:0] fm_shf_m0;
  output reg [GQ_ACT_W-1:0] fm_q_m6;
  output reg fm_sat_m6;

  // OFFSET
  reg signed [DIFF_W-1:0] fm_diff_m1;
  reg signed [GQ_SCL_W-1:0] fm_scl_m1;
  reg [GQ_FSHIFT_W-1:0] fm_shf_m1;
  wire signed [DIFF_W-1:0] raw_ext;
  wire signed [DIFF_W-1:0] off_ext;

  assign raw_ext = $signed({fm_raw_m0[GQ_RAW_W-1], fm_raw_m0});
  assign off_ext = $signed({fm_off_m0[GQ_RAW_W-1], fm_off_m0});

  always @(posedge clk) begin
    fm_diff_m1 <= raw_ext - off_ext;
    fm_scl_m1  <= $signed(fm_scl_m0);
    fm_shf_m1  <= fm_shf_m0;
  end

  // PARTIAL PRODUCTS
  reg signed [PART_W-1:0] fm_lo_m2;
  reg signed [PART_W-1:0] fm_hi_m2;
  reg [GQ_FSHIFT_W-1:0] fm_shf_m2;
  wire signed [HALF_W:0] diff_lo;
  wire signed [HALF_W:0] diff_hi;
  wire signed [HALF_W:0] scl_ext;

  assign diff_lo = $signed({1'b0, fm_diff_m1[HALF_W-1:0]});
  assign diff_hi = $signed(fm_diff_m1[DIFF_W-1:HALF_W]);
  assign scl_ext = $signed({fm_scl_m1[GQ_SCL_W-1], fm_scl_m1});

  always @(posedge clk) begin
    fm_lo_m2 <= $signed(
        {{(PART_W - HALF_W - 1) {1'b0}}, diff_lo}
    ) * $signed(
        {{(PART_W - HALF_W - 1) {scl_ext[HALF_W]}}, scl_ext}
    );
    fm_hi_m2 <= $signed(
        {{(PART_W - HALF_W - 1) {diff_hi[HALF_W]}}, diff_hi}
    ) * $signed(
        {{(PART_W - HALF_W - 1) {scl_ext[HALF_W]}}, scl_ext}
    );
    fm_shf_m2 <= fm_shf_m1;
  end

  // FULL PRODUCT
  reg [PROD_W-1:0] fm_prod_m3;
  reg [GQ_FSHIFT_W-1:0] fm_shf_m3;
  wire signed [PART_W-1:0] lo_carry;
  wire signed [PART_W-1:0] prod_upper;

  assign lo_carry   = $signed({{HALF_W{fm_lo_m2[PART_W-1]}}, fm_lo_m2[PART_W-1:HALF_W]});
  assign prod_upper = fm_hi_m2 + lo_carry;

  always @(posedge clk) begin
    fm_prod_m3 <= {$unsigned(prod_upper), fm_lo_m2[HALF_W-1:0]};
    fm_shf_m3  <= fm_shf_m2;
  end

  // COARSE SHIFT
  // The product sits one bit up, so after a shift by SHF bit 0 is the rounding
  // bit. A shift of 0 leaves a zero rounding bit.
  wire [EXT_W-1:0] guard_ext;
  wire [GROUPS-1:0] group_any;
  wire [GROUPS-1:0] group_below;
  reg signed [EXT_W-1:0] fm_coarse_m4;
  reg fm_sticky_m4;
  reg [FINE_W-1:0] fm_fine_m4;

  assign guard_ext = {{(EXT_W - PROD_W - 1) {fm_prod_m3[PROD_W-1]}}, fm_prod_m3, 1'b0};

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_any[g]   = |guard_ext[g*GROUP_W+:GROUP_W];
      assign group_below[g] = g < fm_shf_m3[GQ_FSHIFT_W-1:FINE_W];
    end
  endgenerate

  always @(posedge clk) begin
    fm_coarse_m4 <= $signed(guard_ext) >>> {fm_shf_m3[GQ_FSHIFT_W-1:FINE_W], {FINE_W{1'b0}}};
    fm_sticky_m4 <= |(group_any & group_below);
    fm_fine_m4   <= fm_shf_m3[FINE_W-1:0];
  end

  // FINE SHIFT AND ROUNDING DECISION
  localparam [GROUP_W-1:0] ONE_BYTE = 1;

  wire signed [EXT_W-1:0] shifted;
  wire [GROUP_W-1:0] fine_mask;
  wire sticky;
  reg [Q_W-1:0] fm_q_m5;
  reg fm_small_m5;
  reg fm_sign_m5;
  reg fm_inc_m5;

  assign shifted = fm_coarse_m4 >>> fm_fine_m4;
  assign fine_mask = (ONE_BYTE << fm_fine_m4) - ONE_BYTE;
  assign sticky = fm_sticky_m4 || |(fm_coarse_m4[GROUP_W-1:0] & fine_mask);

  always @(posedge clk) begin
    fm_q_m5     <= shifted[Q_W:1];
    fm_small_m5 <= &shifted[EXT_W-1:Q_W] || ~|shifted[EXT_W-1:Q_W];
    fm_sign_m5  <= shifted[EXT_W-1];
    fm_inc_m5   <= shifted[0] && (sticky || shifted[1]);
  end

  // SATURATION
  localparam [SUM_Q_W-1:0] Q_MAX = {{(SUM_Q_W - GQ_ACT_W + 1) {1'b0}}, {(GQ_ACT_W - 1) {1'b1}}};
  localparam [SUM_Q_W-1:0] Q_MIN = {{(SUM_Q_W - GQ_ACT_W + 1) {1'b1}}, {(GQ_ACT_W - 1) {1'b0}}};

  wire signed [SUM_Q_W-1:0] rounded;
  wire over;
  wire under;

  assign rounded = $signed(
      {fm_q_m5[Q_W-1], fm_q_m5}
  ) + $signed(
      {{(SUM_Q_W - 1) {1'b0}}, fm_inc_m5}
  );
  assign over = $signed(rounded) > $signed(Q_MAX);
  assign under = $signed(rounded) < $signed(Q_MIN);

  always @(posedge clk) begin
    if (!fm_small_m5) begin
      fm_q_m6   <= fm_sign_m5 ? Q_MIN[GQ_ACT_W-1:0] : Q_MAX[GQ_ACT_W-1:0];
      fm_sat_m6 <= 1'b1;
    end else if (over || under) begin
      fm_q_m6   <= under ? Q_MIN[GQ_ACT_W-1:0] : Q_MAX[GQ_ACT_W-1:0];
      fm_sat_m6 <= 1'b1;
    end else begin
      fm_q_m6   <= $unsigned(rounded[GQ_ACT_W-1:0]);
      fm_sat_m6 <= 1'b0;
    end
  end

endmodule
