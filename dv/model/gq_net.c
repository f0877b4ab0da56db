#include <string.h>

#include "gq_net.h"

/* LAYOUT */

int gq_net_config(struct gq_net_config *config, int n_cav, int n_ch, int n_layers)
{
    int constant_rows;
    int row = 0;
    int l;

    if (n_cav < 1 || n_cav > GQ_MAX_CAV || (n_ch != 16 && n_ch != 32) || n_layers < 4 ||
        n_layers > GQ_MAX_LAYERS)
        return -1;
    memset(config, 0, sizeof(*config));
    config->n_cav = n_cav;
    config->n_ch = n_ch;
    config->n_layers = n_layers;
    config->n_lane = GQ_MAC_N / n_ch;
    config->rf = (1 << (n_layers + 1)) - 1;
    config->bias_rows = (4 * n_ch + GQ_ROW_BYTES - 1) / GQ_ROW_BYTES;
    constant_rows = 2 * config->bias_rows + 1;

    for (l = 0; l < n_layers; l++) {
        config->inputs[l] = l == 0 ? GQ_N_FEAT : n_ch;
        config->slices[l] = (GQ_TAPS * config->inputs[l] + config->n_lane - 1) / config->n_lane;
        config->layer_row[l] = row;
        row += 4 * config->slices[l] + constant_rows;
    }
    config->image_rows = row + 1;
    return 0;
}

static uint8_t *bank_byte(gq_bank_t bank, int row, int byte)
{
    return &bank[row][byte];
}

static int32_t read_le32(const uint8_t *bytes)
{
    return (int32_t)((uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
                     (uint32_t)bytes[3] << 24);
}

static void write_le32(uint8_t *bytes, int32_t value)
{
    uint32_t bits = (uint32_t)value;

    bytes[0] = (uint8_t)bits;
    bytes[1] = (uint8_t)(bits >> 8);
    bytes[2] = (uint8_t)(bits >> 16);
    bytes[3] = (uint8_t)(bits >> 24);
}

/* IMAGE PARSING */

void gq_net_parse(const struct gq_net_config *config, const gq_bank_t bank, struct gq_weights *weights)
{
    int l;
    int j;

    memset(weights, 0, sizeof(*weights));
    for (l = 0; l < config->n_layers; l++) {
        int inputs = GQ_TAPS * config->inputs[l];
        int constant_row = config->layer_row[l] + 4 * config->slices[l];
        int s;
        int o;

        for (s = 0; s < config->slices[l]; s++)
            for (o = 0; o < config->n_ch; o++)
                for (j = 0; j < config->n_lane; j++) {
                    int k = s * config->n_lane + j;
                    int byte = o * config->n_lane + j;

                    if (k < inputs)
                        weights->w[l][o][k] = (int8_t)bank[config->layer_row[l] + 4 * s + byte / GQ_ROW_BYTES]
                                                          [byte % GQ_ROW_BYTES];
                }

        for (o = 0; o < config->n_ch; o++) {
            weights->bias[l][o] = read_le32(&bank[constant_row][0] + 4 * o);
            weights->mult[l][o] = read_le32(&bank[constant_row + config->bias_rows][0] + 4 * o);
            weights->shift[l][o] = bank[constant_row + 2 * config->bias_rows][o] & 63u;
        }
    }

    for (j = 0; j < config->n_ch; j++)
        weights->head[j] = (int8_t)bank[config->image_rows - 1][j];
    weights->head_bias = read_le32(&bank[config->image_rows - 1][32]);
    weights->head_mult = read_le32(&bank[config->image_rows - 1][36]);
    weights->head_shift = bank[config->image_rows - 1][40] & 63u;
}

void gq_net_build(const struct gq_net_config *config, const struct gq_weights *weights, gq_bank_t bank)
{
    int l;
    int o;

    memset(bank, 0, sizeof(gq_bank_t));
    for (l = 0; l < config->n_layers; l++) {
        int inputs = GQ_TAPS * config->inputs[l];
        int constant_row = config->layer_row[l] + 4 * config->slices[l];
        int s;
        int j;

        for (s = 0; s < config->slices[l]; s++)
            for (o = 0; o < config->n_ch; o++)
                for (j = 0; j < config->n_lane; j++) {
                    int k = s * config->n_lane + j;
                    int byte = o * config->n_lane + j;

                    if (k < inputs)
                        *bank_byte(bank, config->layer_row[l] + 4 * s + byte / GQ_ROW_BYTES,
                                   byte % GQ_ROW_BYTES) = (uint8_t)weights->w[l][o][k];
                }

        for (o = 0; o < config->n_ch; o++) {
            write_le32(bank_byte(bank, constant_row + (4 * o) / GQ_ROW_BYTES, (4 * o) % GQ_ROW_BYTES),
                       weights->bias[l][o]);
            write_le32(bank_byte(bank, constant_row + config->bias_rows + (4 * o) / GQ_ROW_BYTES,
                                 (4 * o) % GQ_ROW_BYTES),
                       weights->mult[l][o]);
            bank[constant_row + 2 * config->bias_rows][o] = weights->shift[l][o];
        }
    }

    for (o = 0; o < config->n_ch; o++)
        bank[config->image_rows - 1][o] = (uint8_t)weights->head[o];
    write_le32(&bank[config->image_rows - 1][32], weights->head_bias);
    write_le32(&bank[config->image_rows - 1][36], weights->head_mult);
    bank[config->image_rows - 1][40] = weights->head_shift;
}

/* NETWORK */

int32_t gq_net_eval(const struct gq_net_config *config, const struct gq_weights *weights,
                    struct gq_history *history, uint32_t t, const int8_t features[GQ_N_FEAT],
                    struct gq_activations *activations)
{
    int8_t y[GQ_MAX_CH];
    int64_t head_acc = 0;
    int l;
    int o;

    memcpy(history->x[0][t % GQ_HISTORY_DEPTH], features, GQ_N_FEAT);

    for (l = 0; l < config->n_layers; l++) {
        int8_t v[GQ_MAX_INPUTS];
        int inputs = config->inputs[l];
        uint32_t dilation = 1u << l;
        int tap;
        int i;

        for (tap = 0; tap < GQ_TAPS; tap++) {
            uint32_t u = t - (uint32_t)tap * dilation;
            int before_reset = (uint32_t)tap * dilation > t;

            for (i = 0; i < inputs; i++)
                v[tap * inputs + i] = before_reset ? 0 : history->x[l][u % GQ_HISTORY_DEPTH][i];
        }

        for (o = 0; o < config->n_ch; o++) {
            int64_t acc = 0;
            int k;

            for (k = 0; k < GQ_TAPS * inputs; k++)
                acc += (int64_t)weights->w[l][o][k] * v[k];
            y[o] = (int8_t)gq_requant(acc, weights->bias[l][o], weights->mult[l][o], weights->shift[l][o], 1);
            if (activations) {
                activations->acc[l][o] = (int32_t)acc;
                activations->y[l][o] = y[o];
            }
        }

        if (l + 1 < config->n_layers)
            memcpy(history->x[l + 1][t % GQ_HISTORY_DEPTH], y, (size_t)config->n_ch);
    }

    for (o = 0; o < config->n_ch; o++)
        head_acc += (int64_t)weights->head[o] * y[o];
    if (activations)
        activations->head_acc = (int32_t)head_acc;
    return gq_requant(head_acc, weights->head_bias, weights->head_mult, weights->head_shift, 0);
}

/* DIGEST */

uint32_t gq_net_digest(const struct gq_net_config *config, const gq_bank_t bank, const uint32_t *registers,
                       int count)
{
    uint32_t crc = GQ_CRC_INIT;
    int k;

    crc = gq_crc32_block(crc, &bank[0][0], (unsigned long)config->image_rows * GQ_ROW_BYTES);
    for (k = 0; k < count; k++) {
        int byte;

        for (byte = 0; byte < 4; byte++)
            crc = gq_crc32_byte(crc, (uint8_t)(registers[k] >> (8 * byte)));
    }
    return crc ^ 0xFFFFFFFFu;
}
