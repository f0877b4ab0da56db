#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gq_model.h"
#include "gq_net.h"
#include "test_model.h"

#define CHECK_CAVITIES 2

static int load_image(const char *path, gq_bank_t image)
{
    FILE *file = fopen(path, "r");
    char line[256];
    int words = 0;

    if (!file)
        return -1;
    memset(image, 0, sizeof(gq_bank_t));
    while (fgets(line, sizeof(line), file)) {
        unsigned row;
        unsigned half;
        char hex[80];
        int k;

        if (line[0] == '#')
            continue;
        if (sscanf(line, "%u %u %70s", &row, &half, hex) != 3 || row >= GQ_BANK_ROWS || half > 1 ||
            strlen(hex) != 64) {
            fclose(file);
            return -1;
        }
        for (k = 0; k < 32; k++) {
            unsigned byte;

            if (sscanf(&hex[62 - 2 * k], "%2x", &byte) != 1) {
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

/* Loads the image and registers into the block model and compares its digest
   with the one the generator computed. */
static void check_digest(const char *directory, const char *build, int n_cav, int n_ch, int n_layers,
                         gq_bank_t image)
{
    char path[400];
    char line[600];
    FILE *file;
    unsigned expected = 0;
    int have_expected = 0;
    long long cycle = 10;
    int row;

    gqm_reset(n_cav, n_ch, n_layers, cycle);
    snprintf(path, sizeof(path), "%s/weights_%s.regs", directory, build);
    file = fopen(path, "r");
    test_check(file != NULL, path);
    if (!file)
        return;
    while (fgets(line, sizeof(line), file)) {
        unsigned address;
        unsigned value;

        if (line[0] == '#')
            continue;
        if (sscanf(line, "%x %x", &address, &value) != 2) {
            test_check(0, "register file line");
            break;
        }
        if (address == 0x024) {
            expected = value;
            have_expected = 1;
        } else {
            test_check(gqm_apb_write((int)address, (int)value, cycle += 2) == 0, "register file write");
        }
    }
    fclose(file);
    for (row = 0; row < GQ_BANK_ROWS; row++) {
        int half;

        for (half = 0; half < 2; half++) {
            int data[8];
            int k;

            for (k = 0; k < 8; k++)
                memcpy(&data[k], &image[row][32 * half + 4 * k], 4);
            gqm_bank_write(1, row, half, data);
        }
    }
    snprintf(line, sizeof(line), "digest of %s against the generator's", build);
    test_check(have_expected && (unsigned)gqm_digest(1) == expected, line);
}

static void check_build(const char *directory, const char *build, int n_cav, int n_ch, int n_layers)
{
    static gq_bank_t image;
    static struct gq_weights weights;
    static struct gq_history history[CHECK_CAVITIES];
    struct gq_net_config config;
    char path[400];
    char line[600];
    FILE *file;
    int evaluations = 0;
    int mismatches = 0;

    snprintf(path, sizeof(path), "%s/weights_%s.txt", directory, build);
    gq_net_config(&config, n_cav, n_ch, n_layers);
    snprintf(line, sizeof(line), "weight image %s has every word of IMAGE_ROWS", path);
    test_check(load_image(path, image) == 2 * config.image_rows, line);
    gq_net_parse(&config, (const uint8_t(*)[GQ_ROW_BYTES])image, &weights);
    check_digest(directory, build, n_cav, n_ch, n_layers, image);

    snprintf(path, sizeof(path), "%s/weights_%s.check", directory, build);
    file = fopen(path, "r");
    test_check(file != NULL, path);
    if (!file)
        return;
    memset(history, 0, sizeof(history));
    while (fgets(line, sizeof(line), file)) {
        unsigned long long packed[CHECK_CAVITIES];
        int expected[CHECK_CAVITIES];
        int t;
        int c;

        if (line[0] == '#')
            continue;
        if (sscanf(line, "%d %llx %d %llx %d", &t, &packed[0], &expected[0], &packed[1], &expected[1]) != 5 ||
            t != evaluations) {
            test_check(0, "check file line");
            break;
        }
        for (c = 0; c < CHECK_CAVITIES; c++) {
            int8_t features[GQ_N_FEAT];
            int j;

            for (j = 0; j < GQ_N_FEAT; j++)
                features[j] = (int8_t)(packed[c] >> (8 * j));
            mismatches += gq_net_eval(&config, &weights, &history[c], (uint32_t)t, features, NULL) != expected[c];
        }
        evaluations++;
    }
    fclose(file);
    snprintf(line, sizeof(line), "build %s scores against the generator's integer network (%d evaluations)", build,
             evaluations);
    test_check(evaluations > 100 && mismatches == 0, line);
}

void test_cases(const char *directory)
{
    check_build(directory, "default", 8, 32, 6);
    check_build(directory, "small", 1, 16, 4);
    check_build(directory, "large", 8, 32, 8);
    check_build(directory, "c3_16_8", 3, 16, 8);
    check_build(directory, "c5_32_5", 5, 32, 5);
    check_build(directory, "c2_16_7", 2, 16, 7);
    check_build(directory, "c8_16_6", 8, 16, 6);
    check_build(directory, "c4_32_4", 4, 32, 4);
    check_build(directory, "c6_16_5", 6, 16, 5);
    check_build(directory, "c7_32_7", 7, 32, 7);
}
