#ifndef GQM_REGS_H
#define GQM_REGS_H

/* IDENTIFICATION AND CONTROL */
#define GQ_R_ID 0x000
#define GQ_R_BUILD 0x004
#define GQ_R_SCRATCH 0x008
#define GQ_R_STATUS 0x00C
#define GQ_R_CAV_EN 0x010
#define GQ_R_POLICY 0x014
#define GQ_R_STALE_LIMIT 0x018
#define GQ_R_SKEW_LIMIT 0x01C
#define GQ_R_DEADLINE 0x020
#define GQ_R_DIGEST 0x024
#define GQ_R_SWAP 0x028
#define GQ_R_ARM_STATUS 0x02C
#define GQ_R_CRC_RESULT 0x030
#define GQ_R_DISARM_CAUSE 0x034
#define GQ_R_TRIP_HI 0x038
#define GQ_R_TRIP_LO 0x03C
#define GQ_R_PERSIST 0x040
#define GQ_R_TRIP_STATUS 0x044
#define GQ_R_CLEAR_KEY 0x048
#define GQ_R_CLEAR_MASK 0x04C
#define GQ_R_TRIP_FIFO_STAT 0x050
#define GQ_R_TRIP_POP 0x054
#define GQ_R_TRIP_REC0 0x058
#define GQ_R_TRIP_REC1 0x05C
#define GQ_R_TRIP_REC2 0x060
#define GQ_R_TRIP_REC3 0x064
#define GQ_R_TRIP_REC4 0x068
#define GQ_R_MAX_LATENCY 0x06C
#define GQ_R_IRQ_STATUS 0x070
#define GQ_R_IRQ_ENABLE 0x074
#define GQ_R_IRQ_RAW 0x078
#define GQ_R_MODULE_FAULT 0x07C

/* BANK PORT */
#define GQ_R_BANK_ADDR 0x080
#define GQ_R_BANK_CMD 0x084
#define GQ_R_BANK_STATUS 0x088
#define GQ_R_BANK_DATA0 0x0A0   /* eight words to 0x0BC */

/* POST-MORTEM AND DMA */
#define GQ_R_PM_CTRL 0x100
#define GQ_R_PM_POST 0x104
#define GQ_R_PM_STATUS 0x108
#define GQ_R_DMA_ADDR_LO 0x110
#define GQ_R_DMA_ADDR_HI 0x114
#define GQ_R_DMA_CTRL 0x118
#define GQ_R_DMA_STATUS 0x11C

/* COUNTERS */
#define GQ_R_ECC_CORR_WBANK 0x180
#define GQ_R_ECC_UNCORR_WBANK 0x184
#define GQ_R_ECC_CORR_HIST 0x188
#define GQ_R_ECC_UNCORR_HIST 0x18C
#define GQ_R_ECC_CORR_PM 0x190
#define GQ_R_ECC_UNCORR_PM 0x194
#define GQ_R_TRIP_COUNT 0x198
#define GQ_R_DEADLINE_MISS 0x19C
#define GQ_R_FAULT_GAP 0x1A0
#define GQ_R_FAULT_ORDER 0x1A4
#define GQ_R_FAULT_STALE 0x1A8
#define GQ_R_FAULT_FRAME 0x1AC
#define GQ_R_MISSED_CAPTURE 0x1B0
#define GQ_R_DROPPED 0x1B4
#define GQ_R_EVAL_COUNT 0x1B8
#define GQ_R_SCHED_ERR 0x1BC
#define GQ_R_FAULT_CAV0 0x1C0   /* one per cavity, stride 4 */
#define GQ_R_SAT_CAV0 0x1E0   /* one per cavity, stride 4 */

/* PER-CAVITY STATUS */
#define GQ_R_FAULT_CAUSE0 0x200   /* stride 4 */
#define GQ_R_REFILL0 0x220   /* stride 4 */
#define GQ_R_SCORE0 0x240   /* stride 4 */

/* PROTECTED CALIBRATION, IN DIGEST ORDER */
#define GQ_R_NORM0 0x400   /* OFF at +0, SCL at +4, stride 8 per feature, 64 per cavity */
#define GQ_R_CAL0 0x800   /* KF KR KU PHI_REF, stride 16 per cavity */
#define GQ_R_BS0 0x880   /* PD D PR, stride 16 per cavity */

/* FIELDS */
#define GQ_BANK_ADDR_HALF 0
#define GQ_BANK_ADDR_ROW_LSB 1
#define GQ_BANK_ADDR_BANK 16
#define GQ_BANK_CMD_WRITE 0
#define GQ_BANK_CMD_READ 1

#define GQ_ARM_ARMED 0
#define GQ_ARM_BANK 1
#define GQ_ARM_PENDING 2
#define GQ_ARM_WALKING 3
#define GQ_ARM_READY 4
#define GQ_ARM_TARGET 5
#define GQ_ARM_LAST_DIGEST 8
#define GQ_ARM_LAST_REFILL 9
#define GQ_ARM_LAST_CAUSE 10
#define GQ_ARM_LAST_SAME 11
#define GQ_ARM_LAST_ARMED 12
#define GQ_ARM_SWAPS_LSB 16    /* 8-bit swap count */

#define GQ_STATUS_INIT_DONE 0
#define GQ_STATUS_ARMED 1

#define GQ_PM_CTRL_CAPTURE 0
#define GQ_PM_CTRL_UNFREEZE 1
#define GQ_PM_ST_FROZEN 0
#define GQ_PM_ST_POST 1
#define GQ_PM_ST_DRAINING 2
#define GQ_PM_ST_WPTR_LSB 16

#define GQ_DMA_ST_BUSY 0
#define GQ_DMA_ST_DONE 1
#define GQ_DMA_ST_ERROR 2
#define GQ_DMA_ST_REFUSED 3
#define GQ_DMA_ST_BRESP_LSB 4

#define GQ_TRIP_FIFO_COUNT_LSB 0
#define GQ_TRIP_FIFO_OVF 8

/* DISARM CAUSES */
#define GQ_CAUSE_RESET_BIT 0
#define GQ_CAUSE_PROT_BIT 1
#define GQ_CAUSE_ECC_BIT 2
#define GQ_CAUSE_DEADLINE_BIT 3
#define GQ_CAUSE_STREAM_BIT 4
#define GQ_CAUSE_SWAP_BIT 5

/* STREAM FAULT CAUSES */
#define GQ_FLT_GAP_BIT 0
#define GQ_FLT_ORDER_BIT 1
#define GQ_FLT_STALE_BIT 2

#endif
