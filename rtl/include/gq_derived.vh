// Sizes derived from the build parameters N_CAV, N_CH and N_LAYERS.

// Tables aligned by hand, so the formatter skips this file.
// verilog_format: off

localparam N_LANE       = GQ_MAC_N / N_CH;
`include "gq_cav.vh"
localparam CH_BYTES     = N_CH;
localparam ACT_VEC_W    = N_CH * GQ_ACT_W;
localparam LANE_VEC_W   = N_LANE * GQ_ACT_W;
localparam RF_TICKS     = (1 << (N_LAYERS + 1)) - 1;   // receptive field
localparam REFILL_W     = N_LAYERS + 1;
localparam RQ_GROUPS    = N_CH / GQ_RQ_LANES;

// slices per cavity pass
localparam SLICES_L0    = (GQ_TAPS * GQ_N_FEAT + N_LANE - 1) / N_LANE;
localparam SLICES_LN    = (GQ_TAPS * N_CH) / N_LANE;
localparam SLICE_MAX    = SLICES_LN;

// window periods of the schedule, layer 0 and hidden layers
localparam WINDOW_PERIOD_L0 = (SLICES_L0 > RQ_GROUPS) ? SLICES_L0 : RQ_GROUPS;
localparam WINDOW_PERIOD_LN = (SLICES_LN > RQ_GROUPS) ? SLICES_LN : RQ_GROUPS;

// bank image rows
localparam CROWS_BIAS   = (4 * N_CH + GQ_ROW_BYTES - 1) / GQ_ROW_BYTES;
localparam CROWS        = 2 * CROWS_BIAS + 1;
localparam WROWS_L0     = SLICES_L0 * GQ_ROWS_PER_SLICE;
localparam WROWS_LN     = SLICES_LN * GQ_ROWS_PER_SLICE;
localparam LROWS_L0     = WROWS_L0 + CROWS;
localparam LROWS_LN     = WROWS_LN + CROWS;
localparam IMAGE_ROWS   = LROWS_L0 + (N_LAYERS - 1) * LROWS_LN + 1;
localparam HEAD_ROW     = IMAGE_ROWS - 1;

// protected registers in the digest
localparam CRC_NREG     = N_CAV * (2 * GQ_N_FEAT + 4 + 3) + 3;
localparam CRC_REG_W    = 9;
