// APB register offsets and fields.

// Tables aligned by hand, so the formatter skips this file.
// verilog_format: off

localparam GQ_APB_ADDR_W       = 12;

// IDENTIFICATION AND CONTROL
localparam GQ_R_ID             = 12'h000;
localparam GQ_R_BUILD          = 12'h004;
localparam GQ_R_SCRATCH        = 12'h008;
localparam GQ_R_STATUS         = 12'h00C;
localparam GQ_R_CAV_EN         = 12'h010;
localparam GQ_R_POLICY         = 12'h014;
localparam GQ_R_STALE_LIMIT    = 12'h018;
localparam GQ_R_SKEW_LIMIT     = 12'h01C;
localparam GQ_R_DEADLINE       = 12'h020;
localparam GQ_R_DIGEST         = 12'h024;
localparam GQ_R_SWAP           = 12'h028;
localparam GQ_R_ARM_STATUS     = 12'h02C;
localparam GQ_R_CRC_RESULT     = 12'h030;
localparam GQ_R_DISARM_CAUSE   = 12'h034;
localparam GQ_R_TRIP_HI        = 12'h038;
localparam GQ_R_TRIP_LO        = 12'h03C;
localparam GQ_R_PERSIST        = 12'h040;
localparam GQ_R_TRIP_STATUS    = 12'h044;
localparam GQ_R_CLEAR_KEY      = 12'h048;
localparam GQ_R_CLEAR_MASK     = 12'h04C;
localparam GQ_R_TRIP_FIFO_STAT = 12'h050;
localparam GQ_R_TRIP_POP       = 12'h054;
localparam GQ_R_TRIP_REC0      = 12'h058;
localparam GQ_R_TRIP_REC1      = 12'h05C;
localparam GQ_R_TRIP_REC2      = 12'h060;
localparam GQ_R_TRIP_REC3      = 12'h064;
localparam GQ_R_TRIP_REC4      = 12'h068;
localparam GQ_R_MAX_LATENCY    = 12'h06C;
localparam GQ_R_IRQ_STATUS     = 12'h070;
localparam GQ_R_IRQ_ENABLE     = 12'h074;
localparam GQ_R_IRQ_RAW        = 12'h078;
localparam GQ_R_MODULE_FAULT   = 12'h07C;

// BANK PORT
localparam GQ_R_BANK_ADDR      = 12'h080;
localparam GQ_R_BANK_CMD       = 12'h084;
localparam GQ_R_BANK_STATUS    = 12'h088;
localparam GQ_R_BANK_DATA0     = 12'h0A0;   // eight words to 0x0BC

// POST-MORTEM AND DMA
localparam GQ_R_PM_CTRL        = 12'h100;
localparam GQ_R_PM_POST        = 12'h104;
localparam GQ_R_PM_STATUS      = 12'h108;
localparam GQ_R_DMA_ADDR_LO    = 12'h110;
localparam GQ_R_DMA_ADDR_HI    = 12'h114;
localparam GQ_R_DMA_CTRL       = 12'h118;
localparam GQ_R_DMA_STATUS     = 12'h11C;

// COUNTERS
localparam GQ_R_ECC_CORR_WBANK   = 12'h180;
localparam GQ_R_ECC_UNCORR_WBANK = 12'h184;
localparam GQ_R_ECC_CORR_HIST    = 12'h188;
localparam GQ_R_ECC_UNCORR_HIST  = 12'h18C;
localparam GQ_R_ECC_CORR_PM      = 12'h190;
localparam GQ_R_ECC_UNCORR_PM    = 12'h194;
localparam GQ_R_TRIP_COUNT       = 12'h198;
localparam GQ_R_DEADLINE_MISS    = 12'h19C;
localparam GQ_R_FAULT_GAP        = 12'h1A0;
localparam GQ_R_FAULT_ORDER      = 12'h1A4;
localparam GQ_R_FAULT_STALE      = 12'h1A8;
localparam GQ_R_FAULT_FRAME      = 12'h1AC;
localparam GQ_R_MISSED_CAPTURE   = 12'h1B0;
localparam GQ_R_DROPPED          = 12'h1B4;
localparam GQ_R_EVAL_COUNT       = 12'h1B8;
localparam GQ_R_SCHED_ERR        = 12'h1BC;
localparam GQ_R_FAULT_CAV0       = 12'h1C0;   // one per cavity, stride 4
localparam GQ_R_SAT_CAV0         = 12'h1E0;   // one per cavity, stride 4

// PER-CAVITY STATUS
localparam GQ_R_FAULT_CAUSE0     = 12'h200;   // stride 4
localparam GQ_R_REFILL0          = 12'h220;   // stride 4
localparam GQ_R_SCORE0           = 12'h240;   // stride 4

// PROTECTED CALIBRATION, IN DIGEST ORDER
localparam GQ_R_NORM0            = 12'h400;   // OFF at +0, SCL at +4, stride 8 per feature, 64 per cavity
localparam GQ_R_CAL0             = 12'h800;   // KF KR KU (u12.20) PHI_REF, stride 16 per cavity
localparam GQ_R_BS0              = 12'h880;   // PD D PR, stride 16 per cavity

// FIELDS
localparam GQ_BANK_ADDR_HALF     = 0;
localparam GQ_BANK_ADDR_ROW_LSB  = 1;
localparam GQ_BANK_ADDR_BANK     = 16;
localparam GQ_BANK_CMD_WRITE     = 0;
localparam GQ_BANK_CMD_READ      = 1;

localparam GQ_ARM_ARMED          = 0;
localparam GQ_ARM_BANK           = 1;
localparam GQ_ARM_PENDING        = 2;
localparam GQ_ARM_WALKING        = 3;
localparam GQ_ARM_READY          = 4;
localparam GQ_ARM_TARGET         = 5;
localparam GQ_ARM_LAST_DIGEST    = 8;
localparam GQ_ARM_LAST_REFILL    = 9;
localparam GQ_ARM_LAST_CAUSE     = 10;
localparam GQ_ARM_LAST_SAME      = 11;
localparam GQ_ARM_LAST_ARMED     = 12;
localparam GQ_ARM_SWAPS_LSB      = 16;    // 8-bit swap count

localparam GQ_STATUS_INIT_DONE   = 0;
localparam GQ_STATUS_ARMED       = 1;

localparam GQ_PM_CTRL_CAPTURE    = 0;
localparam GQ_PM_CTRL_UNFREEZE   = 1;
localparam GQ_PM_ST_FROZEN       = 0;
localparam GQ_PM_ST_POST         = 1;
localparam GQ_PM_ST_DRAINING     = 2;
localparam GQ_PM_ST_WPTR_LSB     = 16;

localparam GQ_DMA_ST_BUSY        = 0;
localparam GQ_DMA_ST_DONE        = 1;
localparam GQ_DMA_ST_ERROR       = 2;
localparam GQ_DMA_ST_REFUSED     = 3;
localparam GQ_DMA_ST_BRESP_LSB   = 4;

localparam GQ_TRIP_FIFO_COUNT_LSB = 0;
localparam GQ_TRIP_FIFO_OVF      = 8;
