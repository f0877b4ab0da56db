#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gq_arith.h"
#include "test_model.h"

/* CHECK HELPERS */

int test_failures;
int test_checks;

void test_check(int condition, const char *what)
{
    test_checks++;
    if (!condition) {
        test_failures++;
        if (test_failures <= 40)
            printf("FAIL %s\n", what);
    }
}

static uint64_t random_state = UINT64_C(0x243F6A8885A308D3);

uint64_t test_random(void)
{
    uint64_t z;

    random_state += UINT64_C(0x9e3779b97f4a7c15);
    z = random_state;
    z = (z ^ (z >> 30)) * UINT64_C(0xbf58476d1ce4e5b9);
    z = (z ^ (z >> 27)) * UINT64_C(0x94d049bb133111eb);
    return z ^ (z >> 31);
}

int64_t test_random_bits(int bits)
{
    uint64_t value = test_random();

    if (bits >= 64)
        return (int64_t)value;
    value &= (UINT64_C(1) << bits) - 1u;
    if (value & (UINT64_C(1) << (bits - 1)))
        return (int64_t)(value | ~((UINT64_C(1) << bits) - 1u));
    return (int64_t)value;
}

/* CRC */

/* Table-driven and MSB-first on bit-reversed data, so it shares no code with
   the model's reflected bitwise loop. */
static uint32_t reverse32(uint32_t x)
{
    uint32_t y = 0;
    int k;

    for (k = 0; k < 32; k++)
        if (x & (1u << k))
            y |= 1u << (31 - k);
    return y;
}

uint32_t crc_reference(const uint8_t *data, unsigned length)
{
    static uint32_t table[256];
    static int ready;
    uint32_t crc = 0xFFFFFFFFu;
    unsigned k;

    if (!ready) {
        for (k = 0; k < 256; k++) {
            uint32_t entry = k << 24;
            int bit;

            for (bit = 0; bit < 8; bit++)
                entry = (entry & 0x80000000u) ? (entry << 1) ^ 0x04C11DB7u : entry << 1;
            table[k] = entry;
        }
        ready = 1;
    }
    for (k = 0; k < length; k++) {
        uint8_t byte = 0;
        int bit;

        for (bit = 0; bit < 8; bit++)
            if (data[k] & (1u << bit))
                byte |= (uint8_t)(0x80u >> bit);
        crc = (crc << 8) ^ table[((crc >> 24) ^ byte) & 0xFFu];
    }
    return reverse32(crc) ^ 0xFFFFFFFFu;
}

static void test_crc(void)
{
    const char *check = "123456789";
    uint8_t data[300];
    uint32_t crc;
    int trial;

    crc = gq_crc32_block(GQ_CRC_INIT, (const uint8_t *)check, 9) ^ 0xFFFFFFFFu;
    test_check(crc == 0xCBF43926u, "crc32 check value of 123456789");
    test_check(crc_reference((const uint8_t *)check, 9) == 0xCBF43926u, "reference crc32 check value");

    for (trial = 0; trial < 200; trial++) {
        unsigned length = (unsigned)(test_random() % sizeof(data));
        unsigned k;

        for (k = 0; k < length; k++)
            data[k] = (uint8_t)test_random();
        crc = gq_crc32_block(GQ_CRC_INIT, data, length) ^ 0xFFFFFFFFu;
        test_check(crc == crc_reference(data, length), "crc32 of random data");
    }
}

/* ROUNDING */

/* Long division of the magnitude, then half-even on the magnitude and the
   sign put back, which equals floor-based half-even because the rule is
   symmetric. */
static int64_t rhe_reference(int64_t x, int shift)
{
    uint64_t magnitude = x < 0 ? (uint64_t)0 - (uint64_t)x : (uint64_t)x;
    uint64_t quotient = 0;
    uint64_t remainder = 0;
    int bit;
    int round_up;

    if (shift == 0)
        return x;
    for (bit = 63; bit >= 0; bit--) {
        int remainder_carry = (remainder >> 63) & 1;

        remainder = (remainder << 1) | ((magnitude >> bit) & 1u);
        quotient <<= 1;
        if (shift < 64 && (remainder_carry || remainder >= (UINT64_C(1) << shift))) {
            remainder -= UINT64_C(1) << shift;
            quotient |= 1u;
        }
    }
    if (remainder > (UINT64_C(1) << (shift - 1)))
        round_up = 1;
    else if (remainder == (UINT64_C(1) << (shift - 1)))
        round_up = (int)(quotient & 1u);
    else
        round_up = 0;
    quotient += (uint64_t)round_up;
    return x < 0 ? (int64_t)((uint64_t)0 - quotient) : (int64_t)quotient;
}

static void test_rhe(void)
{
    static const struct {
        int64_t x;
        int shift;
        int64_t expected;
    } cases[] = {
        {5, 1, 2},    {7, 1, 4},    {-5, 1, -2},  {-7, 1, -4},  {6, 2, 2},   {-6, 2, -2},
        {10, 2, 2},   {-10, 2, -2}, {11, 2, 3},   {-11, 2, -3}, {1, 1, 0},   {-1, 1, 0},
        {3, 1, 2},    {-3, 1, -2},  {1, 63, 0},   {-1, 63, 0},  {INT64_MIN, 63, -1},
        {INT64_MAX, 63, 1},         {INT64_MIN, 1, INT64_MIN / 2}, {42, 0, 42},
    };
    char text[96];
    unsigned k;
    int trial;

    for (k = 0; k < sizeof(cases) / sizeof(cases[0]); k++) {
        snprintf(text, sizeof(text), "rhe(%lld, %d)", (long long)cases[k].x, cases[k].shift);
        test_check(gq_rhe(cases[k].x, cases[k].shift) == cases[k].expected, text);
        test_check(rhe_reference(cases[k].x, cases[k].shift) == cases[k].expected, "rhe reference case");
    }

    for (trial = 0; trial < 200000; trial++) {
        int shift = (int)(test_random() % 64);
        int64_t x = test_random_bits(1 + (int)(test_random() % 64));

        if (trial & 1) {
            /* force exact and near ties */
            int64_t step = shift ? (int64_t)(UINT64_C(1) << (shift - 1)) : 1;
            x = gq_floor_shift(x, shift) * (shift ? 2 * step : 1) + step + (int64_t)(test_random() % 3) - 1;
            if (shift == 63)
                x = test_random_bits(64);
        }
        snprintf(text, sizeof(text), "rhe(%lld, %d) against long division", (long long)x, shift);
        test_check(gq_rhe(x, shift) == rhe_reference(x, shift), text);
    }
}

static void test_sat(void)
{
    test_check(gq_sat(128, 8) == 127, "sat 128 to 8 bits");
    test_check(gq_sat(-129, 8) == -128, "sat -129 to 8 bits");
    test_check(gq_sat(-128, 8) == -128, "sat -128 to 8 bits");
    test_check(gq_sat(INT64_MAX, 32) == INT32_MAX, "sat max to 32 bits");
    test_check(gq_sat(INT64_MIN, 32) == INT32_MIN, "sat min to 32 bits");
    test_check(gq_sat(70000, 17) == 65535, "sat to 17 bits");
    test_check(gq_wrap16(32768) == -32768, "wrap16 of 32768");
    test_check(gq_wrap16(-32769) == 32767, "wrap16 of -32769");
}

/* REQUANTIZER */

/* rintl rounds half to even in the default mode, and a 64-bit significand
   holds the product exactly. */
static int32_t requant_reference(int64_t acc, int32_t bias, int32_t mult, int shift, int relu)
{
    long double sum = (long double)acc + bias;
    long double value;

    if (sum > 2147483647.0L)
        sum = 2147483647.0L;
    if (sum < -2147483648.0L)
        sum = -2147483648.0L;
    value = rintl(ldexpl(sum * mult, -shift));
    if (value > 127.0L)
        value = 127.0L;
    if (value < -128.0L)
        value = -128.0L;
    if (relu && value < 0.0L)
        value = 0.0L;
    return (int32_t)value;
}

static void test_requant(void)
{
    char text[128];
    int trial;

    test_check(gq_requant(3, 0, 1, 1, 0) == 2, "requant tie 1.5 rounds to 2");
    test_check(gq_requant(5, 0, 1, 1, 0) == 2, "requant tie 2.5 rounds to 2");
    test_check(gq_requant(-3, 0, 1, 1, 0) == -2, "requant tie -1.5 rounds to -2");
    test_check(gq_requant(-5, 0, 1, 1, 0) == -2, "requant tie -2.5 rounds to -2");
    test_check(gq_requant(-5, 0, 1, 1, 1) == 0, "requant relu");
    test_check(gq_requant(255, 0, 1, 1, 0) == 127, "requant 127.5 saturates");
    test_check(gq_requant(-257, 0, 1, 1, 0) == -128, "requant -128.5 saturates");
    test_check(gq_requant(-255, 0, 1, 1, 0) == -128, "requant -127.5 rounds to -128");
    test_check(gq_requant(INT32_MAX, 1, 1, 24, 0) == 127, "requant bias sum saturates");
    test_check(gq_requant(INT32_MIN, -1, -1, 24, 0) == 127, "requant negative sum saturates");
    test_check(gq_requant(INT32_MIN, 0, INT32_MIN, 62, 0) == 1, "requant product 2^62 is exact");
    test_check(gq_requant(INT32_MIN, 0, INT32_MIN, 63, 0) == 0, "requant 0.5 rounds to 0");
    test_check(gq_requant(3 * INT64_C(1) << 40, 0, 1, 30, 0) == 2, "requant wide accumulator saturates");
    test_check(gq_requant(12345, 0, 1, 0, 0) == 127, "requant shift 0");

    for (trial = 0; trial < 200000; trial++) {
        int64_t acc = test_random_bits(1 + (int)(test_random() % 34));
        int32_t bias = (int32_t)test_random_bits(1 + (int)(test_random() % 32));
        int32_t mult = (int32_t)test_random_bits(1 + (int)(test_random() % 32));
        int shift = (int)(test_random() % 64);
        int relu = (int)(test_random() & 1);

        snprintf(text, sizeof(text), "requant(%lld, %d, %d, %d, %d)", (long long)acc, bias, mult, shift, relu);
        test_check(gq_requant(acc, bias, mult, shift, relu) == requant_reference(acc, bias, mult, shift, relu),
                   text);
    }
}

/* FEATURE MAPPING */

static void test_feature_map(void)
{
    char text[128];
    int saturated;
    int trial;

    test_check(gq_feature_map(300, 100, 1, 1, &saturated) == 100 && !saturated, "feature map 200/2");
    test_check(gq_feature_map(300, 100, 1, 0, &saturated) == 127 && saturated, "feature map saturates high");
    test_check(gq_feature_map(-300, 100, 1, 0, &saturated) == -128 && saturated, "feature map saturates low");
    test_check(gq_feature_map(INT32_MIN, INT32_MAX, -32768, 40, &saturated) == 127 && saturated,
               "feature map extreme product");
    test_check(gq_feature_map(5, 0, 1, 1, &saturated) == 2 && !saturated, "feature map tie to even");
    test_check(gq_feature_map(255, 0, 1, 1, &saturated) == 127 && saturated,
               "feature map 127.5 rounds to 128 and saturates");

    for (trial = 0; trial < 100000; trial++) {
        int32_t raw = (int32_t)test_random_bits(1 + (int)(test_random() % 32));
        int32_t offset = (int32_t)test_random_bits(1 + (int)(test_random() % 32));
        int32_t scale = (int32_t)test_random_bits(16);
        int shift = (int)(test_random() % 64);
        long double value = rintl(ldexpl(((long double)raw - offset) * scale, -shift));
        int expected_saturated = value > 127.0L || value < -128.0L;
        int32_t expected = value > 127.0L ? 127 : value < -128.0L ? -128 : (int32_t)value;
        int32_t got = gq_feature_map(raw, offset, scale, shift, &saturated);

        snprintf(text, sizeof(text), "feature map %d %d %d %d", raw, offset, scale, shift);
        test_check(got == expected && saturated == expected_saturated, text);
    }
}

/* CORDIC */

/* Every iteration truncates X and Y by less than one unit (at four times the
   input scale), and later iterations grow that error by at most 1.17, so the
   final vector is off by under 26 units. Against a final X of 4 K |v| this
   bounds the amplitude error by 4.5 LSB and the angle error by 41,200 / |v|
   LSB on top of the table rounding and the residual rotation (3.7 LSB). */
static void test_cordic(void)
{
    double worst_angle = 0.0;
    double worst_amplitude = 0.0;
    double worst_large = 0.0;
    double table_error = 0.0;
    char text[128];
    int trial;
    int k;

    for (k = 0; k < GQ_CORDIC_ITER; k++)
        table_error += fabs(gq_cordic_table[k] - atan(ldexp(1.0, -k)) / (2.0 * M_PI) * 65536.0);

    for (trial = 0; trial < 300000; trial++) {
        int32_t i;
        int32_t q;
        int32_t amplitude;
        int32_t angle;
        double magnitude;
        double angle_error;
        double amplitude_error;

        if (trial < 16) {
            static const int32_t corners[16][2] = {
                {32767, 0},     {-32768, 0},     {0, 32767},      {0, -32768},
                {-32768, -32768}, {32767, 32767}, {-32768, 32767}, {32767, -32768},
                {1, 0},         {-1, 0},         {0, 1},          {0, -1},
                {100, -100},    {-100, 100},     {-1, -1},        {20000, -30000},
            };
            i = corners[trial][0];
            q = corners[trial][1];
        } else {
            int bits = 2 + (int)(test_random() % 15);
            i = (int32_t)test_random_bits(bits);
            q = (int32_t)test_random_bits(bits);
        }
        gq_cordic(i, q, &amplitude, &angle);
        magnitude = hypot((double)i, (double)q);
        if (magnitude < 1.0)
            continue;

        angle_error = angle - atan2((double)q, (double)i) / (2.0 * M_PI) * 65536.0;
        angle_error = fmod(angle_error + 3.0 * 32768.0, 65536.0) - 32768.0;
        amplitude_error = amplitude - (magnitude > 65535.0 ? 65535.0 : magnitude);
        if (fabs(angle_error) > worst_angle)
            worst_angle = fabs(angle_error);
        if (fabs(amplitude_error) > worst_amplitude)
            worst_amplitude = fabs(amplitude_error);
        if (magnitude > 4096.0 && fabs(angle_error) > worst_large)
            worst_large = fabs(angle_error);

        snprintf(text, sizeof(text), "cordic(%d, %d) amplitude %d angle %d", i, q, amplitude, angle);
        test_check(fabs(angle_error) <= 3.7 + 41200.0 / magnitude && fabs(amplitude_error) <= 4.5 + 1e-5 * magnitude,
                   text);
    }
    printf("cordic: table rounding %.2f LSB, worst angle error %.2f LSB (%.2f LSB above magnitude 4096), "
           "worst amplitude error %.2f LSB\n",
           table_error, worst_angle, worst_large, worst_amplitude);
    test_check(table_error < 3.4, "cordic table rounding");

    {
        int32_t amplitude;
        int32_t angle;

        gq_cordic(0, 0, &amplitude, &angle);
        test_check(amplitude == 0, "cordic of zero has zero amplitude");
    }
}

/* SAMPLE VALUES AND WINDOW FEATURES */

static void test_sample_values(void)
{
    struct gq_calibration cal = {40000, 30000, 50000, 1234};
    struct gq_sample_values previous;
    struct gq_sample_values current;
    int16_t iq[6];
    int trial;
    int k;

    for (trial = 0; trial < 20000; trial++) {
        int32_t probe_amplitude;
        int32_t probe_angle;
        int32_t forward_amplitude;
        int32_t forward_angle;
        double e;
        __int128 balance;
        __int128 expected_pd;

        for (k = 0; k < 6; k++)
            iq[k] = (int16_t)test_random_bits(16);
        if (trial == 0)
            iq[0] = iq[1] = -32768;
        cal.kf = (uint32_t)test_random_bits(trial & 2 ? 32 : 17);
        cal.kr = (uint32_t)test_random_bits(trial & 2 ? 32 : 17);
        cal.ku = (uint32_t)test_random_bits(trial & 4 ? 32 : 30);
        cal.phi_ref = (uint16_t)test_random();
        previous.a = (int32_t)(test_random() % 65536);
        previous.e = (int32_t)(test_random() & 0x7FFFFFFF);
        gq_sample_values(&cal, iq, (trial & 1) ? &previous : NULL, &current);

        gq_cordic(iq[0], iq[1], &probe_amplitude, &probe_angle);
        gq_cordic(iq[2], iq[3], &forward_amplitude, &forward_angle);
        e = (double)iq[0] * iq[0] + (double)iq[1] * iq[1];
        if (e > 2147483647.0)
            e = 2147483647.0;
        test_check(current.a == probe_amplitude, "sample amplitude");
        test_check(current.phi == (int32_t)(int16_t)(uint16_t)((probe_angle - forward_angle - (int16_t)cal.phi_ref) & 0xFFFF),
                   "sample phase");
        test_check(current.e == (int32_t)e, "sample energy");
        test_check(current.pf == (int32_t)((double)iq[2] * iq[2] + (double)iq[3] * iq[3] > 2147483647.0
                                               ? 2147483647.0 : (double)iq[2] * iq[2] + (double)iq[3] * iq[3]),
                   "sample forward power");
        if (trial & 1) {
            test_check(current.de == current.e - previous.e, "sample energy step");
            test_check(current.d == previous.a - current.a, "sample decay");
        } else {
            test_check(current.de == 0 && current.d == 0, "sample at a discontinuity");
        }
        /* 128-bit sum, floor division by 2^20 written out */
        balance = (__int128)cal.kf * current.pf - (__int128)cal.kr * current.pr - (__int128)cal.ku * current.de;
        expected_pd = balance / (1 << 20);
        if (balance < 0 && expected_pd * (1 << 20) != balance)
            expected_pd -= 1;
        if (expected_pd > INT32_MAX)
            expected_pd = INT32_MAX;
        if (expected_pd < INT32_MIN)
            expected_pd = INT32_MIN;
        test_check(current.pd == (int32_t)expected_pd, "sample dissipated power");
    }
}

static void test_window_features(void)
{
    struct gq_sample_values samples[8];
    int32_t raw[GQ_N_FEAT];
    int trial;
    int k;

    for (trial = 0; trial < 20000; trial++) {
        double sum_a = 0.0;
        double sum_pf = 0.0;
        double sum_pr = 0.0;
        double sum_pd = 0.0;
        double sum_d = 0.0;
        double peak = -1e30;
        int phase_centre = (int)test_random_bits(16);
        double sum_phase = 0.0;
        double expected_phase;

        for (k = 0; k < 8; k++) {
            samples[k].a = (int32_t)(test_random() % 65536);
            samples[k].phi = gq_wrap16(phase_centre + test_random_bits(trial & 1 ? 16 : 9));
            samples[k].pf = (int32_t)(test_random() & 0x7FFFFFFF);
            samples[k].pr = (int32_t)(test_random() & 0x7FFFFFFF);
            samples[k].pd = (int32_t)test_random_bits(trial & 2 ? 32 : 20);
            samples[k].d = (int32_t)test_random_bits(17);
            sum_a += samples[k].a;
            sum_pf += samples[k].pf;
            sum_pr += samples[k].pr;
            sum_pd += samples[k].pd;
            sum_d += samples[k].d;
            if (samples[k].pd > peak)
                peak = samples[k].pd;
        }
        for (k = 0; k < 8; k++) {
            int difference = (samples[k].phi - samples[0].phi) & 0xFFFF;

            sum_phase += difference >= 32768 ? difference - 65536 : difference;
        }
        expected_phase = samples[0].phi + floor(sum_phase / 8.0);
        gq_window_features(samples, raw);

        test_check(raw[0] == (int32_t)floor(sum_a / 8.0), "mean A");
        test_check(raw[1] == gq_wrap16((int64_t)expected_phase), "mean phi");
        test_check(raw[2] == (int32_t)floor(sum_pf / 8.0), "mean Pf");
        test_check(raw[3] == (int32_t)floor(sum_pr / 8.0), "mean Pr");
        test_check(raw[4] == (int32_t)floor(sum_pd / 8.0), "mean Pd");
        test_check(raw[5] == (int32_t)floor(sum_d / 8.0), "mean D");
        test_check(raw[6] == gq_wrap16((int64_t)samples[7].phi - samples[0].phi), "phi change");
        test_check(raw[7] == (int32_t)peak, "peak Pd");
    }

    /* a phase sitting on half a turn */
    for (k = 0; k < 8; k++) {
        memset(&samples[k], 0, sizeof(samples[k]));
        samples[k].phi = (k & 1) ? 32760 : -32760;
    }
    gq_window_features(samples, raw);
    test_check(raw[1] == -32764 || raw[1] == 32764 || raw[1] == -32768,
               "mean phi across half a turn stays near half a turn");
}

void test_arith(void)
{
    test_crc();
    test_rhe();
    test_sat();
    test_requant();
    test_feature_map();
    test_cordic();
    test_sample_values();
    test_window_features();
}
