#ifndef GQ_DPI_H
#define GQ_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

int dpi_requant(long long acc, int bias, int mult, int shift, int relu);
long long dpi_rhe(long long x, int shift);
int dpi_sat(long long x, int bits);
void dpi_cordic(int i, int q, int *amp, int *ang);
int dpi_feature_map(long long raw, int off, int scl, int shf, int *saturated);
int dpi_crc32_update(int crc, int data);
void dpi_sample_values(const int *iq, int kf, int kr, int ku, int phi_ref, int have_previous,
                       int previous_a, int previous_e, int *values);
void dpi_window_features(const int *a, const int *phi, const int *pf, const int *pr,
                         const int *pd, const int *d, int *raw);

#ifdef __cplusplus
}
#endif

#endif
