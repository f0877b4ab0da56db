// Block-wide constants shared by every unit.

// Tables aligned by hand, so the formatter skips this file.
// verilog_format: off

// STREAM FORMAT
localparam GQ_AXIS_W       = 64;
localparam GQ_SEQ_W        = 16;
localparam GQ_IQ_W         = 16;
localparam GQ_CAV_FIELD_W  = 8;
localparam GQ_B0_SEQ_LSB   = 48;
localparam GQ_B0_CAV_LSB   = 40;
localparam GQ_B0_PI_LSB    = 16;
localparam GQ_B0_PQ_LSB    = 0;
localparam GQ_B1_FI_LSB    = 48;
localparam GQ_B1_FQ_LSB    = 32;
localparam GQ_B1_RI_LSB    = 16;
localparam GQ_B1_RQ_LSB    = 0;
localparam GQ_SMP_W        = 6 * GQ_IQ_W;   // pI pQ fI fQ rI rQ
localparam GQ_SMP_PI_LSB   = 80;
localparam GQ_SMP_PQ_LSB   = 64;
localparam GQ_SMP_FI_LSB   = 48;
localparam GQ_SMP_FQ_LSB   = 32;
localparam GQ_SMP_RI_LSB   = 16;
localparam GQ_SMP_RQ_LSB   = 0;

// WINDOWS AND TICK
localparam GQ_WIN_LOG2     = 3;             // eight samples per window
localparam GQ_WIN_SAMPLES  = 8;
localparam GQ_WIN_W        = GQ_SEQ_W - GQ_WIN_LOG2;
localparam GQ_TICK_CYCLES  = 1332;
localparam GQ_LIMIT_W      = 16;
localparam GQ_STALE_RST    = 16'd400;
localparam GQ_SKEW_RST     = 16'd192;
localparam GQ_DEADLINE_RST = 16'd784;
localparam GQ_STALL_LIMIT  = 4096;          // stall cycles before the buffers recover
localparam GQ_STALL_W      = 12;            // stall count, 0 to GQ_STALL_LIMIT - 1
localparam GQ_FE_LATENCY   = 40;            // closing beat to features in the slot
localparam GQ_TRIG_DELAY   = 1;             // reference cycle to trigger pulse
localparam GQ_TS_W         = 64;
localparam GQ_OFS_W        = 16;
localparam GQ_LATENCY_W    = 16;            // trigger ages, latencies and deadline timers

// FEATURE ARITHMETIC
localparam GQ_N_FEAT       = 8;
localparam GQ_FEAT_W       = GQ_N_FEAT * 8;
localparam GQ_CORDIC_ITER  = 16;
localparam GQ_CORDIC_W     = 20;
localparam GQ_CORDIC_GUARD = 2;
localparam GQ_ANGLE_W      = 16;
localparam GQ_CORDIC_KINV  = 16'd39797;     // round(2^16 / K16)
localparam GQ_AMP_W        = 16;
localparam GQ_PWR_W        = 32;
localparam GQ_D_W          = 17;
localparam GQ_RAW_W        = 32;
localparam GQ_CAL_W        = 32;      // KF KR KU, u12.20
localparam GQ_PD_SHIFT     = 20;
localparam GQ_SCL_W        = 16;
localparam GQ_FSHIFT_W     = 6;

// FEATURE INDEX
localparam GQ_F_AMEAN      = 0;
localparam GQ_F_PHIMEAN    = 1;
localparam GQ_F_PFMEAN     = 2;
localparam GQ_F_PRMEAN     = 3;
localparam GQ_F_PDMEAN     = 4;
localparam GQ_F_DMEAN      = 5;
localparam GQ_F_PHIDELTA   = 6;
localparam GQ_F_PDPEAK     = 7;

// NETWORK
localparam GQ_MAC_N        = 256;
localparam GQ_ACT_W        = 8;
localparam GQ_ACC_W        = 32;
localparam GQ_MULT_W       = 32;
localparam GQ_QSHIFT_W     = 6;
localparam GQ_RQ_LANES     = 8;
localparam GQ_TAPS         = 3;
localparam GQ_MAX_LAYERS   = 8;
localparam GQ_LAYER_W      = 4;             // layer index, N_LAYERS encodes the head
localparam GQ_SLICE_W      = GQ_MAC_N * GQ_ACT_W;

// WEIGHT BANKS
localparam GQ_WORD_W       = 256;
localparam GQ_ROW_W        = 512;
localparam GQ_ROW_BYTES    = 64;
localparam GQ_BANK_ROWS    = 512;
localparam GQ_ROW_ADDR_W   = 9;
localparam GQ_ROWS_PER_SLICE = 4;

// DECISION AND PERMITS
localparam GQ_SCORE_W      = 8;
localparam GQ_PERSIST_W    = 8;
localparam GQ_PERMIT_HALF  = 4;             // cycles high, then cycles low
localparam GQ_PHASE_W      = 3;
localparam GQ_CLEAR_KEY    = 32'hC1EA_5AFE;
localparam GQ_CLEAR_WINDOW = 64;
localparam GQ_TRIP_FIFO_DEPTH = 16;
localparam GQ_TRIP_COUNT_W = $clog2(GQ_TRIP_FIFO_DEPTH + 1);
localparam GQ_TRIP_REC_W   = 5 * 32;        // five register words

// DISARM CAUSES (DISARM_CAUSE bits)
localparam GQ_CAUSE_W      = 6;
localparam GQ_CAUSE_RESET  = 0;
localparam GQ_CAUSE_PROT   = 1;
localparam GQ_CAUSE_ECC    = 2;
localparam GQ_CAUSE_DEADLINE = 3;
localparam GQ_CAUSE_STREAM = 4;
localparam GQ_CAUSE_SWAP   = 5;

// STREAM FAULT CAUSES (FAULT_CAUSE bits)
localparam GQ_FLT_GAP      = 0;
localparam GQ_FLT_ORDER    = 1;
localparam GQ_FLT_STALE    = 2;

// TRIP CAUSES (trip record bits)
localparam GQ_TRIP_CAUSE_W = 3;
localparam GQ_TRIP_NET     = 0;
localparam GQ_TRIP_BACKSTOP = 1;
localparam GQ_TRIP_POLICY  = 2;

// INTERRUPTS (IRQ_STATUS bits)
localparam GQ_IRQ_W        = 11;
localparam GQ_IRQ_TRIP     = 0;
localparam GQ_IRQ_STREAM   = 1;
localparam GQ_IRQ_ECC_CORR = 2;
localparam GQ_IRQ_ECC_UNCORR = 3;
localparam GQ_IRQ_DEADLINE = 4;
localparam GQ_IRQ_DISARM   = 5;
localparam GQ_IRQ_SWAP     = 6;
localparam GQ_IRQ_PM_FROZEN = 7;
localparam GQ_IRQ_DMA_DONE = 8;
localparam GQ_IRQ_DMA_ERR  = 9;
localparam GQ_IRQ_FIFO_OVF = 10;

// POST-MORTEM AND DMA
localparam GQ_PM_DEPTH     = 512;
localparam GQ_PM_ADDR_W    = 9;
localparam GQ_PM_WORDS     = 3;
localparam GQ_PM_POST_RST  = 9'd64;
localparam GQ_DMA_ADDR_W   = 64;
localparam GQ_DMA_BURST    = 16;
localparam GQ_DMA_OUTSTANDING = 4;
localparam GQ_DMA_HDR_BEATS = 16;
localparam GQ_DMA_REC_BEATS = 12;
localparam GQ_DMA_MAGIC    = 16'h5147;

// IDENTIFICATION
localparam GQ_ID           = 32'h4751_4453;
localparam GQ_VERSION      = 8'd1;
