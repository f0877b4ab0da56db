/* Greenlet-QDS register map for software. */
#ifndef GQ_REGS_H
#define GQ_REGS_H

#include <stdint.h>

/* IDENTIFICATION AND CONTROL */
#define GQ_ID                 0x000u
#define GQ_BUILD              0x004u
#define GQ_SCRATCH            0x008u
#define GQ_STATUS             0x00Cu
#define GQ_CAV_EN             0x010u
#define GQ_POLICY             0x014u
#define GQ_STALE_LIMIT        0x018u
#define GQ_SKEW_LIMIT         0x01Cu
#define GQ_DEADLINE           0x020u
#define GQ_DIGEST             0x024u
#define GQ_SWAP               0x028u
#define GQ_ARM_STATUS         0x02Cu
#define GQ_CRC_RESULT         0x030u
#define GQ_DISARM_CAUSE       0x034u
#define GQ_TRIP_HI            0x038u
#define GQ_TRIP_LO            0x03Cu
#define GQ_PERSIST            0x040u
#define GQ_TRIP_STATUS        0x044u
#define GQ_CLEAR_KEY          0x048u
#define GQ_CLEAR_MASK         0x04Cu
#define GQ_TRIP_FIFO_STAT     0x050u
#define GQ_TRIP_POP           0x054u
#define GQ_TRIP_REC(n)        (0x058u + 4u * (n))
#define GQ_MAX_LATENCY        0x06Cu
#define GQ_IRQ_STATUS         0x070u
#define GQ_IRQ_ENABLE         0x074u
#define GQ_IRQ_RAW            0x078u
#define GQ_MODULE_FAULT       0x07Cu

/* BANK PORT */
#define GQ_BANK_ADDR          0x080u
#define GQ_BANK_CMD           0x084u
#define GQ_BANK_STATUS        0x088u
#define GQ_BANK_DATA(n)       (0x0A0u + 4u * (n))

/* POST-MORTEM AND DMA */
#define GQ_PM_CTRL            0x100u
#define GQ_PM_POST            0x104u
#define GQ_PM_STATUS          0x108u
#define GQ_DMA_ADDR_LO        0x110u
#define GQ_DMA_ADDR_HI        0x114u
#define GQ_DMA_CTRL           0x118u
#define GQ_DMA_STATUS         0x11Cu

/* COUNTERS */
#define GQ_ECC_CORR_WBANK     0x180u
#define GQ_ECC_UNCORR_WBANK   0x184u
#define GQ_ECC_CORR_HIST      0x188u
#define GQ_ECC_UNCORR_HIST    0x18Cu
#define GQ_ECC_CORR_PM        0x190u
#define GQ_ECC_UNCORR_PM      0x194u
#define GQ_TRIP_COUNT         0x198u
#define GQ_DEADLINE_MISS      0x19Cu
#define GQ_FAULT_GAP          0x1A0u
#define GQ_FAULT_ORDER        0x1A4u
#define GQ_FAULT_STALE        0x1A8u
#define GQ_FAULT_FRAME        0x1ACu
#define GQ_MISSED_CAPTURE     0x1B0u
#define GQ_DROPPED            0x1B4u
#define GQ_EVAL_COUNT         0x1B8u
#define GQ_SCHED_ERR          0x1BCu
#define GQ_FAULT_CAV(c)       (0x1C0u + 4u * (c))
#define GQ_SAT_CAV(c)         (0x1E0u + 4u * (c))

/* PER-CAVITY STATUS */
#define GQ_FAULT_CAUSE(c)     (0x200u + 4u * (c))
#define GQ_REFILL(c)          (0x220u + 4u * (c))
#define GQ_SCORE(c)           (0x240u + 4u * (c))

/* CALIBRATION, IN DIGEST ORDER */
#define GQ_NORM_OFF(c, j)     (0x400u + 64u * (c) + 8u * (j))
#define GQ_NORM_SCL(c, j)     (0x404u + 64u * (c) + 8u * (j))
#define GQ_CAL_KF(c)          (0x800u + 16u * (c))
#define GQ_CAL_KR(c)          (0x804u + 16u * (c))
#define GQ_CAL_KU(c)          (0x808u + 16u * (c))
#define GQ_PHI_REF(c)         (0x80Cu + 16u * (c))
#define GQ_BS_PD(c)           (0x880u + 16u * (c))
#define GQ_BS_D(c)            (0x884u + 16u * (c))
#define GQ_BS_PR(c)           (0x888u + 16u * (c))

/* FIELDS */
#define GQ_ID_VALUE                 0x47514453u
#define GQ_BUILD_N_CAV(v)           ((v) & 0xFu)
#define GQ_BUILD_N_CH(v)            (((v) >> 8) & 0x3Fu)
#define GQ_BUILD_N_LAYERS(v)        (((v) >> 16) & 0xFu)

#define GQ_STATUS_INIT_DONE         (1u << 0)
#define GQ_STATUS_ARMED             (1u << 1)
#define GQ_STATUS_PM_FROZEN         (1u << 2)
#define GQ_STATUS_DMA_BUSY          (1u << 3)

#define GQ_POLICY_DROP              (1u << 0)

#define GQ_ARM_ARMED                (1u << 0)
#define GQ_ARM_BANK                 (1u << 1)
#define GQ_ARM_PENDING              (1u << 2)
#define GQ_ARM_WALKING              (1u << 3)
#define GQ_ARM_READY                (1u << 4)
#define GQ_ARM_TARGET               (1u << 5)
#define GQ_ARM_LAST_DIGEST          (1u << 8)
#define GQ_ARM_LAST_REFILL          (1u << 9)
#define GQ_ARM_LAST_CAUSE           (1u << 10)
#define GQ_ARM_LAST_SAME            (1u << 11)
#define GQ_ARM_LAST_ARMED           (1u << 12)
#define GQ_ARM_SWAPS(v)             (((v) >> 16) & 0xFFu)

#define GQ_CAUSE_RESET              (1u << 0)
#define GQ_CAUSE_PROT               (1u << 1)
#define GQ_CAUSE_ECC                (1u << 2)
#define GQ_CAUSE_DEADLINE           (1u << 3)
#define GQ_CAUSE_STREAM             (1u << 4)
#define GQ_CAUSE_SWAP               (1u << 5)

#define GQ_CLEAR_KEY_VALUE          0xC1EA5AFEu
#define GQ_CLEAR_WINDOW_CYCLES      64u

#define GQ_TRIP_FIFO_COUNT(v)       ((v) & 0x1Fu)
#define GQ_TRIP_FIFO_OVF            (1u << 8)
#define GQ_TRIP_REC0_CAV(v)         ((v) & 0x7u)
#define GQ_TRIP_REC0_CAUSE(v)       (((v) >> 4) & 0x7u)
#define GQ_TRIP_REC0_ARMED(v)       (((v) >> 8) & 0x1u)
#define GQ_TRIP_REC0_SCORE(v)       ((int8_t)(((v) >> 16) & 0xFFu))
#define GQ_TRIP_CAUSE_NET           (1u << 0)
#define GQ_TRIP_CAUSE_BACKSTOP      (1u << 1)
#define GQ_TRIP_CAUSE_POLICY        (1u << 2)

#define GQ_IRQ_TRIP                 (1u << 0)
#define GQ_IRQ_STREAM               (1u << 1)
#define GQ_IRQ_ECC_CORR             (1u << 2)
#define GQ_IRQ_ECC_UNCORR           (1u << 3)
#define GQ_IRQ_DEADLINE             (1u << 4)
#define GQ_IRQ_DISARM               (1u << 5)
#define GQ_IRQ_SWAP                 (1u << 6)
#define GQ_IRQ_PM_FROZEN            (1u << 7)
#define GQ_IRQ_DMA_DONE             (1u << 8)
#define GQ_IRQ_DMA_ERR              (1u << 9)
#define GQ_IRQ_FIFO_OVF             (1u << 10)

#define GQ_MODULE_FAULT_FRAME       (1u << 0)
#define GQ_FAULT_CAUSE_GAP          (1u << 0)
#define GQ_FAULT_CAUSE_ORDER        (1u << 1)
#define GQ_FAULT_CAUSE_STALE        (1u << 2)

#define GQ_BANK_ADDR_VALUE(bank, row, word) \
  ((((uint32_t)(bank) & 1u) << 16) | (((uint32_t)(row) & 0x1FFu) << 1) | ((uint32_t)(word) & 1u))
#define GQ_BANK_CMD_WRITE           (1u << 0)
#define GQ_BANK_CMD_READ            (1u << 1)
#define GQ_BANK_STATUS_REFUSED      (1u << 0)

#define GQ_PM_CTRL_CAPTURE          (1u << 0)
#define GQ_PM_CTRL_UNFREEZE         (1u << 1)
#define GQ_PM_STATUS_FROZEN         (1u << 0)
#define GQ_PM_STATUS_COUNTING       (1u << 1)
#define GQ_PM_STATUS_DRAINING       (1u << 2)
#define GQ_PM_STATUS_NEXT_SLOT(v)   (((v) >> 16) & 0x1FFu)

#define GQ_DMA_CTRL_START           (1u << 0)
#define GQ_DMA_STATUS_BUSY          (1u << 0)
#define GQ_DMA_STATUS_DONE          (1u << 1)
#define GQ_DMA_STATUS_ERROR         (1u << 2)
#define GQ_DMA_STATUS_REFUSED       (1u << 3)
#define GQ_DMA_STATUS_BRESP(v)      (((v) >> 4) & 0x3u)

#define GQ_NORM_SCL_VALUE(scale, shift) \
  (((uint32_t)(uint16_t)(scale)) | (((uint32_t)(shift) & 0x3Fu) << 16))

/* CAL_KF, CAL_KR and CAL_KU are unsigned with 20 fraction bits */
#define GQ_CAL_FRACTION_BITS        20u
#define GQ_CAL_ONE                  (1u << GQ_CAL_FRACTION_BITS)
#define GQ_PHI_REF_MASK             0xFFFFu

#define GQ_DMA_HEADER_BEATS         16u
#define GQ_DMA_RECORD_BEATS         12u
#define GQ_PM_RECORDS               512u

#endif
