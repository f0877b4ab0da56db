#include "gq_arith.h"
#include "gq_dpi.h"

/* ARITHMETIC */

int dpi_requant(long long acc, int bias, int mult, int shift, int relu)
{
    return gq_requant(acc, bias, mult, shift, relu);
}

long long dpi_rhe(long long x, int shift)
{
    return gq_rhe(x, shift);
}

int dpi_sat(long long x, int bits)
{
    return (int)gq_sat(x, bits < 1 ? 1 : bits > 32 ? 32 : bits);
}

void dpi_cordic(int i, int q, int *amp, int *ang)
{
    int32_t amplitude;
    int32_t angle;

    gq_cordic((int16_t)i, (int16_t)q, &amplitude, &angle);
    *amp = amplitude;
    *ang = angle;
}

int dpi_feature_map(long long raw, int off, int scl, int shf, int *saturated)
{
    int flag = 0;
    int q = gq_feature_map((int32_t)raw, off, (int16_t)scl, shf & 63, &flag);

    *saturated = flag;
    return q;
}

int dpi_crc32_update(int crc, int data)
{
    return (int)gq_crc32_byte((uint32_t)crc, (uint8_t)data);
}

/* FEATURE FRONT END */

void dpi_sample_values(const int *iq, int kf, int kr, int ku, int phi_ref, int have_previous,
                       int previous_a, int previous_e, int *values)
{
    struct gq_calibration cal;
    struct gq_sample_values previous;
    struct gq_sample_values out;
    int16_t samples[6];
    int k;

    cal.kf = (uint32_t)kf;
    cal.kr = (uint32_t)kr;
    cal.ku = (uint32_t)ku;
    cal.phi_ref = (uint16_t)phi_ref;
    for (k = 0; k < 6; k++)
        samples[k] = (int16_t)iq[k];
    previous.a = previous_a;
    previous.e = previous_e;
    gq_sample_values(&cal, samples, have_previous ? &previous : 0, &out);

    values[0] = out.a;
    values[1] = out.phi;
    values[2] = out.e;
    values[3] = out.pf;
    values[4] = out.pr;
    values[5] = out.de;
    values[6] = out.pd;
    values[7] = out.d;
}

void dpi_window_features(const int *a, const int *phi, const int *pf, const int *pr,
                         const int *pd, const int *d, int *raw)
{
    struct gq_sample_values samples[8];
    int32_t features[GQ_N_FEAT];
    int k;

    for (k = 0; k < 8; k++) {
        samples[k].a = a[k];
        samples[k].phi = phi[k];
        samples[k].e = 0;
        samples[k].pf = pf[k];
        samples[k].pr = pr[k];
        samples[k].de = 0;
        samples[k].pd = pd[k];
        samples[k].d = d[k];
    }
    gq_window_features(samples, features);
    for (k = 0; k < GQ_N_FEAT; k++)
        raw[k] = features[k];
}
