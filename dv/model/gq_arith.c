#include "gq_arith.h"

const int gq_cordic_table[GQ_CORDIC_ITER] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                             41,   20,   10,   5,    3,   1,   1,   0};

/* PRIMITIVES */

/* Floor division by 2^shift without relying on the compiler's shift of a
   negative value. */
int64_t gq_floor_shift(int64_t x, int shift)
{
    if (shift <= 0)
        return x;
    if (shift > 63)
        shift = 63;
    if (x >= 0)
        return x >> shift;
    return ~((~x) >> shift);
}

int64_t gq_rhe(int64_t x, int shift)
{
    int64_t q;
    uint64_t r;
    uint64_t half;

    if (shift <= 0)
        return x;
    q = gq_floor_shift(x, shift);
    r = (uint64_t)x & ((UINT64_C(1) << shift) - 1u);
    half = UINT64_C(1) << (shift - 1);
    if (r > half || (r == half && (q & 1)))
        return q + 1;
    return q;
}

int64_t gq_sat(int64_t x, int bits)
{
    int64_t high;
    int64_t low;

    if (bits >= 64)
        return x;
    high = (int64_t)((UINT64_C(1) << (bits - 1)) - 1u);
    low = -high - 1;
    if (x > high)
        return high;
    if (x < low)
        return low;
    return x;
}

int32_t gq_wrap16(int64_t x)
{
    return (int32_t)(int16_t)(uint16_t)((uint64_t)x & 0xFFFFu);
}

/* The accumulator is clamped before the bias is added so that a test can pass
   any 64-bit value without overflow, and the clamp does not change sat32. */
int32_t gq_requant(int64_t acc, int32_t bias, int32_t mult, int shift, int relu)
{
    int64_t sum;
    int64_t y;

    sum = gq_sat(gq_sat(acc, 40) + bias, 32);
    y = gq_sat(gq_rhe(sum * (int64_t)mult, shift & 63), 8);
    if (relu && y < 0)
        y = 0;
    return (int32_t)y;
}

int32_t gq_layer_output(const int8_t *weights, const int8_t *inputs, int count, int32_t bias,
                        int32_t mult, int shift, int relu)
{
    int64_t acc = 0;
    int k;

    for (k = 0; k < count; k++)
        acc += (int64_t)weights[k] * inputs[k];
    return gq_requant(acc, bias, mult, shift, relu);
}

/* CORDIC */

static int32_t wrap20(int32_t x)
{
    uint32_t bits = (uint32_t)x & 0xFFFFFu;

    return (bits & 0x80000u) ? (int32_t)bits - 0x100000 : (int32_t)bits;
}

void gq_cordic(int32_t i, int32_t q, int32_t *amplitude, int32_t *angle)
{
    int32_t x;
    int32_t y;
    int32_t z;
    int64_t scaled;
    int k;

    if (i < 0) {
        x = -i;
        y = -q;
        z = -32768;
    } else {
        x = i;
        y = q;
        z = 0;
    }
    x = wrap20(x * 4);
    y = wrap20(y * 4);

    for (k = 0; k < GQ_CORDIC_ITER; k++) {
        int32_t x_shift = (int32_t)gq_floor_shift(x, k);
        int32_t y_shift = (int32_t)gq_floor_shift(y, k);

        if (y >= 0) {
            x = wrap20(x + y_shift);
            y = wrap20(y - x_shift);
            z = gq_wrap16(z + gq_cordic_table[k]);
        } else {
            x = wrap20(x - y_shift);
            y = wrap20(y + x_shift);
            z = gq_wrap16(z - gq_cordic_table[k]);
        }
    }

    scaled = gq_floor_shift((int64_t)x * GQ_CORDIC_KINV + (INT64_C(1) << 17), 18);
    if (scaled > 65535)
        scaled = 65535;
    *amplitude = (int32_t)scaled;
    *angle = z;
}

/* PER-SAMPLE VALUES */

int32_t gq_power(int32_t i, int32_t q)
{
    int64_t p = (int64_t)i * i + (int64_t)q * q;

    return p > INT32_MAX ? INT32_MAX : (int32_t)p;
}

void gq_sample_values(const struct gq_calibration *cal, const int16_t iq[6],
                      const struct gq_sample_values *previous, struct gq_sample_values *out)
{
    int32_t probe_angle;
    int32_t forward_amplitude;
    int32_t forward_angle;
    int64_t forward;
    int64_t reflected;
    int64_t stored;
    int64_t low_mask;
    int64_t balance;

    gq_cordic(iq[0], iq[1], &out->a, &probe_angle);
    gq_cordic(iq[2], iq[3], &forward_amplitude, &forward_angle);
    out->phi = gq_wrap16((int64_t)probe_angle - forward_angle - (int16_t)cal->phi_ref);
    out->e = gq_power(iq[0], iq[1]);
    out->pf = gq_power(iq[2], iq[3]);
    out->pr = gq_power(iq[4], iq[5]);

    if (previous) {
        out->de = out->e - previous->e;
        out->d = previous->a - out->a;
    } else {
        out->de = 0;
        out->d = 0;
    }

    /* Each product fits 64 bits but their sum may not, so the parts above
       and below the shift are summed apart. */
    forward = (int64_t)cal->kf * out->pf;
    reflected = (int64_t)cal->kr * out->pr;
    stored = (int64_t)cal->ku * out->de;
    low_mask = (INT64_C(1) << GQ_PD_SHIFT) - 1;
    balance = gq_floor_shift(forward, GQ_PD_SHIFT) - gq_floor_shift(reflected, GQ_PD_SHIFT) -
              gq_floor_shift(stored, GQ_PD_SHIFT);
    balance += gq_floor_shift((forward & low_mask) - (reflected & low_mask) - (stored & low_mask), GQ_PD_SHIFT);
    out->pd = (int32_t)gq_sat(balance, 32);
}

/* WINDOW FEATURES */

void gq_window_features(const struct gq_sample_values samples[8], int32_t raw[GQ_N_FEAT])
{
    int64_t sum_a = 0;
    int64_t sum_phi = 0;
    int64_t sum_pf = 0;
    int64_t sum_pr = 0;
    int64_t sum_pd = 0;
    int64_t sum_d = 0;
    int32_t peak_pd = samples[0].pd;
    int32_t phi0 = samples[0].phi;
    int k;

    for (k = 0; k < 8; k++) {
        sum_a += samples[k].a;
        sum_phi += gq_wrap16((int64_t)samples[k].phi - phi0);
        sum_pf += samples[k].pf;
        sum_pr += samples[k].pr;
        sum_pd += samples[k].pd;
        sum_d += samples[k].d;
        if (samples[k].pd > peak_pd)
            peak_pd = samples[k].pd;
    }

    raw[0] = (int32_t)gq_floor_shift(sum_a, 3);
    raw[1] = gq_wrap16(phi0 + gq_floor_shift(sum_phi, 3));
    raw[2] = (int32_t)gq_floor_shift(sum_pf, 3);
    raw[3] = (int32_t)gq_floor_shift(sum_pr, 3);
    raw[4] = (int32_t)gq_floor_shift(sum_pd, 3);
    raw[5] = (int32_t)gq_floor_shift(sum_d, 3);
    raw[6] = gq_wrap16((int64_t)samples[7].phi - phi0);
    raw[7] = peak_pd;
}

/* INT8 FEATURE MAPPING */

int32_t gq_feature_map(int32_t raw, int32_t offset, int32_t scale, int shift, int *saturated)
{
    int64_t product = ((int64_t)raw - offset) * (int64_t)(int16_t)scale;
    int64_t rounded = gq_rhe(product, shift & 63);
    int64_t q = gq_sat(rounded, 8);

    if (saturated)
        *saturated = q != rounded;
    return (int32_t)q;
}

/* CRC-32 */

uint32_t gq_crc32_byte(uint32_t crc, uint8_t byte)
{
    int bit;

    crc ^= byte;
    for (bit = 0; bit < 8; bit++)
        crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    return crc;
}

uint32_t gq_crc32_block(uint32_t crc, const uint8_t *data, unsigned long length)
{
    unsigned long k;

    for (k = 0; k < length; k++)
        crc = gq_crc32_byte(crc, data[k]);
    return crc;
}
