#ifndef GQ_NET_H
#define GQ_NET_H

#include <stdint.h>

#include "gq_arith.h"

#define GQ_HISTORY_DEPTH 512 /* power of two above 2 * 2^(GQ_MAX_LAYERS-1) */
#define GQ_MAX_INPUTS (GQ_TAPS * GQ_MAX_CH)

struct gq_net_config {
    int n_cav;
    int n_ch;
    int n_layers;
    int n_lane;
    int rf;
    int bias_rows;
    int image_rows;
    int layer_row[GQ_MAX_LAYERS];
    int slices[GQ_MAX_LAYERS];
    int inputs[GQ_MAX_LAYERS]; /* Cin */
};

struct gq_weights {
    int8_t w[GQ_MAX_LAYERS][GQ_MAX_CH][GQ_MAX_INPUTS];
    int32_t bias[GQ_MAX_LAYERS][GQ_MAX_CH];
    int32_t mult[GQ_MAX_LAYERS][GQ_MAX_CH];
    uint8_t shift[GQ_MAX_LAYERS][GQ_MAX_CH];
    int8_t head[GQ_MAX_CH];
    int32_t head_bias;
    int32_t head_mult;
    uint8_t head_shift;
};

/* one cavity's layer inputs, x_l[u] at [l][u % GQ_HISTORY_DEPTH] */
struct gq_history {
    int8_t x[GQ_MAX_LAYERS][GQ_HISTORY_DEPTH][GQ_MAX_CH];
};

/* activations of one evaluation, for statistics */
struct gq_activations {
    int8_t y[GQ_MAX_LAYERS][GQ_MAX_CH];
    int32_t acc[GQ_MAX_LAYERS][GQ_MAX_CH];
    int32_t head_acc;
};

typedef uint8_t gq_bank_t[GQ_BANK_ROWS][GQ_ROW_BYTES];

int gq_net_config(struct gq_net_config *config, int n_cav, int n_ch, int n_layers);
void gq_net_parse(const struct gq_net_config *config, const gq_bank_t bank, struct gq_weights *weights);
void gq_net_build(const struct gq_net_config *config, const struct gq_weights *weights, gq_bank_t bank);
int32_t gq_net_eval(const struct gq_net_config *config, const struct gq_weights *weights,
                    struct gq_history *history, uint32_t t, const int8_t features[GQ_N_FEAT],
                    struct gq_activations *activations);
uint32_t gq_net_digest(const struct gq_net_config *config, const gq_bank_t bank, const uint32_t *registers,
                       int count);

#endif
