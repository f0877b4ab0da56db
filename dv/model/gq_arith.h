#ifndef GQ_ARITH_H
#define GQ_ARITH_H

#include <stdint.h>

/* NETWORK SIZES */
#define GQ_N_FEAT 8
#define GQ_TAPS 3
#define GQ_MAC_N 256
#define GQ_MAX_CAV 8
#define GQ_MAX_CH 32
#define GQ_MAX_LAYERS 8
#define GQ_BANK_ROWS 512
#define GQ_ROW_BYTES 64
#define GQ_WORD_BYTES 32

/* CORDIC */
#define GQ_CORDIC_ITER 16
#define GQ_CORDIC_KINV 39797

extern const int gq_cordic_table[GQ_CORDIC_ITER];

/* PRIMITIVES */
int64_t gq_floor_shift(int64_t x, int shift);
int64_t gq_rhe(int64_t x, int shift);
int64_t gq_sat(int64_t x, int bits);
int32_t gq_wrap16(int64_t x);
int32_t gq_requant(int64_t acc, int32_t bias, int32_t mult, int shift, int relu);

/* ONE NETWORK OUTPUT */
int32_t gq_layer_output(const int8_t *weights, const int8_t *inputs, int count, int32_t bias,
                        int32_t mult, int shift, int relu);

/* FEATURE FRONT END */
void gq_cordic(int32_t i, int32_t q, int32_t *amplitude, int32_t *angle);

struct gq_sample_values {
    int32_t a;   /* u16 amplitude */
    int32_t phi; /* s16 phase against forward and PHI_REF */
    int32_t e;   /* u31 */
    int32_t pf;  /* u31 */
    int32_t pr;  /* u31 */
    int32_t de;  /* s32 */
    int32_t pd;  /* s32 */
    int32_t d;   /* s17 */
};

/* KF, KR and KU are u12.20, so Pd is the balance in units of 2^-20 */
#define GQ_PD_SHIFT 20

struct gq_calibration {
    uint32_t kf;
    uint32_t kr;
    uint32_t ku;
    uint16_t phi_ref;
};

int32_t gq_power(int32_t i, int32_t q);

/* previous is NULL at a discontinuity */
void gq_sample_values(const struct gq_calibration *cal, const int16_t iq[6],
                      const struct gq_sample_values *previous, struct gq_sample_values *out);

void gq_window_features(const struct gq_sample_values samples[8], int32_t raw[GQ_N_FEAT]);

int32_t gq_feature_map(int32_t raw, int32_t offset, int32_t scale, int shift, int *saturated);

/* CRC-32 */
uint32_t gq_crc32_byte(uint32_t crc, uint8_t byte);
uint32_t gq_crc32_block(uint32_t crc, const uint8_t *data, unsigned long length);

#define GQ_CRC_INIT 0xFFFFFFFFu

#endif
