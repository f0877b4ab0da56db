#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gq_arith.h"
#include "gq_model.h"
#include "gq_net.h"
#include "gqm_regs.h"

#define START_CYCLE 2000 /* after the init pass */
#define MAX_LINE 512

struct options {
    const char *build;
    const char *weights;
    const char *regs;
    const char *calib;
    const char *record;
    int stats;
    int raw;
    int features;
    int quiet;
};

static struct gq_net_config config;
static gq_bank_t image;

/* INPUT FILES */

static int read_weights(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[MAX_LINE];
    int words = 0;

    if (!file) {
        fprintf(stderr, "gq_cli: cannot read %s\n", path);
        return -1;
    }
    memset(image, 0, sizeof(image));
    while (fgets(line, sizeof(line), file)) {
        unsigned row;
        unsigned half;
        char hex[80];
        int k;

        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (sscanf(line, "%u %u %70s", &row, &half, hex) != 3 || row >= GQ_BANK_ROWS || half > 1 ||
            strlen(hex) != 64) {
            fprintf(stderr, "gq_cli: %s: bad line: %s", path, line);
            fclose(file);
            return -1;
        }
        /* most significant digit first, so byte 0 is the last pair */
        for (k = 0; k < 32; k++) {
            unsigned byte;

            if (sscanf(&hex[62 - 2 * k], "%2x", &byte) != 1) {
                fprintf(stderr, "gq_cli: %s: bad hex: %s", path, line);
                fclose(file);
                return -1;
            }
            image[row][32 * half + (unsigned)k] = (uint8_t)byte;
        }
        words++;
    }
    fclose(file);
    return words;
}

/* Lines are "address value" in hex. DIGEST is written last whatever its
   place in the file. */
static int read_regs(const char *path, long long *cycle, uint32_t *digest, int *have_digest)
{
    FILE *file = fopen(path, "r");
    char line[MAX_LINE];

    if (!file) {
        fprintf(stderr, "gq_cli: cannot read %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        unsigned address;
        unsigned value;

        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (sscanf(line, "%x %x", &address, &value) != 2) {
            fprintf(stderr, "gq_cli: %s: bad line: %s", path, line);
            fclose(file);
            return -1;
        }
        if (address == GQ_R_DIGEST) {
            *digest = value;
            *have_digest = 1;
            continue;
        }
        if (gqm_apb_write((int)address, (int)value, *cycle += 2)) {
            fprintf(stderr, "gq_cli: %s: write to 0x%03x refused\n", path, address);
            fclose(file);
            return -1;
        }
    }
    fclose(file);
    return 0;
}

/* The envelope model writes the register values after its own constants. */
static int read_calib(const char *path, long long *cycle)
{
    FILE *file = fopen(path, "r");
    char line[MAX_LINE];

    if (!file) {
        fprintf(stderr, "gq_cli: cannot read %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        int cav;
        double ratio[5];
        unsigned long value[4];
        int k;

        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (sscanf(line, "%d %lf %lf %lf %lf %lf %lu %lu %lu %lu", &cav, &ratio[0], &ratio[1], &ratio[2],
                   &ratio[3], &ratio[4], &value[0], &value[1], &value[2], &value[3]) != 10 ||
            value[0] > 0xFFFFFFFFul || value[1] > 0xFFFFFFFFul || value[2] > 0xFFFFFFFFul || value[3] > 0xFFFFul) {
            fprintf(stderr, "gq_cli: %s: bad line: %s", path, line);
            fclose(file);
            return -1;
        }
        if (cav < 0 || cav >= config.n_cav)
            continue;
        for (k = 0; k < 4; k++)
            gqm_apb_write(GQ_R_CAL0 + 16 * cav + 4 * k, (int)(uint32_t)value[k], *cycle += 2);
    }
    fclose(file);
    return 0;
}

/* STATISTICS */

struct layer_stats {
    long long total;
    long long zero;
    long long saturated;
};

/* raw window features outside the block model, for choosing NORM values */
struct raw_stats {
    double count;
    double sum[GQ_N_FEAT];
    double square[GQ_N_FEAT];
    double low[GQ_N_FEAT];
    double high[GQ_N_FEAT];
};

static struct gq_calibration raw_cal[GQ_MAX_CAV];
static struct gq_sample_values raw_window[GQ_MAX_CAV][8];
static struct gq_sample_values raw_previous[GQ_MAX_CAV];
static int raw_have_previous[GQ_MAX_CAV];

static int print_features;

static void raw_sample(struct raw_stats *raw, int cav, long sample, const int *iq_in)
{
    int16_t iq[6];
    int k;

    for (k = 0; k < 6; k++)
        iq[k] = (int16_t)iq_in[k];
    gq_sample_values(&raw_cal[cav], iq, raw_have_previous[cav] ? &raw_previous[cav] : NULL, &raw_window[cav][sample & 7]);
    raw_previous[cav] = raw_window[cav][sample & 7];
    raw_have_previous[cav] = 1;

    if ((sample & 7) == 7 && sample >= 8) {
        int32_t features[GQ_N_FEAT];
        int j;

        gq_window_features(raw_window[cav], features);
        if (print_features)
            printf("F %ld %d %d %d %d %d %d %d %d %d\n", sample >> 3, cav, features[0], features[1], features[2],
                   features[3], features[4], features[5], features[6], features[7]);
        for (j = 0; j < GQ_N_FEAT; j++) {
            if (raw->count == 0 || features[j] < raw->low[j])
                raw->low[j] = features[j];
            if (raw->count == 0 || features[j] > raw->high[j])
                raw->high[j] = features[j];
            raw->sum[j] += features[j];
            raw->square[j] += (double)features[j] * features[j];
        }
        raw->count++;
    }
}

/* BUILDS */

static const struct {
    const char *name;
    int n_cav;
    int n_ch;
    int n_layers;
} builds[] = {
    {"default", 8, 32, 6}, {"small", 1, 16, 4},   {"large", 8, 32, 8},   {"c3_16_8", 3, 16, 8},
    {"c5_32_5", 5, 32, 5}, {"c2_16_7", 2, 16, 7}, {"c8_16_6", 8, 16, 6}, {"c4_32_4", 4, 32, 4},
    {"c6_16_5", 6, 16, 5}, {"c7_32_7", 7, 32, 7},
};

static int build_sizes(const char *name, int *n_cav, int *n_ch, int *n_layers)
{
    unsigned k;

    for (k = 0; k < sizeof(builds) / sizeof(builds[0]); k++)
        if (!strcmp(name, builds[k].name)) {
            *n_cav = builds[k].n_cav;
            *n_ch = builds[k].n_ch;
            *n_layers = builds[k].n_layers;
            return 0;
        }
    return -1;
}

static void usage(void)
{
    fprintf(stderr, "usage: gq_cli --build NAME --weights FILE [--regs FILE]\n"
                    "              [--calib FILE] [--stats] [--raw] [--features] [--quiet] RECORD\n");
}

static int parse_options(int argc, char **argv, struct options *options)
{
    int i;

    memset(options, 0, sizeof(*options));
    options->build = "default";
    for (i = 1; i < argc; i++) {
        const char *argument = i + 1 < argc ? argv[i + 1] : NULL;

        if (!strcmp(argv[i], "--stats"))
            options->stats = 1;
        else if (!strcmp(argv[i], "--raw"))
            options->raw = 1;
        else if (!strcmp(argv[i], "--features"))
            options->features = options->raw = 1;
        else if (!strcmp(argv[i], "--quiet"))
            options->quiet = 1;
        else if (argv[i][0] == '-' && argv[i][1] == '-' && !argument)
            return -1;
        else if (!strcmp(argv[i], "--build"))
            options->build = argv[++i];
        else if (!strcmp(argv[i], "--weights"))
            options->weights = argv[++i];
        else if (!strcmp(argv[i], "--regs"))
            options->regs = argv[++i];
        else if (!strcmp(argv[i], "--calib"))
            options->calib = argv[++i];
        else if (argv[i][0] == '-')
            return -1;
        else
            options->record = argv[i];
    }
    return options->weights && options->record ? 0 : -1;
}

int main(int argc, char **argv)
{
    static struct gq_history history[GQ_MAX_CAV];
    static struct gq_weights weights;
    struct layer_stats stats[GQ_MAX_LAYERS + 1];
    struct raw_stats raw;
    struct options options;
    long long feature_saturated = 0;
    long long feature_total = 0;
    long long cycle = START_CYCLE;
    uint32_t digest = 0;
    int have_digest = 0;
    int record_cavities;
    long record_samples;
    int cavities;
    int printed = 0;
    int mismatches = 0;
    char line[MAX_LINE];
    FILE *file;
    int n_cav;
    int n_ch;
    int n_layers;
    int words;
    int row;

    if (parse_options(argc, argv, &options)) {
        usage();
        return 2;
    }
    if (build_sizes(options.build, &n_cav, &n_ch, &n_layers)) {
        usage();
        return 2;
    }
    print_features = options.features;
    gq_net_config(&config, n_cav, n_ch, n_layers);
    words = read_weights(options.weights);
    if (words < 0)
        return 2;

    /* configuration, bank 1 and a swap to it */
    gqm_reset(n_cav, n_ch, n_layers, 0);
    if (options.regs && read_regs(options.regs, &cycle, &digest, &have_digest))
        return 2;
    if (options.calib && read_calib(options.calib, &cycle))
        return 2;
    for (row = 0; row < GQ_BANK_ROWS; row++) {
        int half;

        for (half = 0; half < 2; half++) {
            int data[8];
            int k;

            for (k = 0; k < 8; k++) {
                const uint8_t *bytes = &image[row][32 * half + 4 * k];

                data[k] = (int)((uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
                                (uint32_t)bytes[3] << 24);
            }
            gqm_bank_write(1, row, half, data);
        }
    }
    if (have_digest)
        gqm_apb_write(GQ_R_DIGEST, (int)digest, cycle += 2);
    gqm_apb_write(GQ_R_SWAP, 1, cycle += 2);
    gqm_swap_effect(cycle += 2);
    printf("# digest 0x%08x%s\n", (uint32_t)gqm_digest(1),
           have_digest ? ((uint32_t)gqm_digest(1) == digest ? " matches DIGEST" : " differs from DIGEST") : "");
    gq_net_parse(&config, (const uint8_t(*)[GQ_ROW_BYTES])image, &weights);

    /* record */
    file = fopen(options.record, "r");
    if (!file) {
        fprintf(stderr, "gq_cli: cannot read %s\n", options.record);
        return 2;
    }
    do {
        if (!fgets(line, sizeof(line), file)) {
            fprintf(stderr, "gq_cli: %s has no header\n", options.record);
            return 2;
        }
    } while (line[0] == '#');
    if (sscanf(line, "%d %ld", &record_cavities, &record_samples) != 2) {
        fprintf(stderr, "gq_cli: %s: bad header: %s", options.record, line);
        return 2;
    }
    cavities = record_cavities < n_cav ? record_cavities : n_cav;
    printf("# cavities %d\n", cavities);
    for (row = 0; row < cavities; row++) {
        int value[4];
        int mask;
        int k;

        for (k = 0; k < 4; k++)
            gqm_apb_read(GQ_R_CAL0 + 16 * row + 4 * k, cycle += 2, &value[k], &mask);
        raw_cal[row].kf = (uint32_t)value[0];
        raw_cal[row].kr = (uint32_t)value[1];
        raw_cal[row].ku = (uint32_t)value[2];
        raw_cal[row].phi_ref = (uint16_t)value[3];
    }
    gqm_apb_write(GQ_R_CAV_EN, (1 << cavities) - 1, cycle += 2);
    memset(stats, 0, sizeof(stats));
    memset(&raw, 0, sizeof(raw));

    while (fgets(line, sizeof(line), file)) {
        long sample;
        int cav;
        int iq[6];
        long long when;

        if (line[0] == '#')
            continue;
        if (sscanf(line, "%ld %d %d %d %d %d %d %d", &sample, &cav, &iq[0], &iq[1], &iq[2], &iq[3], &iq[4],
                   &iq[5]) != 8) {
            fprintf(stderr, "gq_cli: %s: bad line: %s", options.record, line);
            return 2;
        }
        if (cav >= cavities)
            continue;
        when = cycle + 2 + sample * 333 / 2 + 2 * cav;
        if (options.raw)
            raw_sample(&raw, cav, sample, iq);
        gqm_sample(when, cav, (int)(sample & 0xFFFF), iq[0], iq[1], iq[2], iq[3], iq[4], iq[5]);

        /* print every evaluation that has appeared */
        while (printed < gqm_eval_count()) {
            long long ref_cycle;
            long long features[8];
            int scores[8];
            int valid;
            int flags;
            int c;

            gqm_eval_get(printed, &ref_cycle, &valid, features, scores, &flags);
            if (!options.quiet) {
                printf("E %d %02x", printed, valid);
                for (c = 0; c < n_cav; c++)
                    printf(" %d", scores[c]);
                for (c = 0; c < n_cav; c++)
                    printf(" %016llx", (unsigned long long)features[c]);
                printf("\n");
            }

            /* the network run again outside the block model, for statistics */
            for (c = 0; c < n_cav && options.stats; c++) {
                struct gq_activations activations;
                int8_t vector[GQ_N_FEAT];
                int score;
                int l;
                int j;

                for (j = 0; j < GQ_N_FEAT; j++) {
                    vector[j] = (int8_t)(features[c] >> (8 * j));
                    if (c < cavities && ((valid >> c) & 1)) {
                        feature_total++;
                        feature_saturated += vector[j] == 127 || vector[j] == -128;
                    }
                }
                score = gq_net_eval(&config, &weights, &history[c], (uint32_t)printed, vector, &activations);
                mismatches += score != scores[c];
                if (c >= cavities)
                    continue;
                for (l = 0; l < n_layers; l++)
                    for (j = 0; j < n_ch; j++) {
                        stats[l].total++;
                        stats[l].zero += activations.y[l][j] == 0;
                        stats[l].saturated += activations.y[l][j] == 127;
                    }
                stats[n_layers].total++;
                stats[n_layers].zero += score == 0;
                stats[n_layers].saturated += score == 127 || score == -128;
            }
            printed++;
        }
    }
    fclose(file);

    if (options.stats) {
        int l;

        printf("# evaluations %d, cavities %d, features saturated %.4f\n", printed, cavities,
               feature_total ? (double)feature_saturated / (double)feature_total : 0.0);
        for (l = 0; l <= n_layers; l++)
            printf("# %s %d: zero %.4f saturated %.4f\n", l < n_layers ? "layer" : "head", l,
                   stats[l].total ? (double)stats[l].zero / (double)stats[l].total : 0.0,
                   stats[l].total ? (double)stats[l].saturated / (double)stats[l].total : 0.0);
    }
    if (options.raw && raw.count > 0) {
        int j;

        for (j = 0; j < GQ_N_FEAT; j++) {
            double mean = raw.sum[j] / raw.count;

            printf("# raw %d: low %.0f mean %.1f rms %.1f high %.0f\n", j, raw.low[j], mean,
                   sqrt(raw.square[j] / raw.count - mean * mean), raw.high[j]);
        }
    }
    if (mismatches) {
        fprintf(stderr, "gq_cli: %d scores differ between the block model and the network\n", mismatches);
        return 1;
    }
    if (gqm_error()[0]) {
        fprintf(stderr, "gq_cli: %s\n", gqm_error());
        return 1;
    }
    return 0;
}
