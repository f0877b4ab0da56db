#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gq_arith.h"
#include "gq_model.h"
#include "gq_net.h"
#include "gqm_regs.h"
#include "test_model.h"

#define SAMPLE_CYCLES 166 /* 2 MS/s at 333 MHz, rounded down */

static long long now;
static char text[200];

/* BUS HELPERS */

static int apb(int addr, uint32_t data)
{
    now += 2;
    return gqm_apb_write(addr, (int)data, now);
}

static uint32_t apb_read(int addr)
{
    int data;
    int mask;

    now += 2;
    gqm_apb_read(addr, now, &data, &mask);
    return (uint32_t)data;
}

static uint32_t read_at(int addr, long long cycle)
{
    int data;
    int mask;

    now = cycle;
    gqm_apb_read(addr, cycle, &data, &mask);
    return (uint32_t)data;
}

static void write_at(int addr, uint32_t data, long long cycle)
{
    now = cycle;
    gqm_apb_write(addr, (int)data, cycle);
}

static void load_bank(int bank, gq_bank_t image, int rows)
{
    int row;
    int half;
    int k;

    for (row = 0; row < rows; row++)
        for (half = 0; half < 2; half++) {
            apb(GQ_R_BANK_ADDR, (uint32_t)(bank << GQ_BANK_ADDR_BANK | row << GQ_BANK_ADDR_ROW_LSB | half));
            for (k = 0; k < 8; k++) {
                const uint8_t *bytes = &image[row][32 * half + 4 * k];

                apb(GQ_R_BANK_DATA0 + 4 * k, (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 |
                                                  (uint32_t)bytes[2] << 16 | (uint32_t)bytes[3] << 24);
            }
            test_check(apb(GQ_R_BANK_CMD, 1) == 0, "bank port write to the inactive bank");
        }
}

static void advance(long long cycle)
{
    now = cycle;
    gqm_advance(cycle);
}

/* The Latency table covers the shipped builds only, so the two-cavity builds of these cases get
   short figures of their own. An evaluation then ends within the 150 cycles that follow the
   closing samples of a window. */
static void reset_two_cavities(int n_ch, int n_layers, long long cycle)
{
    gqm_reset(2, n_ch, n_layers, cycle);
    gqm_latency(100, n_ch == 16 ? 555 : 599, n_ch == 16 ? 41 : 85);
}

/* Lets the latest evaluation end, so that its refill step is taken. */
static void let_end(void)
{
    long long end = gqm_eval_end(gqm_eval_count() - 1);

    advance(end >= now ? end + 1 : now);
}

static void authorized_clear(uint32_t mask)
{
    apb(GQ_R_CLEAR_KEY, 0xC1EA5AFEu);
    apb(GQ_R_CLEAR_MASK, mask);
}

/* WEIGHTS */

static void random_weights(const struct gq_net_config *config, struct gq_weights *weights)
{
    int l;
    int o;
    int k;

    memset(weights, 0, sizeof(*weights));
    for (l = 0; l < config->n_layers; l++)
        for (o = 0; o < config->n_ch; o++) {
            for (k = 0; k < GQ_TAPS * config->inputs[l]; k++)
                weights->w[l][o][k] = (int8_t)test_random_bits(5);
            weights->bias[l][o] = (int32_t)test_random_bits(10);
            weights->mult[l][o] = 1 << 14 | (int32_t)(test_random() & 0x3FFF);
            weights->shift[l][o] = (uint8_t)(l == 0 ? 20 : 21);
        }
    for (o = 0; o < config->n_ch; o++)
        weights->head[o] = (int8_t)test_random_bits(6);
    weights->head_bias = (int32_t)test_random_bits(8);
    weights->head_mult = 1 << 15;
    weights->head_shift = 22;
}

/* Direct convolution over the whole input sequence, kept separate from the
   model's ring buffers and its image layout. */
struct direct_network {
    int count;
    int8_t (*x)[GQ_MAX_LAYERS + 1][GQ_MAX_CH];
};

static int direct_eval(const struct gq_net_config *config, const struct gq_weights *weights,
                       struct direct_network *network, const int8_t features[GQ_N_FEAT])
{
    int t = network->count++;
    int l;
    int o;
    long long head = 0;

    memset(network->x[t], 0, sizeof(network->x[t]));
    memcpy(network->x[t][0], features, GQ_N_FEAT);
    for (l = 0; l < config->n_layers; l++) {
        int inputs = l == 0 ? GQ_N_FEAT : config->n_ch;
        int dilation = 1 << l;

        for (o = 0; o < config->n_ch; o++) {
            long long acc = 0;
            int tap;
            int i;

            for (tap = 0; tap < 3; tap++) {
                int u = t - tap * dilation;

                for (i = 0; i < inputs; i++)
                    acc += u < 0 ? 0 : weights->w[l][o][tap * inputs + i] * network->x[u][l][i];
            }
            network->x[t][l + 1][o] = (int8_t)gq_requant(acc, weights->bias[l][o], weights->mult[l][o],
                                                         weights->shift[l][o], 1);
        }
    }
    for (o = 0; o < config->n_ch; o++)
        head += weights->head[o] * network->x[t][config->n_layers][o];
    return gq_requant(head, weights->head_bias, weights->head_mult, weights->head_shift, 0);
}

/* LAYOUT */

static void test_layout(void)
{
    static const int builds[3][6] = {
        {8, 32, 6, 283, 17, 53},
        {1, 16, 4, 57, 11, 15},
        {8, 32, 8, 389, 17, 53},
    };
    struct gq_net_config config;
    int b;

    for (b = 0; b < 3; b++) {
        gq_net_config(&config, builds[b][0], builds[b][1], builds[b][2]);
        snprintf(text, sizeof(text), "layout of build %d/%d/%d", builds[b][0], builds[b][1], builds[b][2]);
        test_check(config.image_rows == builds[b][3] && config.layer_row[1] == builds[b][4] &&
                       config.layer_row[2] - config.layer_row[1] == builds[b][5],
                   text);
    }
}

/* NETWORK */

static void test_network(int n_cav, int n_ch, int n_layers)
{
    static struct gq_weights weights;
    static struct gq_weights parsed;
    static gq_bank_t image;
    struct gq_net_config config;
    struct gq_history *history = (struct gq_history *)calloc(1, sizeof(*history));
    struct direct_network network;
    int nonzero = 0;
    int mismatches = 0;
    int t;

    gq_net_config(&config, n_cav, n_ch, n_layers);
    network.count = 0;
    network.x = calloc(700, sizeof(*network.x));
    random_weights(&config, &weights);
    gq_net_build(&config, &weights, image);
    gq_net_parse(&config, (const uint8_t(*)[GQ_ROW_BYTES])image, &parsed);
    test_check(memcmp(&weights, &parsed, sizeof(weights)) == 0, "bank image parses back to its weights");

    for (t = 0; t < 700; t++) {
        int8_t features[GQ_N_FEAT];
        int j;
        int expected;
        int got;

        for (j = 0; j < GQ_N_FEAT; j++)
            features[j] = (int8_t)test_random_bits(8);
        if (t % 97 < 5)
            memset(features, 0, sizeof(features));
        expected = direct_eval(&config, &weights, &network, features);
        got = gq_net_eval(&config, &parsed, history, (uint32_t)t, features, NULL);
        mismatches += expected != got;
        nonzero += got != 0;
    }
    snprintf(text, sizeof(text), "network %d/%d/%d against direct convolution", n_cav, n_ch, n_layers);
    test_check(mismatches == 0, text);
    test_check(nonzero > 100, "network test scores are not all zero");
    free(network.x);
    free(history);
}

/* RESET AND REGISTERS */

static void test_registers(void)
{
    int data;
    int mask;

    now = 100;
    gqm_reset(8, 32, 6, now);
    test_check(apb_read(GQ_R_ID) == 0x47514453u, "ID");
    test_check(apb_read(GQ_R_BUILD) == 0x01062008u, "BUILD");
    test_check(apb_read(GQ_R_STALE_LIMIT) == 400 && apb_read(GQ_R_SKEW_LIMIT) == 192 &&
                   apb_read(GQ_R_DEADLINE) == 784,
               "limit reset values");
    test_check(apb_read(GQ_R_TRIP_HI) == 0x7F && apb_read(GQ_R_TRIP_LO) == 0x7F && apb_read(GQ_R_PERSIST) == 4,
               "threshold reset values");
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0xFF, "every trip latch set by reset");
    test_check(apb_read(GQ_R_DISARM_CAUSE) == 1, "reset cause");
    test_check(apb_read(GQ_R_NORM0 + 4) == 1 && apb_read(GQ_R_BS0 + 8) == 0x7FFFFFFFu, "calibration reset values");
    test_check(apb_read(GQ_R_PM_POST) == 64, "PM_POST reset value");
    test_check(gqm_apb_read(0x0C0, now, &data, &mask) == 1 && data == 0, "unused offset reads 0 with pslverr");
    test_check(gqm_apb_write(0x88C, 5, now) == 1, "unused BS offset");
    test_check(apb(GQ_R_SCRATCH, 0x12345678u) == 0 && apb_read(GQ_R_SCRATCH) == 0x12345678u, "SCRATCH");
    test_check(apb(GQ_R_NORM0 + 4, 0xFFFFFFFFu) == 0 && apb_read(GQ_R_NORM0 + 4) == 0x003FFFFFu, "NORM_SCL fields");
    test_check(apb_read(GQ_R_DISARM_CAUSE) == 3, "protected write sets PROT");
    apb(GQ_R_DISARM_CAUSE, 1);
    test_check(apb_read(GQ_R_DISARM_CAUSE) == 2, "DISARM_CAUSE is W1C");

    gqm_reset(1, 16, 4, now);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x1, "TRIP_STATUS beyond N_CAV reads 0");
    test_check(gqm_apb_read(GQ_R_FAULT_CAV0 + 4, now, &data, &mask) == 1, "FAULT_CAV of a missing cavity");
    test_check(gqm_apb_write(GQ_R_NORM0 + 64, 5, now) == 1, "NORM of a missing cavity");
    test_check(apb_read(GQ_R_DISARM_CAUSE) == 1, "refused NORM write is not a protected write");
    test_check(apb(GQ_R_BANK_CMD, 1) == 1 && apb_read(GQ_R_DISARM_CAUSE) == 3,
               "write to the active bank is refused and protected");
    test_check(apb_read(GQ_R_BANK_STATUS) == 1, "BANK_STATUS records the refusal");
    test_check(apb(GQ_R_BANK_CMD, 3) == 1, "bank command with both bits");
}

/* STREAM */

struct source {
    int16_t iq[GQ_MAX_CAV][6];
    uint16_t seq;
};

static void next_iq(struct source *source, int cav)
{
    int k;

    for (k = 0; k < 6; k++)
        source->iq[cav][k] = (int16_t)(k < 2 ? 12000 + test_random_bits(10) : 4000 + test_random_bits(9));
}

/* Sends one window, every cavity in mask per sample period, and returns the
   cycle of the last closing sample. skip_cav and skip_sample drop one sample. */
static long long send_window(struct source *source, uint32_t mask, int skip_cav, int skip_sample)
{
    long long last = now;
    int k;
    int c;

    for (k = 0; k < 8; k++) {
        for (c = 0; c < GQ_MAX_CAV; c++) {
            if (!((mask >> c) & 1))
                continue;
            now += 2;
            if (c == skip_cav && k == skip_sample)
                continue;
            next_iq(source, c);
            gqm_sample(now, c, source->seq, source->iq[c][0], source->iq[c][1], source->iq[c][2],
                       source->iq[c][3], source->iq[c][4], source->iq[c][5]);
            last = now;
        }
        source->seq++;
        now += SAMPLE_CYCLES - 16;
    }
    return last;
}

static void test_stream(void)
{
    struct source source;
    long long ref;
    long long ref_cycle;
    long long features[8];
    int scores[8];
    int valid;
    int flags;
    int before;
    int data;
    int mask;

    now = 0;
    memset(&source, 0, sizeof(source));
    gqm_reset(8, 32, 6, now);
    apb(GQ_R_CAV_EN, 0x0F);

    /* cavities wait for seq[2:0] = 0 */
    source.seq = 5;
    now += 10;
    gqm_sample(now, 0, 5, 1, 1, 1, 1, 1, 1);
    source.seq = 8;
    test_check(gqm_eval_count() == 0, "no trigger from a waiting cavity");
    ref = send_window(&source, 0x0F, -1, -1);
    test_check(gqm_eval_count() == 1, "one trigger per window");
    gqm_eval_get(0, &ref_cycle, &valid, features, scores, &flags);
    test_check(ref_cycle == ref && valid == 0x0F, "trigger at the last closing sample, four valid windows");
    test_check(apb_read(GQ_R_DROPPED) == 0, "nothing dropped");
    gqm_sample(now += 2, 5, 100, 1, 1, 1, 1, 1, 1);
    test_check(apb_read(GQ_R_DROPPED) == 1, "disabled cavity's sample dropped");

    /* gap: cavity 2 misses sample 3, so its window is invalid and it waits */
    before = (int)apb_read(GQ_R_FAULT_GAP);
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    send_window(&source, 0x0F, 2, 3);
    test_check(apb_read(GQ_R_FAULT_GAP) == (uint32_t)before + 1, "gap counted");
    test_check(apb_read(GQ_R_FAULT_CAUSE0 + 8) == 1 && apb_read(GQ_R_FAULT_CAV0 + 8) == 1, "gap cause of cavity 2");
    test_check((apb_read(GQ_R_DISARM_CAUSE) & (1u << GQ_CAUSE_STREAM_BIT)) != 0, "gap disarms");
    test_check((apb_read(GQ_R_IRQ_STATUS) & 2u) != 0, "IRQ_STATUS.STREAM");
    gqm_eval_get(1, &ref_cycle, &valid, features, scores, &flags);
    test_check(valid == 0x0B && features[2] == 0, "faulted cavity evaluates zero features");
    test_check(gqm_refill(2) == 0 && gqm_refill(0) == 1, "refill step of the gap window not yet taken");
    send_window(&source, 0x0F, -1, -1);
    test_check(gqm_refill(2) == 0 && gqm_refill(0) == 2, "refill counts after the gap window");
    gqm_eval_get(2, &ref_cycle, &valid, features, scores, &flags);
    test_check(valid == 0x0F, "cavity resynchronizes on the next window");

    /* order: cavity 1 repeats a number */
    before = (int)apb_read(GQ_R_FAULT_ORDER);
    source.seq--;
    gqm_sample(now += 2, 1, source.seq, 1, 1, 1, 1, 1, 1);
    source.seq++;
    test_check(apb_read(GQ_R_FAULT_ORDER) == (uint32_t)before + 1 && (apb_read(GQ_R_FAULT_CAUSE0 + 4) & 2u),
               "repeated number is an order fault");
    send_window(&source, 0x0F, -1, -1);
    gqm_eval_get(3, &ref_cycle, &valid, features, scores, &flags);
    test_check(valid == 0x0F, "cavity 1 resynchronizes");

    /* stale mid-window: cavity 3 stops after sample 2 */
    {
        long long last3 = 0;
        int k;
        int c;

        before = (int)apb_read(GQ_R_FAULT_STALE);
        for (k = 0; k < 3; k++) {
            for (c = 0; c < 4; c++) {
                now += 2;
                gqm_sample(now, c, source.seq, 1000, 10, 1000, 0, 10, 10);
                if (c == 3)
                    last3 = now;
            }
            source.seq++;
            now += 50;
        }
        /* the other cavities go on alone */
        for (; k < 8; k++) {
            static const int offsets[5] = {100, 250, 450, 600, 750};

            if (k == 5) {
                now = last3 + 401;
                test_check(gqm_apb_read(GQ_R_FAULT_STALE, now, &data, &mask) == 0 && (uint32_t)data == (uint32_t)before,
                           "no stale fault before STALE_LIMIT");
                now = last3 + 402;
                test_check(gqm_apb_read(GQ_R_FAULT_STALE, now, &data, &mask) == 0 &&
                               (uint32_t)data == (uint32_t)before + 1,
                           "stale fault at STALE_LIMIT");
                test_check(apb_read(GQ_R_FAULT_CAUSE0 + 12) & 4u, "stale cause of cavity 3");
            }
            now = last3 + offsets[k - 3];
            for (c = 0; c < 3; c++)
                gqm_sample(now += 2, c, source.seq, 1000, 10, 1000, 0, 10, 10);
            source.seq++;
        }
        gqm_eval_get(4, &ref_cycle, &valid, features, scores, &flags);
        test_check(gqm_eval_count() == 5 && valid == 0x07, "trigger without the stale cavity");
    }

    /* skew: cavity 1 closes too late, so the trigger comes at SKEW_LIMIT */
    {
        long long first_close = 0;
        int k;
        int c;

        for (k = 0; k < 8; k++) {
            for (c = 0; c < 4; c++) {
                now += 2;
                if (c == 1 && k == 7)
                    continue;
                gqm_sample(now, c, source.seq, 1000, 10, 1000, 0, 10, 10);
                if (k == 7 && c == 0)
                    first_close = now;
            }
            source.seq++;
            now += 30;
        }
        test_check(gqm_eval_count() == 5, "no trigger while cavity 1 is expected");
        before = (int)apb_read(GQ_R_FAULT_STALE);
        advance(first_close + 300);
        gqm_eval_get(5, &ref_cycle, &valid, features, scores, &flags);
        test_check(gqm_eval_count() == 6 && ref_cycle == first_close + 192, "skew trigger at SKEW_LIMIT");
        test_check(valid == 0x0D && apb_read(GQ_R_FAULT_STALE) == (uint32_t)before + 1, "skewed cavity is stale");
        gqm_sample(now += 2, 1, (uint16_t)(source.seq - 1), 1000, 10, 1000, 0, 10, 10);
        test_check(gqm_eval_count() == 6 && apb_read(GQ_R_FAULT_STALE) == (uint32_t)before + 1,
                   "late closing sample of a waiting cavity raises nothing");
    }

    /* counter clear and increment at one edge, which ends the cycle after the fault */
    {
        int k;

        for (k = 0; k < 3; k++)
            gqm_sample(now += 2, 0, source.seq + k, 1000, 10, 1000, 0, 10, 10);
        advance(now + 400);
        now++;
        gqm_apb_write(GQ_R_FAULT_STALE, 0, now);
        gqm_apb_write(GQ_R_FAULT_CAUSE0, 4, now);
        test_check(apb_read(GQ_R_FAULT_STALE) == 1, "counter increment and clear at one edge reads 1");
        test_check(apb_read(GQ_R_FAULT_CAUSE0) & 4u, "cause event and W1C at one edge stays set");
    }

    /* framing */
    gqm_frame_fault(now += 2);
    test_check(apb_read(GQ_R_MODULE_FAULT) == 1 && apb_read(GQ_R_FAULT_FRAME) == 1, "framing fault");
    gqm_sample(now += 2, 9, 0, 0, 0, 0, 0, 0, 0);
    test_check(apb_read(GQ_R_FAULT_FRAME) == 2, "cavity index out of range is a framing fault");

    test_check(gqm_error()[0] == 0, "no API misuse in the stream test");
}

/* FEATURES AND SCORES END TO END */

static void test_end_to_end(void)
{
    static struct gq_weights weights;
    static gq_bank_t image;
    struct gq_net_config config;
    struct direct_network network[GQ_MAX_CAV];
    struct source source;
    struct gq_sample_values values[GQ_MAX_CAV][8];
    struct gq_sample_values previous[GQ_MAX_CAV];
    int have_previous[GQ_MAX_CAV];
    static const int norm_shift[GQ_N_FEAT] = {4, 1, 24, 20, 14, 1, 1, 14};
    int feature_errors = 0;
    int score_errors = 0;
    int window;
    int c;

    now = 0;
    gqm_reset(8, 32, 6, now);
    gq_net_config(&config, 8, 32, 6);
    random_weights(&config, &weights);
    gq_net_build(&config, &weights, image);
    load_bank(1, image, config.image_rows);
    apb(GQ_R_SWAP, 1);
    gqm_swap_effect(now += 2);
    test_check(apb_read(GQ_R_ARM_STATUS) == (1u << 1 | 1u << 16 | 0x02u << 8), "bank-changing swap outcome");

    for (c = 0; c < 8; c++) {
        int j;

        network[c].count = 0;
        network[c].x = calloc(40, sizeof(*network[c].x));
        for (j = 0; j < GQ_N_FEAT; j++) {
            apb(GQ_R_NORM0 + 64 * c + 8 * j, 0);
            apb(GQ_R_NORM0 + 64 * c + 8 * j + 4, 1u << 16 | 1u);
        }
        apb(GQ_R_NORM0 + 64 * c + 0, 12000);
        apb(GQ_R_NORM0 + 64 * c + 4, 4u << 16 | 1u);
        apb(GQ_R_NORM0 + 64 * c + 2 * 8 + 4, 24u << 16 | 1u);
        apb(GQ_R_NORM0 + 64 * c + 3 * 8 + 4, 20u << 16 | 1u);
        apb(GQ_R_NORM0 + 64 * c + 4 * 8 + 4, 14u << 16 | 1u);
        apb(GQ_R_NORM0 + 64 * c + 7 * 8 + 4, 14u << 16 | 1u);
        apb(GQ_R_CAL0 + 16 * c, 0x8000u);
        apb(GQ_R_CAL0 + 16 * c + 4, 0x8000u);
        apb(GQ_R_CAL0 + 16 * c + 8, 0x100u);
        apb(GQ_R_CAL0 + 16 * c + 12, (uint32_t)(c * 1000));
        have_previous[c] = 0;
    }
    apb(GQ_R_CAV_EN, 0xFF);

    memset(&source, 0, sizeof(source));
    source.seq = 0xFFF0; /* the sequence number wraps within the run */
    for (window = 0; window < 30; window++) {
        long long ref_cycle;
        long long features[8];
        int scores[8];
        int valid;
        int flags;
        int k;

        for (k = 0; k < 8; k++) {
            for (c = 0; c < 8; c++) {
                struct gq_calibration cal = {0x8000, 0x8000, 0x100, (uint16_t)(c * 1000)};

                now += 2;
                next_iq(&source, c);
                gqm_sample(now, c, source.seq, source.iq[c][0], source.iq[c][1], source.iq[c][2], source.iq[c][3],
                           source.iq[c][4], source.iq[c][5]);
                gq_sample_values(&cal, source.iq[c], have_previous[c] ? &previous[c] : NULL, &values[c][k]);
                previous[c] = values[c][k];
                have_previous[c] = 1;
            }
            source.seq++;
            now += SAMPLE_CYCLES - 16;
        }
        if (gqm_eval_get(window, &ref_cycle, &valid, features, scores, &flags) != 0) {
            test_check(0, "evaluation missing in the end-to-end test");
            break;
        }
        test_check(valid == 0xFF, "every window valid");
        for (c = 0; c < 8; c++) {
            int32_t raw[GQ_N_FEAT];
            int8_t expected[GQ_N_FEAT];
            uint64_t packed = 0;
            int j;

            gq_window_features(values[c], raw);
            for (j = 0; j < GQ_N_FEAT; j++) {
                expected[j] = (int8_t)gq_feature_map(raw[j], j == 0 ? 12000 : 0, 1, norm_shift[j], NULL);
                packed |= (uint64_t)(uint8_t)expected[j] << (8 * j);
            }
            feature_errors += (uint64_t)features[c] != packed;
            score_errors += scores[c] != direct_eval(&config, &weights, &network[c], expected);
        }
    }
    test_check(feature_errors == 0, "features match the per-sample reference");
    test_check(score_errors == 0, "scores match the direct network");
    let_end();
    test_check(gqm_refill(3) == 30, "refill counts valid windows");
    for (c = 0; c < 8; c++)
        free(network[c].x);
    test_check(gqm_error()[0] == 0, "no API misuse in the end-to-end test");
}

/* ARMING, DECISION AND TRIPS */

static uint32_t reference_digest(const gq_bank_t image, int rows, int n_cav)
{
    static uint8_t bytes[GQ_BANK_ROWS * GQ_ROW_BYTES + 4 * (23 * GQ_MAX_CAV + 3)];
    unsigned length = 0;
    int c;
    int j;

    memcpy(bytes, image, (size_t)rows * GQ_ROW_BYTES);
    length = (unsigned)rows * GQ_ROW_BYTES;
    for (c = 0; c < n_cav; c++)
        for (j = 0; j < 16; j++) {
            uint32_t value = apb_read(GQ_R_NORM0 + 64 * c + 4 * j);

            memcpy(&bytes[length], &value, 4); /* little-endian host */
            length += 4;
        }
    for (c = 0; c < n_cav; c++)
        for (j = 0; j < 4; j++) {
            uint32_t value = apb_read(GQ_R_CAL0 + 16 * c + 4 * j);

            memcpy(&bytes[length], &value, 4);
            length += 4;
        }
    for (c = 0; c < n_cav; c++)
        for (j = 0; j < 3; j++) {
            uint32_t value = apb_read(GQ_R_BS0 + 16 * c + 4 * j);

            memcpy(&bytes[length], &value, 4);
            length += 4;
        }
    for (j = 0; j < 3; j++) {
        uint32_t value = apb_read(GQ_R_TRIP_HI + 4 * j);

        memcpy(&bytes[length], &value, 4);
        length += 4;
    }
    return crc_reference(bytes, length);
}

static void feed_windows(struct source *source, uint32_t mask, int count)
{
    int w;

    for (w = 0; w < count; w++)
        send_window(source, mask, -1, -1);
}

static void test_arming(void)
{
    static gq_bank_t image;
    static struct gq_weights weights;
    struct gq_net_config config;
    struct source source;
    uint32_t digest;
    int rec[5];
    long long cycle;
    long long accepted;
    int first;
    int c;

    /* constant score 50 from a head bias alone */
    now = 0;
    reset_two_cavities(16, 4, now);
    gq_net_config(&config, 2, 16, 4);
    memset(&weights, 0, sizeof(weights));
    weights.head_bias = 50;
    weights.head_mult = 1;
    gq_net_build(&config, &weights, image);
    load_bank(1, image, config.image_rows);

    apb(GQ_R_CAL0 + 8, 77);
    apb(GQ_R_TRIP_HI, 40);
    apb(GQ_R_TRIP_LO, 30);
    apb(GQ_R_PERSIST, 3);
    apb(GQ_R_CAV_EN, 0x3);
    digest = reference_digest(image, config.image_rows, 2);
    test_check((uint32_t)gqm_digest(1) == digest, "digest against an independent CRC of the image and registers");
    apb(GQ_R_DIGEST, digest);
    test_check((uint32_t)gqm_digest(1) == digest, "DIGEST is not in its own digest");

    apb(GQ_R_SWAP, 1);
    test_check((apb_read(GQ_R_ARM_STATUS) & 0x24u) == 0x24u, "swap pending to bank 1");
    test_check(gqm_swap_effect(now += 2) == 0, "bank-changing swap never arms");

    memset(&source, 0, sizeof(source));
    feed_windows(&source, 0x3, 31);
    let_end();
    test_check(gqm_refill(0) == 31 && gqm_refill(1) == 31, "refill reaches RF");
    feed_windows(&source, 0x3, 2);
    test_check(gqm_refill(0) == 31, "refill saturates at RF");
    test_check(gqm_trip_count() == 0, "no trip while disarmed");

    /* a swap with a cause pending does not arm */
    apb(GQ_R_SWAP, 1);
    test_check(gqm_swap_effect(now += 2) == 0 && (apb_read(GQ_R_ARM_STATUS) & 0x1F00u) == 0x0B00u,
               "swap with a cause pending");

    apb(GQ_R_DISARM_CAUSE, 0x3F);
    authorized_clear(0x3);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0, "authorized clear of the reset trips");
    apb(GQ_R_SWAP, 1);
    test_check(gqm_swap_effect(now += 2) == 1, "normal sequence arms");
    test_check(apb_read(GQ_R_ARM_STATUS) == (0x1u | 0x2u | 0x1F00u | 3u << 16), "ARM_STATUS after arming");
    test_check(apb_read(GQ_R_STATUS) & 2u, "STATUS.armed");

    /* persistence of three: the third evaluation trips */
    first = gqm_eval_count();
    feed_windows(&source, 0x3, 2);
    test_check(gqm_trip_count() == 0, "no trip before PERSIST");
    feed_windows(&source, 0x3, 1);
    test_check(gqm_trip_count() == 2 && apb_read(GQ_R_TRIP_STATUS) == 0x3, "network trips at PERSIST");
    test_check(gqm_trip_get(0, rec, &cycle) == 0, "first record pushed");
    test_check((uint32_t)rec[0] == (0u | 1u << 4 | 1u << 8 | 50u << 16) && (uint32_t)rec[1] == digest,
               "network trip record");
    gqm_trip_get(1, rec, &cycle);
    test_check((rec[0] & 7) == 1, "records in cavity order");
    test_check(apb_read(GQ_R_TRIP_FIFO_STAT) == 2 && apb_read(GQ_R_TRIP_REC0) == (0u | 1u << 4 | 1u << 8 | 50u << 16),
               "FIFO shows the oldest record");
    apb(GQ_R_TRIP_POP, 0);
    test_check((apb_read(GQ_R_TRIP_REC0) & 7) == 1, "pop removes the oldest record");
    test_check(gqm_eval_count() == first + 3, "three evaluations");

    /* the alarm blocks the clear while the score stays high */
    authorized_clear(0x3);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x3, "clear refused while the alarm is true");

    /* protected write disarms and forces the count to 0 */
    apb(GQ_R_SCRATCH, 0);
    apb(GQ_R_BS0 + 8, 0x7FFFFFFFu);
    test_check(gqm_armed() == 0 && (apb_read(GQ_R_DISARM_CAUSE) & 2u) && (apb_read(GQ_R_IRQ_STATUS) & 0x20u),
               "protected write disarms");
    authorized_clear(0x3);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0, "clear after the alarm is gone");

    /* backstop trips and the 64-cycle clear window, on a cavity kept waiting
       by odd sequence numbers */
    apb(GQ_R_BS0 + 16 + 8, 0);
    gqm_sample(now += 2, 1, 0x4001, 0, 0, 0, 0, 1, 0);
    accepted = now;
    test_check(read_at(GQ_R_TRIP_STATUS, accepted + 25) == 0, "no backstop trip before cycle a + 25");
    test_check(read_at(GQ_R_TRIP_STATUS, accepted + 26) == 0x2, "backstop trip on reflected power");
    gqm_trip_get(gqm_trip_count() - 1, rec, &cycle);
    test_check((rec[0] & 0x77) == (1 | 2 << 4) && (rec[0] & 0x100) == 0 && cycle == accepted + 25,
               "backstop record");
    gqm_sample(now += 2, 1, 0x4003, 0, 0, 0, 0, 0, 0);
    apb(GQ_R_CLEAR_KEY, 0xC1EA5AFEu);
    now += 64;
    gqm_apb_write(GQ_R_CLEAR_MASK, 2, now);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0, "clear at the 64th cycle of the window");
    gqm_sample(now += 2, 1, 0x4005, 0, 0, 0, 0, 1, 0);
    gqm_sample(now += 2, 1, 0x4007, 0, 0, 0, 0, 0, 0);
    apb(GQ_R_CLEAR_KEY, 0xC1EA5AFEu);
    now += 65;
    gqm_apb_write(GQ_R_CLEAR_MASK, 2, now);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x2, "no clear after the window");
    apb(GQ_R_CLEAR_KEY, 0xC1EA5AFEu);
    apb(GQ_R_CLEAR_KEY, 0);
    apb(GQ_R_CLEAR_MASK, 2);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x2, "another key value closes the window");
    gqm_sample(now += 2, 1, 0x4009, 0, 0, 0, 0, 1, 0);
    now += 30;
    authorized_clear(2);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x2, "clear refused while the backstop condition holds");

    /* A clear in cycle a + 24 still sees the condition of the sample before the one accepted in
       cycle a, and one in cycle a + 25 sees the new one. */
    gqm_sample(now += 2, 1, 0x400B, 0, 0, 0, 0, 0, 0);
    accepted = now;
    write_at(GQ_R_CLEAR_KEY, 0xC1EA5AFEu, accepted + 4);
    write_at(GQ_R_CLEAR_MASK, 2, accepted + 24);
    test_check(read_at(GQ_R_TRIP_STATUS, accepted + 26) == 0x2, "clear in cycle a + 24 sees the condition before");
    {
        int count = gqm_trip_count();

        gqm_sample(now += 2, 1, 0x400D, 0, 0, 0, 0, 1, 0);
        accepted = now;
        write_at(GQ_R_CLEAR_KEY, 0xC1EA5AFEu, accepted + 4);
        write_at(GQ_R_CLEAR_MASK, 2, accepted + 24);
        test_check(read_at(GQ_R_TRIP_STATUS, accepted + 25) == 0 && read_at(GQ_R_TRIP_STATUS, accepted + 26) == 0x2 &&
                       gqm_trip_count() == count + 1,
                   "clear in cycle a + 24 of a hit, and the hit's new record");
    }
    apb(GQ_R_BS0 + 16 + 8, 0x7FFFFFFFu);
    gqm_sample(now += 2, 1, 0x400F, 0, 0, 0, 0, 0, 0);
    accepted = now;
    write_at(GQ_R_CLEAR_KEY, 0xC1EA5AFEu, accepted + 4);
    write_at(GQ_R_CLEAR_MASK, 2, accepted + 25);
    test_check(read_at(GQ_R_TRIP_STATUS, accepted + 27) == 0, "clear in cycle a + 25 sees the new condition");

    /* policy */
    gqm_sample(now += 2, 1, 0x4011, 0, 0, 0, 0, 0, 0);
    authorized_clear(0x3);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0, "all clear before the policy test");
    apb(GQ_R_POLICY, 1);
    gqm_trip_get(gqm_trip_count() - 1, rec, &cycle);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x3 && (rec[0] & 0x70) == 0x40, "policy drops every permit");
    authorized_clear(0x3);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x3, "clear refused while the policy drops");

    /* FIFO overflow */
    apb(GQ_R_POLICY, 0);
    for (c = 0; c < 10; c++) {
        authorized_clear(0x3);
        apb(GQ_R_POLICY, 1);
        apb(GQ_R_POLICY, 0);
    }
    test_check((apb_read(GQ_R_TRIP_FIFO_STAT) & 0x11Fu) == (16u | 1u << 8), "FIFO full and OVF");
    test_check(apb_read(GQ_R_TRIP_COUNT) == (uint32_t)gqm_trip_count(), "TRIP_COUNT counts lost records");
    apb(GQ_R_TRIP_FIFO_STAT, 1u << 8);
    test_check(apb_read(GQ_R_TRIP_FIFO_STAT) == 16u, "OVF is W1C");

    /* protected write whose edge is the swap's edge */
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 1);
    now += 2;
    gqm_apb_write(GQ_R_TRIP_HI, 40, now);
    gqm_swap_effect(now += 1);
    test_check(gqm_armed() == 0 && (apb_read(GQ_R_ARM_STATUS) & 0x1400u) == 0x0400u &&
                   (apb_read(GQ_R_DISARM_CAUSE) & 2u) && !(apb_read(GQ_R_IRQ_STATUS) & 0x20u),
               "protected write at the swap's edge leaves the flag clear");

    /* digest mismatch */
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_DIGEST, digest ^ 1);
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_SWAP, 1);
    gqm_swap_effect(now += 2);
    test_check(apb_read(GQ_R_DISARM_CAUSE) == 1u << GQ_CAUSE_SWAP_BIT && (apb_read(GQ_R_ARM_STATUS) & 0x100u) == 0,
               "digest mismatch sets SWAP");
    test_check(apb_read(GQ_R_CRC_RESULT) == (uint32_t)gqm_digest(1), "CRC_RESULT after the swap");

    /* uncorrectable history error restarts refill of its cavities */
    gqm_uncorrectable(now += 2, GQM_MEM_HIST, 0x2);
    test_check(gqm_refill(1) == 0 && gqm_refill(0) == 31 && apb_read(GQ_R_ECC_UNCORR_HIST) == 1,
               "uncorrectable ring error");
    test_check(gqm_error()[0] == 0, "no API misuse in the arming test");
}

/* TRIP RECORD PUSH */

/* every latch cleared, then POLICY.DROP written in the returned cycle */
static long long policy_round(void)
{
    apb(GQ_R_POLICY, 0);
    authorized_clear(0xFF);
    return apb(GQ_R_POLICY, 1), now;
}

static int lost_records(int first)
{
    int rec[5];
    long long cycle;
    int lost = 0;
    int k;

    for (k = first; k < gqm_trip_count(); k++)
        lost += gqm_trip_get(k, rec, &cycle) == 1;
    return lost;
}

static void test_trip_push(void)
{
    long long written;
    int first;
    int rec[5];
    long long cycle;
    int k;

    gqm_reset(8, 32, 6, 0);
    now = 0;
    apb(GQ_R_CAV_EN, 0xFF);
    authorized_clear(0xFF);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0, "latches cleared after reset");

    /* trip cycle n + 1, push at the edge that ends n + 2 */
    written = policy_round();
    test_check(gqm_trip_get(0, rec, &cycle) == 2 && cycle == written + 1, "policy record waits for its push");
    test_check(read_at(GQ_R_TRIP_FIFO_STAT, written + 2) == 0 && read_at(GQ_R_TRIP_COUNT, written + 2) == 0,
               "nothing pushed in the cycle after the trip cycle");
    test_check(read_at(GQ_R_TRIP_FIFO_STAT, written + 3) == 8 && read_at(GQ_R_TRIP_COUNT, written + 3) == 8 &&
                   (read_at(GQ_R_IRQ_STATUS, written + 3) & 1u),
               "records, count and interrupt two cycles after the trip cycle");
    test_check(gqm_trip_get(0, rec, &cycle) == 0 && (rec[0] & 0x177) == 0x40 && rec[4] == written + 1,
               "policy record of cavity 0 with its trip cycle offset");
    policy_round();
    test_check(read_at(GQ_R_TRIP_FIFO_STAT, now + 4) == 16, "FIFO full");

    /* pop in the push cycle frees one entry first */
    first = gqm_trip_count();
    written = policy_round();
    write_at(GQ_R_TRIP_POP, 0, written + 2);
    test_check(read_at(GQ_R_TRIP_FIFO_STAT, written + 4) == (16u | 1u << 8), "pop in the push cycle, FIFO full and OVF");
    test_check(gqm_trip_get(first, rec, &cycle) == 0 && lost_records(first) == 7,
               "pop in the push cycle, lowest cavity pushed and the others lost");
    test_check(read_at(GQ_R_TRIP_COUNT, now + 2) == 24u && (read_at(GQ_R_IRQ_STATUS, now + 2) & 0x401u) == 0x401u,
               "pop in the push cycle, count and interrupts");
    for (k = 0; k < 15; k++)
        apb(GQ_R_TRIP_POP, 0);
    test_check(read_at(GQ_R_TRIP_REC0, now + 2) == 0x40u && apb_read(GQ_R_TRIP_FIFO_STAT) == (1u | 1u << 8),
               "the record that fitted is the newest");
    while ((apb_read(GQ_R_TRIP_FIFO_STAT) & 0x1Fu) < 16u)
        policy_round();
    apb(GQ_R_TRIP_FIFO_STAT, 1u << 8);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    test_check(apb_read(GQ_R_TRIP_FIFO_STAT) == 16u && apb_read(GQ_R_IRQ_STATUS) == 0, "full again with no flags");

    /* a pop one cycle after the push cycle comes too late */
    first = gqm_trip_count();
    written = policy_round();
    write_at(GQ_R_TRIP_POP, 0, written + 3);
    test_check(read_at(GQ_R_TRIP_FIFO_STAT, written + 5) == (15u | 1u << 8) && lost_records(first) == 8,
               "pop after the push cycle, every record lost");
    test_check((apb_read(GQ_R_IRQ_STATUS) & 0x401u) == 0x401u, "lost records still raise TRIP");

    /* a W1C of TRIP and a TRIP_COUNT clear in the push cycle */
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    written = policy_round();
    write_at(GQ_R_IRQ_STATUS, 1u, written + 2);
    write_at(GQ_R_TRIP_COUNT, 0, written + 4);
    test_check((read_at(GQ_R_IRQ_STATUS, written + 6) & 1u) == 1u, "W1C of TRIP in the push cycle loses");
    written = policy_round();
    write_at(GQ_R_TRIP_COUNT, 0, written + 2);
    test_check(read_at(GQ_R_TRIP_COUNT, written + 4) == 8u, "TRIP_COUNT clear in the push cycle reads the increment");

    /* backstop: a pop in the trip cycle, a + 25, and in the push cycle */
    apb(GQ_R_POLICY, 0);
    authorized_clear(0xFF);
    while (apb_read(GQ_R_TRIP_FIFO_STAT) & 0x1Fu)
        apb(GQ_R_TRIP_POP, 0);
    for (k = 0; k < 16; k++) {
        apb(GQ_R_BS0 + 8, 0);
        gqm_sample(now += 2, 0, 1, 0, 0, 0, 0, 1, 0);
        apb(GQ_R_BS0 + 8, 0x7FFFFFFFu);
        gqm_sample(now += 2, 0, 3, 0, 0, 0, 0, 0, 0);
        now += 30;
        authorized_clear(0x1);
    }
    apb(GQ_R_TRIP_FIFO_STAT, 1u << 8);
    test_check(apb_read(GQ_R_TRIP_FIFO_STAT) == 16u, "sixteen backstop records");
    for (k = 0; k < 3; k++) {
        uint32_t status;
        int trips;

        apb(GQ_R_BS0 + 8, 0);
        trips = gqm_trip_count();
        gqm_sample(now += 2, 0, 5 + 2 * k, 0, 0, 0, 0, 1, 0);
        write_at(GQ_R_TRIP_POP, 0, now + 25 + k);
        status = apb_read(GQ_R_TRIP_FIFO_STAT);
        test_check(gqm_trip_count() == trips + 1, "backstop record made");
        test_check(status == (k < 2 ? 16u : 15u | 1u << 8) && gqm_trip_get(trips, rec, &cycle) == (k == 2),
                   k == 0 ? "pop in the trip cycle frees an entry" : k == 1 ? "pop in the push cycle frees an entry"
                                                                   : "pop after the push cycle is too late");
        apb(GQ_R_BS0 + 8, 0x7FFFFFFFu);
        gqm_sample(now += 2, 0, 6 + 2 * k, 0, 0, 0, 0, 0, 0);
        now += 30;
        authorized_clear(0x1);
    }
    test_check(gqm_error()[0] == 0, "no API misuse in the trip push test");
}

/* RULES OF THE REVIEW OF THE LATER CHANGES */

static void sample_at(long long cycle, int cav, int seq)
{
    now = cycle;
    gqm_sample(cycle, cav, seq, 12000, 300, 11000, 200, 4000, 100);
}

static uint32_t swap_outcome(void)
{
    return apb_read(GQ_R_ARM_STATUS) >> GQ_ARM_LAST_DIGEST & 0x1Fu;
}

static void test_review_rules(void)
{
    struct source source;
    long long ref_cycle;
    long long features[8];
    long long written;
    int scores[8];
    int valid;
    int flags;
    int base;
    int count;
    int k;

    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_CAV_EN, 0x3);
    apb(GQ_R_DIGEST, (uint32_t)gqm_digest(0));
    memset(&source, 0, sizeof(source));
    feed_windows(&source, 0x3, 31);
    let_end();
    test_check(gqm_refill(0) == 31 && gqm_refill(1) == 31, "refill complete before the faults");

    /* gap restarts the count at once */
    send_window(&source, 0x3, 0, 3);
    test_check(gqm_refill(0) == 0 && gqm_refill(1) == 31 && (apb_read(GQ_R_FAULT_CAUSE0) & 1u),
               "gap restarts the cavity's refill");
    feed_windows(&source, 0x3, 1);
    let_end();
    test_check(gqm_refill(0) == 1, "the cavity counts again from its next complete window");

    /* fault after the cavity completed the window, before the trigger */
    base = source.seq;
    count = gqm_eval_count();
    for (k = 0; k < 8; k++) {
        sample_at(now + 2, 0, base + k);
        if (k < 7)
            sample_at(now + 2, 1, base + k);
        now += SAMPLE_CYCLES;
    }
    sample_at(now + 2, 0, base + 9);
    sample_at(now + 2, 1, base + 7);
    gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
    test_check(gqm_eval_count() == count + 1 && valid == 0x2 && gqm_refill(0) == 0 && gqm_refill(1) == 31,
               "window completed before a fault is not valid at a later trigger");

    /* fault after the end of the evaluation restarts the count */
    source.seq = (uint16_t)(base + 8);
    feed_windows(&source, 0x3, 2);
    let_end();
    test_check(gqm_refill(0) == 2 && gqm_refill(1) == 31, "counts before the late fault");
    sample_at(now + 2, 1, source.seq + 3);
    test_check(gqm_refill(1) == 0, "fault after the evaluation restarts the count");

    /* CAV_EN release triggers in the cycle after the write */
    base = source.seq;
    for (k = 0; k < 8; k++) {
        sample_at(now + 2, 0, base + k);
        if (k < 7)
            sample_at(now + 2, 1, base + k);
        now += SAMPLE_CYCLES;
    }
    count = gqm_eval_count();
    written = now + 2;
    gqm_apb_write(GQ_R_CAV_EN, 0x1, written);
    test_check(gqm_eval_count() == count, "no trigger in the cycle of the CAV_EN write");
    advance(written + 2);
    gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
    test_check(gqm_eval_count() == count + 1 && ref_cycle == written + 1 && valid == 0x1,
               "CAV_EN release has the cycle after the write as its reference");
    apb(GQ_R_CAV_EN, 0x3);
    source.seq = (uint16_t)(base + 8);
    feed_windows(&source, 0x3, 40);
    test_check(gqm_refill(0) == 31 && gqm_refill(1) == 31, "refill complete before the swap cases");

    /* swap cases, the swap taking effect at the edge that ends the cycle before the one given */
    apb(GQ_R_DIGEST, (uint32_t)gqm_digest(0));
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_SWAP, 0);
    test_check(gqm_swap_effect(now += 2) == 1 && swap_outcome() == 0x1F, "same-bank swap arms");

    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 0);
    written = now + 2;
    gqm_apb_write(GQ_R_PERSIST, 4, written);
    gqm_swap_effect(written + 3);
    now = written + 3;
    test_check(gqm_armed() == 0 && swap_outcome() == 0x0B && (apb_read(GQ_R_IRQ_STATUS) & 0x20u),
               "protected write two edges before the swap finds its cause bit");

    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 0);
    written = now + 2;
    gqm_swap_effect(written);
    gqm_apb_write(GQ_R_PERSIST, 4, written);
    now = written;
    test_check(gqm_armed() == 0 && swap_outcome() == 0x1F && (apb_read(GQ_R_IRQ_STATUS) & 0x20u) &&
                   (apb_read(GQ_R_DISARM_CAUSE) & 2u),
               "protected write after the swap's edge clears the flag the swap set");

    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 0);
    written = now + 2;
    sample_at(written, 1, source.seq + 2); /* gap, the cavity is synchronized */
    gqm_swap_effect(written + 2);
    now = written + 2;
    test_check(gqm_armed() == 0 && (swap_outcome() & 0x1D) == 0x0D && (apb_read(GQ_R_DISARM_CAUSE) & 0x10u) &&
                   !(apb_read(GQ_R_IRQ_STATUS) & 0x20u),
               "stream fault at the swap's edge leaves the flag clear");

    /* deadline miss, its edge ending its own cycle */
    source.seq = (uint16_t)((source.seq + 15) & ~7);
    feed_windows(&source, 0x3, 40);
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 0);
    written = now + 2;
    gqm_deadline_miss(written);
    test_check((read_at(GQ_R_DISARM_CAUSE, written) & 8u) == 0 && (read_at(GQ_R_DISARM_CAUSE, written + 1) & 8u),
               "deadline miss sets its cause bit at the edge that ends its cycle");
    gqm_swap_effect(written + 1);
    now = written + 1;
    test_check(gqm_armed() == 0 && swap_outcome() == 0x0F && read_at(GQ_R_DEADLINE_MISS, now + 2) == 1,
               "deadline miss at the swap's edge leaves the flag clear");

    /* W1C at the swap's edge is too late for its checks */
    apb(GQ_R_SWAP, 0);
    written = now + 2;
    gqm_apb_write(GQ_R_DISARM_CAUSE, 0x3F, written);
    gqm_swap_effect(written + 1);
    now = written + 1;
    test_check(gqm_armed() == 0 && swap_outcome() == 0x0B, "W1C at the swap's edge");
    test_check(gqm_error()[0] == 0, "no API misuse in the review rules test");
}

/* NORM AND CAL WRITES AND THE REFILL */

/* Sends samples 0 to 7 of the next window of cavities 0 and 1 from the cycle given, cavity 0
   first, with an optional register write completing before the sample of one cavity and step
   by the cycles given (0 for the sample's own cycle). */
static long long window_with_write(struct source *source, long long start, int write_step, int write_cav, int addr,
                                   int before)
{
    int base = source->seq;
    int k;
    int c;

    now = start;
    for (k = 0; k < 8; k++) {
        for (c = 0; c < 2; c++) {
            now += 2;
            if (k == write_step && c == write_cav)
                gqm_apb_write(addr, 0, now - before);
            sample_at(now, c, base + k);
        }
        now += SAMPLE_CYCLES - 4;
    }
    source->seq = (uint16_t)(base + 8);
    return now - (SAMPLE_CYCLES - 4);
}

static int latest_valid(void)
{
    long long ref_cycle;
    long long features[8];
    int scores[8];
    int valid;
    int flags;

    gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
    return valid;
}

static void test_write_breaks(void)
{
    struct source source;
    long long last;
    int data;
    int mask;
    int norm = GQ_R_NORM0 + 8 * 3;
    int cal = GQ_R_CAL0 + 16 + 8;

    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_CAV_EN, 0x3);
    apb(GQ_R_SKEW_LIMIT, 2000);
    memset(&source, 0, sizeof(source));
    feed_windows(&source, 0x3, 31);
    let_end();
    test_check(gqm_refill(0) == 31 && gqm_refill(1) == 31, "refill complete before the writes");

    /* Two windows trigger before the write. The second evaluation ends after it and leaves the
       count at 0. */
    last = window_with_write(&source, now, -1, 0, 0, 0);
    last = window_with_write(&source, last + 120, -1, 0, 0, 0);
    gqm_apb_write(norm, 0, last + 8);
    test_check(gqm_refill(0) == 0 && gqm_refill(1) == 31, "NORM write after two triggers restarts the count");
    gqm_apb_read(GQ_R_REFILL0, last + 8 + 800, &data, &mask);
    test_check(data == 0 && mask == -1, "REFILL exact after the evaluations and the restart");
    gqm_apb_read(GQ_R_REFILL0 + 4, last + 8 + 802, &data, &mask);
    test_check(data == 31 && mask == -1, "the other cavity keeps its count");
    window_with_write(&source, last + 900, -1, 0, 0, 0);
    let_end();
    test_check(latest_valid() == 0x3 && gqm_refill(0) == 1, "a window from sample 0 after the write counts");

    /* write completing in the trigger reference cycle */
    window_with_write(&source, now + SAMPLE_CYCLES, 7, 1, norm, 0);
    test_check(latest_valid() == 0x2 && gqm_refill(0) == 0, "NORM write in the trigger reference cycle");
    window_with_write(&source, now + SAMPLE_CYCLES, -1, 0, 0, 0);
    let_end();
    test_check(latest_valid() == 0x3 && gqm_refill(0) == 1, "the next window counts again");

    /* CAL write in the cycle of sample 0, and one cycle before it */
    window_with_write(&source, now + SAMPLE_CYCLES, 0, 1, cal, 0);
    test_check(latest_valid() == 0x1 && gqm_refill(1) == 0, "CAL write in the cycle of sample 0 breaks its window");
    window_with_write(&source, now + SAMPLE_CYCLES, 0, 1, cal, 1);
    let_end();
    test_check(latest_valid() == 0x3 && gqm_refill(1) == 1, "CAL write one cycle before sample 0");

    /* a write up to 33 cycles after the closing sample zeroes the window, also after its trigger */
    {
        long long ref_cycle;
        long long features[8];
        int scores[8];
        int words[24];
        int masks[24];
        int valid;
        int flags;
        uint32_t saturated = read_at(GQ_R_SAT_CAV0, now + 2);

        last = window_with_write(&source, now + SAMPLE_CYCLES, -1, 0, 0, 0);
        gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
        test_check(features[0] != 0 && gqm_error()[0] == 0, "window with features before the write");
        gqm_apb_write(norm, 0, last - 2 + 33);
        gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
        gqm_tick_record(gqm_eval_count() - 1, words, masks);
        test_check(valid == 0x3 && features[0] == 0 && features[1] != 0 && (flags & GQM_FLAG_DECISION_FREE) &&
                       words[8] == 0 && words[9] == 0,
                   "write 33 cycles after the closing sample zeroes a valid window");
        test_check(read_at(GQ_R_SAT_CAV0, last + 40) == saturated, "the zeroed window counts no saturation");
        last = window_with_write(&source, last + 60, -1, 0, 0, 0);
        gqm_apb_write(norm, 0, last - 2 + 34);
        gqm_eval_get(gqm_eval_count() - 1, &ref_cycle, &valid, features, scores, &flags);
        test_check(features[0] != 0 && read_at(GQ_R_SAT_CAV0, last + 40) > saturated,
                   "write 34 cycles after the closing sample leaves the window");
    }
    test_check(gqm_error()[0] == 0, "no API misuse in the write break test");
}

/* BANK PORT COMMANDS AT A SWAP */

/* The swap to bank 1 could take effect at the edge that ends cycle 200. The command's access
   phase runs from access to done, and the swap is reported at the edge given. */
static int order_case(long long access, long long done, uint32_t command, long long edge, uint32_t *digest)
{
    int refused;

    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_CAV_EN, 0x3);
    apb(GQ_R_BANK_DATA0, 0x12345678u);
    apb(GQ_R_BANK_ADDR, 1u << GQ_BANK_ADDR_BANK | 5u << GQ_BANK_ADDR_ROW_LSB);
    *digest = (uint32_t)gqm_digest(1);
    apb(GQ_R_DIGEST, *digest);
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_SWAP, 1);
    if (edge < access)
        gqm_swap_effect(edge + 1);
    gqm_bank_access(access, (int)command);
    if (edge >= access && edge < done)
        gqm_swap_effect(edge + 1);
    refused = gqm_apb_write(GQ_R_BANK_CMD, (int)command, done);
    if (edge >= done)
        gqm_swap_effect(edge + 1);
    now = (edge > done ? edge : done) + 2;
    return refused;
}

static void test_init_done(void)
{
    static const int builds[3][4] = {{8, 32, 6, 514}, {1, 16, 4, 514}, {8, 32, 8, 1026}};
    int k;

    for (k = 0; k < 3; k++) {
        now = 100;
        gqm_reset(builds[k][0], builds[k][1], builds[k][2], now);
        snprintf(text, sizeof(text), "INIT_DONE from cycle %d of build %d/%d/%d", builds[k][3], builds[k][0],
                 builds[k][1], builds[k][2]);
        test_check((read_at(GQ_R_STATUS, now + builds[k][3] - 2) & 1u) == 0 &&
                       (read_at(GQ_R_STATUS, now + builds[k][3] - 1) & 1u) == 1,
                   text);
    }
}

/* END OF AN EVALUATION */

/* Samples 0 to 7 of cavities 0 and 1 from the cycle given, four cycles apart, and the
   reference cycle of the window. */
static long long quick_window(long long start, int base)
{
    int k;

    for (k = 0; k < 8; k++) {
        sample_at(start + 4 * k, 0, base + k);
        sample_at(start + 4 * k + 2, 1, base + k);
    }
    return now;
}

static void test_evaluation_end(void)
{
    long long held;
    long long waiting;
    long long free_ref;
    long long end;
    int data;
    int mask;

    /* held over the init pass, waiting behind it, and on a free network (default build) */
    now = 0;
    gqm_reset(8, 32, 6, now);
    apb(GQ_R_SKEW_LIMIT, 2000);
    apb(GQ_R_CAV_EN, 0x3);
    held = quick_window(20, 0);
    waiting = quick_window(100, 8);
    test_check(gqm_eval_count() == 2 && held < 560 && waiting < 1137, "two windows before the held start");
    test_check(gqm_eval_end(0) == 598 + 493 - 39 + 7 * 12 + 1, "held trigger starts in cycle 599 after reset");
    test_check(gqm_eval_end(1) == gqm_eval_end(0) + 85 + 493 - 39 + 7 * 12 + 1,
               "waiting evaluation starts 85 cycles after the end before it");

    /* REFILL takes the step at the edge that ends the end cycle */
    end = gqm_eval_end(0);
    gqm_apb_read(GQ_R_REFILL0, end, &data, &mask);
    test_check(data == 0 && mask == -1, "REFILL before the end of the first evaluation");
    gqm_apb_read(GQ_R_REFILL0, end + 1, &data, &mask);
    test_check(data == 1 && mask == -1, "REFILL after the end of the first evaluation");
    gqm_apb_read(GQ_R_REFILL0 + 4, gqm_eval_end(1) + 1, &data, &mask);
    test_check(data == 2 && mask == -1, "REFILL after the waiting evaluation");

    free_ref = quick_window(3000, 16);
    test_check(gqm_eval_end(2) == free_ref + 493 + 7 * 12 + 1, "last decision at latency 577 on a free network");

    /* An enable while the evaluation runs is no break, so the evaluation counts at its end. A
       NORM write is a break, so the evaluation leaves the count at 0. */
    end = gqm_eval_end(2);
    write_at(GQ_R_CAV_EN, 0x1, free_ref + 60);
    write_at(GQ_R_CAV_EN, 0x3, free_ref + 100);
    write_at(GQ_R_NORM0, 0, free_ref + 200);
    test_check(gqm_refill(0) == 0 && gqm_refill(1) == 0, "the enable and the write restart the counts");
    gqm_apb_read(GQ_R_REFILL0 + 4, end, &data, &mask);
    test_check(data == 0, "REFILL of the enabled cavity in the end cycle");
    gqm_apb_read(GQ_R_REFILL0 + 4, end + 1, &data, &mask);
    test_check(data == 1, "the evaluation running at the enable counts at its end");
    gqm_apb_read(GQ_R_REFILL0, end + 3, &data, &mask);
    test_check(data == 0, "the evaluation running at the NORM write leaves the count at 0");
    test_check(gqm_error()[0] == 0, "no API misuse in the evaluation end test");
}

static void test_bank_order(void)
{
    uint32_t before;
    int data;
    int mask;

    /* write completing two cycles before the edge */
    order_case(194, 198, 1, 201, &before);
    test_check(gqm_error()[0] == 0 && (uint32_t)gqm_digest(1) != before, "write two cycles before the edge is stored");
    test_check(apb_read(GQ_R_CRC_RESULT) == (uint32_t)gqm_digest(1) && !(apb_read(GQ_R_ARM_STATUS) & 1u << 8),
               "the swap's digest describes the bank with the write");
    order_case(194, 198, 1, 200, &before);
    test_check(gqm_error()[0] != 0, "swap two edges after the write's edge is refused");
    order_case(195, 199, 1, 200, &before);
    test_check(gqm_error()[0] != 0, "swap one edge after the write's edge is refused");

    /* ARM_STATUS bit 4 in the two cycles after the write's edge */
    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_BANK_ADDR, 1u << GQ_BANK_ADDR_BANK);
    apb(GQ_R_SWAP, 1);
    gqm_bank_access(194, 1);
    gqm_apb_write(GQ_R_BANK_CMD, 1, 198);
    gqm_apb_read(GQ_R_ARM_STATUS, 200, &data, &mask);
    test_check(((uint32_t)mask >> GQ_ARM_READY & 1u) && !((uint32_t)data >> GQ_ARM_READY & 1u),
               "walk not finished two cycles after the write's edge");
    gqm_apb_read(GQ_R_ARM_STATUS, 201, &data, &mask);
    test_check(!((uint32_t)mask >> GQ_ARM_READY & 1u), "walk free from the third cycle");

    /* edge inside the access phase, the write completing in the edge's cycle or later */
    order_case(197, 200, 1, 200, &before);
    test_check(gqm_error()[0] != 0, "swap at the edge of the write's completion is refused");
    order_case(197, 203, 1, 200, &before);
    test_check(gqm_error()[0] != 0, "swap inside the access phase is refused");
    test_check(order_case(197, 203, 1, 206, &before) == 0 && gqm_error()[0] == 0,
               "swap after the restarted walk");

    /* access phase from the cycle after the edge */
    test_check(order_case(201, 205, 1, 200, &before) == 1 && gqm_error()[0] == 0, "write after the edge refused");
    test_check(apb_read(GQ_R_CRC_RESULT) == before && (apb_read(GQ_R_ARM_STATUS) & 1u << 8) &&
                   apb_read(GQ_R_BANK_STATUS) == 1 && apb_read(GQ_R_DISARM_CAUSE) == 1u << GQ_CAUSE_PROT_BIT,
               "refused write leaves the digest and sets PROT");
    gqm_apb_read(GQ_R_CRC_RESULT, now + 2, &data, &mask);
    test_check(mask == -1, "no walk restarted with no swap pending");

    /* reads compare the bank in the second cycle of the access phase */
    test_check(order_case(200, 204, 2, 200, &before) == 1, "read sees a swap at the end of its first access cycle");
    test_check(order_case(199, 204, 2, 200, &before) == 0 && gqm_error()[0] == 0,
               "read sees the bank of its second access cycle");
}

/* EDGES OF STREAM AND PROTECTED WRITE EVENTS */

/* STATUS.armed, ARM_STATUS bit 0, IRQ_RAW bit 5 and IRQ_STATUS.DISARM as bits 0 to 3 */
static uint32_t armed_reads(long long cycle)
{
    return (read_at(GQ_R_STATUS, cycle) >> 1 & 1u) | (read_at(GQ_R_ARM_STATUS, cycle) & 1u) << 1 |
           (~read_at(GQ_R_IRQ_RAW, cycle) >> 5 & 1u) << 2 | (read_at(GQ_R_IRQ_STATUS, cycle) >> 5 & 1u) << 3;
}

static void rearm(uint32_t enables)
{
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_IRQ_STATUS, 0x7FF);
    apb(GQ_R_SWAP, 0);
    snprintf(text, sizeof(text), "armed again with enables 0x%x", (unsigned)enables);
    test_check(gqm_swap_effect(now += 2) == 1, text);
}

static void test_event_edges(void)
{
    struct source source;
    long long written;
    long long fault;
    int rec[5];
    long long cycle;

    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_CAV_EN, 0x3);
    apb(GQ_R_DIGEST, (uint32_t)gqm_digest(0));
    memset(&source, 0, sizeof(source));
    feed_windows(&source, 0x3, 31);
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    authorized_clear(0x3);
    apb(GQ_R_SWAP, 0);
    test_check(gqm_swap_effect(now += 2) == 1, "armed before the edge cases");

    /* protected write, its edge ending its own cycle */
    written = now + 2;
    test_check(read_at(GQ_R_DISARM_CAUSE, written) == 0 && (read_at(GQ_R_STATUS, written) & 2u),
               "armed in the cycle of the protected write");
    write_at(GQ_R_POLICY, 1, written);
    test_check(read_at(GQ_R_DISARM_CAUSE, written + 1) == 1u << GQ_CAUSE_PROT_BIT &&
                   !(read_at(GQ_R_STATUS, written + 1) & 2u),
               "protected write disarms at the edge that completes it");
    test_check(gqm_trip_get(gqm_trip_count() - 1, rec, &cycle) == 2 && cycle == written + 1 &&
                   (rec[0] & 0x70) == 0x40,
               "policy trip of a protected write in the cycle after it");

    /* gap fault, status at the edge that ends the cycle after it */
    rearm(0x3);
    fault = now + 2;
    sample_at(fault, 0, (uint16_t)(source.seq + 1));
    test_check(read_at(GQ_R_FAULT_CAUSE0, fault + 1) == 0 && read_at(GQ_R_FAULT_GAP, fault + 1) == 0 &&
                   read_at(GQ_R_FAULT_CAV0, fault + 1) == 0 && (read_at(GQ_R_IRQ_STATUS, fault + 1) & 2u) == 0 &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 1) == 0,
               "gap fault status unchanged in the cycle after the fault");
    test_check(armed_reads(fault + 1) == 0x7, "gap fault, still armed in the cycle after the fault");
    write_at(GQ_R_FAULT_CAUSE0, 1, fault + 1);
    test_check(read_at(GQ_R_FAULT_CAUSE0, fault + 2) == 1u << GQ_FLT_GAP_BIT && read_at(GQ_R_FAULT_GAP, fault + 2) == 1 &&
                   read_at(GQ_R_FAULT_CAV0, fault + 2) == 1 && (read_at(GQ_R_IRQ_STATUS, fault + 2) & 2u) &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 2) == 1u << GQ_CAUSE_STREAM_BIT,
               "gap fault status two cycles after the fault, a W1C at its edge lost");
    test_check(armed_reads(fault + 2) == 0x8, "gap fault, disarmed two cycles after the fault");

    /* framing fault on TLAST, with a W1C of DISARM at its edge */
    apb(GQ_R_CAV_EN, 0x2);
    rearm(0x2);
    fault = now + 2;
    gqm_frame_fault(fault);
    test_check(read_at(GQ_R_MODULE_FAULT, fault + 1) == 0 && read_at(GQ_R_FAULT_FRAME, fault + 1) == 0 &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 1) == 0,
               "framing fault status unchanged in the cycle after the beat");
    test_check(armed_reads(fault + 1) == 0x7, "framing fault, still armed in the cycle after the beat");
    write_at(GQ_R_FAULT_FRAME, 0, fault + 1);
    write_at(GQ_R_IRQ_STATUS, 0x20u, fault + 1);
    test_check(read_at(GQ_R_MODULE_FAULT, fault + 2) == 1 && read_at(GQ_R_FAULT_FRAME, fault + 2) == 1 &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 2) == 1u << GQ_CAUSE_STREAM_BIT,
               "framing fault status two cycles after the beat, a counter clear at its edge");
    test_check(armed_reads(fault + 2) == 0x8, "framing fault, disarmed two cycles after the beat");

    /* uncorrectable error, everything at the edge that ends the cycle given */
    rearm(0x2);
    fault = now + 2;
    test_check(armed_reads(fault) == 0x7 && read_at(GQ_R_ECC_UNCORR_PM, fault) == 0,
               "armed and no error count in the cycle of the uncorrectable error's edge");
    gqm_uncorrectable(fault, GQM_MEM_PM, 0);
    test_check(armed_reads(fault + 1) == 0x8 && read_at(GQ_R_ECC_UNCORR_PM, fault + 1) == 1 &&
                   (read_at(GQ_R_IRQ_STATUS, fault + 1) & 0x8u) &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 1) == 1u << GQ_CAUSE_ECC_BIT,
               "uncorrectable error counts, interrupts and disarms at one edge");

    /* cavity index out of range, a fault of beat 0 in the cycle before beat 1 */
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_MODULE_FAULT, 1);
    fault = now + 2;
    test_check(read_at(GQ_R_MODULE_FAULT, fault) == 0 && read_at(GQ_R_DISARM_CAUSE, fault) == 0,
               "no framing fault before the edge that ends beat 1's cycle");
    now = fault;
    test_check(gqm_sample(fault, 5, source.seq, 1, 1, 1, 1, 1, 1) == -1, "packet of cavity 5 dropped");
    test_check(read_at(GQ_R_MODULE_FAULT, fault + 1) == 1 && read_at(GQ_R_FAULT_FRAME, fault + 1) == 2 &&
                   read_at(GQ_R_DISARM_CAUSE, fault + 1) == 1u << GQ_CAUSE_STREAM_BIT,
               "cavity index out of range faults on beat 0");
    test_check(gqm_error()[0] == 0, "no API misuse in the event edge test");
}

/* LAST TRIGGERED WINDOW */

/* Cavity 0 opens window 1 in cycle 150, and cavity 1, which never closes it, is declared
   stale by the skew timer in cycle 342. Cavity 0 goes on, or leaves with a gap and
   synchronizes again, and closes the given window in cycle close. Returns FAULT_ORDER. */
static uint32_t skew_case(long long close, uint16_t window, int resync)
{
    int k;

    now = 0;
    reset_two_cavities(16, 4, now);
    apb(GQ_R_CAV_EN, 0x3);
    for (k = 0; k < 8; k++) {
        sample_at(10 + 20 * k, 0, 8 + k);
        if (k < 7)
            sample_at(11 + 20 * k, 1, 8 + k);
    }
    if (resync)
        sample_at(160, 0, 17);
    for (k = 0; k < 8; k++)
        sample_at(close - 20 * (7 - k), 0, window * 8 + k);
    return read_at(GQ_R_FAULT_ORDER, now + 2);
}

static void test_last_triggered(void)
{
    test_check(skew_case(343 + 140, 1, 1) == 1 && gqm_eval_count() == 1,
               "window triggered in the cycle that leaves no cavity synchronized is kept");
    test_check(skew_case(344 + 140, 1, 1) == 0 && gqm_eval_count() == 2,
               "last triggered window forgotten at the end of the next cycle");
    test_check(skew_case(343 + 140, 4098, 1) == 1, "the 4,095th window before the last triggered has triggered");
    test_check(skew_case(343 + 140, 4097, 1) == 0 && gqm_eval_count() == 2, "the 4,096th window before it opens");
    test_check(skew_case(342, 2, 0) == 1 && gqm_eval_count() == 1,
               "closing sample in the cycle of the stale declaration sees the window open");
    test_check(skew_case(343, 2, 0) == 0 && gqm_eval_count() == 2, "closing sample in the next cycle opens its window");
    test_check(gqm_error()[0] == 0, "no API misuse in the last triggered window test");
}

/* WITHHELD DECISIONS AND SCHEDULE ERRORS */

static void test_decisions(void)
{
    static gq_bank_t image;
    static struct gq_weights weights;
    struct gq_net_config config;
    struct source source;
    long long ref_cycle;
    long long features[8];
    long long written;
    int scores[8];
    int decided[8];
    int words[24];
    int mask[24];
    int valid;
    int flags;
    int index;
    int value;
    int mask_word;

    /* constant score 50 from a head bias alone */
    now = 0;
    reset_two_cavities(16, 4, now);
    gq_net_config(&config, 2, 16, 4);
    memset(&weights, 0, sizeof(weights));
    weights.head_bias = 50;
    weights.head_mult = 1;
    gq_net_build(&config, &weights, image);
    load_bank(1, image, config.image_rows);
    apb(GQ_R_SKEW_LIMIT, 1500); /* room to read at the miss's edge between windows */
    apb(GQ_R_TRIP_HI, 40);
    apb(GQ_R_TRIP_LO, 30);
    apb(GQ_R_PERSIST, 3);
    apb(GQ_R_CAV_EN, 0x3);
    apb(GQ_R_SWAP, 1);
    gqm_swap_effect(now += 2);
    memset(&source, 0, sizeof(source));

    /* last cavity withheld */
    index = gqm_eval_count();
    gqm_withhold(index, 1);
    send_window(&source, 0x3, -1, -1);
    gqm_eval_get(index, &ref_cycle, &valid, features, scores, &flags);
    test_check(gqm_eval_decided(index, decided) == 0x2 && decided[0] == 50 && decided[1] == 0 && scores[1] == 50,
               "withheld decision leaves SCORE as it was");
    test_check((flags >> GQM_FLAG_WITHHELD_LSB & 0xFF) == 0x2, "evaluation flags name the withheld cavity");
    test_check(apb_read(GQ_R_SCORE0) == 50 && apb_read(GQ_R_SCORE0 + 4) == 0, "SCORE reads after the withheld decision");
    gqm_tick_record(index, words, mask);
    test_check((words[4] & 0xFF) == 50 && (mask[4] & 0xFFFF) == 0x00FF, "tick record score of a withheld decision is free");
    test_check(gqm_apb_read(GQ_R_DEADLINE_MISS, ref_cycle + 400, &value, &mask_word) == 0 && mask_word == 0 &&
                   gqm_apb_read(GQ_R_DISARM_CAUSE, ref_cycle + 400, &value, &mask_word) == 0 && mask_word == ~8,
               "miss registers are free until latency DEADLINE + 1");
    test_check(read_at(GQ_R_DEADLINE_MISS, ref_cycle + 785) == 0, "no miss before latency DEADLINE + 1");
    gqm_deadline_miss(ref_cycle + 785);
    test_check(read_at(GQ_R_DEADLINE_MISS, ref_cycle + 786) == 1, "one miss, a reported miss of the same evaluation not counted again");
    test_check(gqm_apb_read(GQ_R_DEADLINE_MISS, ref_cycle + 787, &value, &mask_word) == 0 && mask_word == -1,
               "miss registers exact after latency DEADLINE + 1");
    test_check((apb_read(GQ_R_DISARM_CAUSE) & 8u) && (apb_read(GQ_R_IRQ_STATUS) & 0x10u), "miss sets its cause and interrupt");
    feed_windows(&source, 0x3, 7);
    test_check(apb_read(GQ_R_DEADLINE_MISS) == 1 && gqm_refill(0) == 8 && gqm_refill(1) == 8,
               "no miss in the seven evaluations after, refill unchanged by the withheld decision");

    /* another cavity withheld */
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    index = gqm_eval_count();
    gqm_withhold(index, 0);
    send_window(&source, 0x3, -1, -1);
    gqm_eval_get(index, &ref_cycle, &valid, features, scores, &flags);
    test_check(read_at(GQ_R_DEADLINE_MISS, ref_cycle + 785) == 1 && read_at(GQ_R_DEADLINE_MISS, ref_cycle + 786) == 2 &&
                   (apb_read(GQ_R_DISARM_CAUSE) & 8u),
               "withheld decision of the first cavity raises one miss");
    feed_windows(&source, 0x3, 7);
    test_check(apb_read(GQ_R_DEADLINE_MISS) == 2, "no miss in the seven evaluations after the first cavity's");

    /* DEADLINE written below the latency of a late evaluation */
    index = gqm_eval_count();
    gqm_withhold(index, 1);
    send_window(&source, 0x3, -1, -1);
    gqm_eval_get(index, &ref_cycle, &valid, features, scores, &flags);
    written = ref_cycle + 300;
    write_at(GQ_R_DEADLINE, 100, written);
    test_check(read_at(GQ_R_DEADLINE_MISS, written + 2) == 2 && read_at(GQ_R_DEADLINE_MISS, written + 3) == 3,
               "DEADLINE write below the latency raises the miss in the second cycle after it");
    apb(GQ_R_DEADLINE, 784);
    feed_windows(&source, 0x3, 2);
    test_check(apb_read(GQ_R_DEADLINE_MISS) == 3, "no further miss after the DEADLINE write");

    /* two late evaluations brought to one cycle by a DEADLINE write */
    apb(GQ_R_DEADLINE, 3000);
    gqm_withhold(gqm_eval_count(), 0);
    gqm_withhold(gqm_eval_count() + 1, 1);
    send_window(&source, 0x3, -1, -1);
    send_window(&source, 0x3, -1, -1);
    written = now + 2;
    write_at(GQ_R_DEADLINE, 0, written);
    test_check(read_at(GQ_R_DEADLINE_MISS, written + 2) == 3 && read_at(GQ_R_DEADLINE_MISS, written + 3) == 4,
               "misses of two evaluations in one cycle count one");
    index = gqm_eval_count();
    gqm_withhold(index, 1);
    send_window(&source, 0x3, -1, -1);
    gqm_eval_get(index, &ref_cycle, &valid, features, scores, &flags);
    test_check(read_at(GQ_R_DEADLINE_MISS, ref_cycle + 3) == 4 && read_at(GQ_R_DEADLINE_MISS, ref_cycle + 4) == 5,
               "a DEADLINE of 0 acts as 2");
    apb(GQ_R_DEADLINE, 784);

    /* persistence skips a withheld decision */
    apb(GQ_R_DEADLINE, 0xFFFF);
    feed_windows(&source, 0x3, 20);
    test_check(gqm_refill(0) == 31 && gqm_refill(1) == 31, "refill complete before arming");
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    apb(GQ_R_DIGEST, (uint32_t)gqm_digest(1));
    apb(GQ_R_DISARM_CAUSE, 0x3F);
    authorized_clear(0x3);
    apb(GQ_R_SWAP, 1);
    test_check(gqm_swap_effect(now += 2) == 1, "armed for the persistence case");
    send_window(&source, 0x3, -1, -1);
    gqm_withhold(gqm_eval_count(), 1);
    send_window(&source, 0x3, -1, -1);
    send_window(&source, 0x3, -1, -1);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x1, "withheld decision does not count toward persistence");
    send_window(&source, 0x3, -1, -1);
    test_check(apb_read(GQ_R_TRIP_STATUS) == 0x3, "the cavity trips one evaluation later");

    /* schedule error */
    written = now + 2;
    test_check(apb_read(GQ_R_SCHED_ERR) == 0, "SCHED_ERR reads 0");
    gqm_schedule_error(written, 1);
    test_check(read_at(GQ_R_SCHED_ERR, written + 1) == 0 && !(read_at(GQ_R_IRQ_STATUS, written + 1) & 8u) &&
                   !(read_at(GQ_R_DISARM_CAUSE, written + 1) & 4u) && (read_at(GQ_R_STATUS, written + 1) & 2u) &&
                   read_at(GQ_R_SCHED_ERR, written + 2) == 1 && (read_at(GQ_R_IRQ_STATUS, written + 2) & 0x28u) == 0x28u &&
                   (read_at(GQ_R_DISARM_CAUSE, written + 2) & 4u) && !(read_at(GQ_R_STATUS, written + 2) & 2u),
               "schedule error counts, interrupts, disarms and sets cause ECC at the edge after the next cycle");
    test_check((apb_read(GQ_R_IRQ_STATUS) & 0x8u) && gqm_refill(1) == 0 && gqm_refill(0) == 31 && !gqm_armed(),
               "schedule error raises ECC_UNCORR, restarts the named cavity's refill and disarms");
    apb(GQ_R_SCHED_ERR, 0);
    test_check(apb_read(GQ_R_SCHED_ERR) == 0 && apb_read(GQ_R_ECC_UNCORR_HIST) == 0, "SCHED_ERR clears on write, apart from the ECC counters");
    test_check(gqm_error()[0] == 0, "no API misuse in the decision test");

    gqm_withhold(0, 1);
    test_check(gqm_error()[0] != 0, "a withheld decision of a triggered evaluation is a misuse");
}

/* STALE TIMERS IN A STALL */

static void stall_cycles(long long first, int count)
{
    int k;

    for (k = 0; k < count; k++)
        gqm_stall(first + k);
    now = first + count - 1;
}

/* FAULT_STALE with every declaration up to the cycle, which shows two cycles later */
static uint32_t stale_after(long long cycle)
{
    int data;
    int mask;

    now = cycle + 2;
    gqm_apb_read(GQ_R_FAULT_STALE, now, &data, &mask);
    return (uint32_t)data;
}

static void test_stall(void)
{
    struct source source;
    long long ref_cycle;
    long long features[8];
    long long last;
    long long first_close = 0;
    int scores[8];
    int valid;
    int flags;
    int k;
    int c;

    now = 0;
    memset(&source, 0, sizeof(source));
    gqm_reset(8, 32, 6, now);
    apb(GQ_R_CAV_EN, 0x03);
    send_window(&source, 0x03, -1, -1);
    test_check(gqm_eval_count() == 1, "stall test synchronized");

    /* idle timer: 300 stall cycles after sample 2 move both faults by 300 */
    for (k = 0; k < 3; k++) {
        for (c = 0; c < 2; c++)
            sample_at(now + 2, c, source.seq);
        source.seq++;
        now += 40;
    }
    last = now - 40;
    stall_cycles(last + 100, 300);
    test_check(stale_after(last - 2 + 400 + 299) == 0, "no idle fault while its stall cycles are owed");
    test_check(stale_after(last - 2 + 400 + 300) == 1, "idle fault of cavity 0 later by the stall");
    test_check(stale_after(last + 400 + 299) == 1 && stale_after(last + 400 + 300) == 2,
               "idle fault of cavity 1 later by the stall");

    /* skew timer runs through a stall */
    source.seq = (uint16_t)((source.seq + 7) & ~7);
    send_window(&source, 0x03, -1, -1);
    for (k = 0; k < 8; k++) {
        for (c = 0; c < 2; c++) {
            now += 2;
            if (k == 7 && c == 1)
                continue;
            sample_at(now, c, source.seq);
            if (k == 7)
                first_close = now;
        }
        source.seq++;
        now += 150;
    }
    test_check(gqm_eval_count() == 2, "no trigger while cavity 1 is expected");
    advance(first_close + 99);
    stall_cycles(first_close + 100, 200);
    test_check(stale_after(first_close + 299) == 3 && gqm_eval_count() == 3, "skew fault inside a stall");
    gqm_eval_get(2, &ref_cycle, &valid, features, scores, &flags);
    test_check(ref_cycle == first_close + 192 && valid == 0x01, "skew trigger at SKEW_LIMIT through a stall");

    /* completion timer: 100 stall cycles between windows */
    send_window(&source, 0x03, -1, -1);
    last = now - 150;
    stall_cycles(last + 500, 100);
    test_check(stale_after(last - 2 + 1524 + 99) == 3 && stale_after(last - 2 + 1524 + 100) == 4,
               "completion fault later by the stall");
    test_check(stale_after(last + 1524 + 100) == 5, "completion fault of both cavities");

    /* a sample accepted in the limit cycle comes first, and the check is made again */
    apb(GQ_R_CAV_EN, 0x01);
    source.seq = (uint16_t)((source.seq + 7) & ~7);
    send_window(&source, 0x01, -1, -1);
    last = now - 150;
    for (k = 1; k <= 4; k++)
        sample_at(last + 300 * k, 0, source.seq++);
    sample_at(last + 1524, 0, source.seq++);
    test_check(stale_after(last + 1524) == 5, "no completion fault with a sample in the limit cycle");
    test_check(stale_after(last + 1525) == 6, "completion fault in the next cycle");

    /* a limit below the count declares in the cycle after its write */
    source.seq = (uint16_t)((source.seq + 7) & ~7);
    send_window(&source, 0x01, -1, -1);
    last = now - 150 + 50;
    sample_at(last, 0, source.seq++);
    now = last + 300;
    test_check(gqm_apb_write(GQ_R_STALE_LIMIT, 100, now) == 0, "STALE_LIMIT write");
    test_check(stale_after(last + 300) == 6, "no idle fault in the cycle of the limit write");
    test_check(stale_after(last + 301) == 7, "idle fault in the cycle after the limit write");
    test_check(gqm_error()[0] == 0, "no API misuse in the stall test");

    /* the 4,096th consecutive reported stall cycle is the bound cycle */
    now = 0;
    gqm_reset(8, 32, 6, now);
    apb(GQ_R_CAV_EN, 0x03);
    send_window(&source, 0x03, -1, -1);
    for (k = 0; k < 3; k++) {
        for (c = 0; c < 2; c++)
            sample_at(now + 2, c, source.seq);
        source.seq++;
        now += 40;
    }
    last = now;
    stall_cycles(last, 4095);
    stall_cycles(last + 4096, 4095);
    test_check(gqm_recovery_cycle() < 0, "no bound in runs of 4,095 stall cycles with a cycle between");
    stall_cycles(last + 8191, 1);
    test_check(gqm_recovery_cycle() == last + 8191, "bound in the 4,096th stall cycle of a run");
    test_check(stale_after(last + 8191) == 2 && apb_read(GQ_R_FAULT_CAV0) == 1 && apb_read(GQ_R_FAULT_CAV0 + 4) == 1,
               "one stale fault of every enabled cavity");
    test_check(gqm_error()[0] == 0, "no API misuse in the reported bound");

    gqm_stall(now - 1);
    test_check(gqm_error()[0] != 0, "a stall reported out of order is a misuse");
}

/* INPUT SLICE AND S_AXIS_TREADY */

/* The block side of the port: a two-entry slice whose closing beat 0 numbered wait_seq waits
   up to free_from, and the stall bound on consecutive waits. The model sees only the port. */
#define PORT_BOUND 4096

struct port_beat_tb {
    int seq;
    int last;
    int place;
};

static struct {
    long long cycle;
    long long first;
    int count;
    struct port_beat_tb queue[4];
    int place;
    int run;
    int wait_seq;
    long long free_from;
    long long miss; /* a deadline miss read in this cycle */
    long long bound;
    int pending;
    long long pending_cycle;
    int pending_cav;
    int pending_seq;
    long long detail[5];
    int rule;
    int mismatches;
    int ended;
    int waits;
    int eithers;
} port;

static void port_reset(long long cycle)
{
    memset(&port, 0, sizeof(port));
    port.cycle = cycle;
    port.first = cycle;
    port.wait_seq = -1;
    port.miss = -1;
    port.bound = -1;
    reset_two_cavities(32, 6, cycle);
    now = cycle;
}

/* One cycle at the port, in the order of the top-level testbench. Returns s_axis_tready. */
static int port_cycle(int valid, int seq, int cav, int last)
{
    long long t = port.cycle;
    int ready = port.count < 2;

    port.ended += gqm_beat(t, valid, seq, cav, last, ready);
    if (port.pending) {
        gqm_port_sample(port.pending_cycle, port.pending_cav, port.pending_seq, 12000, 300, 11000, 200, 4000,
                        100);
        port.pending = 0;
    }
    if (port.miss >= 0 && port.miss == t - 1)
        gqm_deadline_miss(port.miss);
    if (t > port.first)
        gqm_advance(t - 1);
    now = t;
    port.rule = gqm_tready(t, valid, seq, port.detail);
    if ((port.rule == GQM_READY_TAKE && !ready) || (port.rule == GQM_READY_WAIT && ready)) {
        if (port.mismatches++ == 0) {
            snprintf(text, sizeof(text), "s_axis_tready %d in cycle %lld, model %d", ready, t, port.rule);
            test_check(0, text);
        }
    }
    if (port.rule == GQM_READY_WAIT)
        port.waits++;
    if (port.rule == GQM_READY_EITHER)
        port.eithers++;

    if (port.count > 0) {
        const struct port_beat_tb *head = &port.queue[0];
        int waits = head->place == 0 && head->seq == port.wait_seq && t < port.free_from;

        port.run = waits ? port.run + 1 : 0;
        if (port.run == PORT_BOUND) {
            port.run = 0;
            port.wait_seq = -1;
            port.bound = t;
        }
        if (!waits) {
            memmove(&port.queue[0], &port.queue[1], sizeof(port.queue[0]) * 3);
            port.count--;
        }
    } else {
        port.run = 0;
    }
    if (valid && ready) {
        port.queue[port.count].seq = seq;
        port.queue[port.count].last = last;
        port.queue[port.count].place = port.place;
        port.count++;
        if (port.place == 0)
            port.place = last ? 0 : 1;
        else if (port.place == 1)
            port.place = last ? 0 : 2;
        else if (last)
            port.place = 0;
    }
    port.cycle++;
    return ready;
}

/* Presents a beat until it is transferred and returns that cycle. */
static long long port_send(int seq, int cav, int last)
{
    while (!port_cycle(1, seq, cav, last))
        ;
    return port.cycle - 1;
}

/* A sample, beat 1 right after beat 0. Returns the transfer cycle of beat 1. */
static long long port_sample(int cav, int seq)
{
    long long cycle;

    port_send(seq, cav, 0);
    cycle = port_send(0x1234, 0, 1);
    port.pending = 1;
    port.pending_cycle = cycle;
    port.pending_cav = cav;
    port.pending_seq = seq;
    return cycle;
}

static void port_idle(int cycles)
{
    int k;

    for (k = 0; k < cycles; k++)
        port_cycle(0, 0, 0, 0);
}

static uint32_t port_read(int addr, long long cycle)
{
    int data;
    int mask;

    while (port.cycle <= cycle + 1)
        port_cycle(0, 0, 0, 0);
    gqm_apb_read(addr, cycle, &data, &mask);
    return (uint32_t)data;
}

/* Samples 0 to 7 of a window of two cavities, cavity 0 first, each period 150 cycles apart.
   With close of 0 only cavity 0 closes it. Returns the transfer cycle of the last beat 1. */
static long long port_window(int base, int close)
{
    long long last = 0;
    int k;

    for (k = 0; k < 8; k++) {
        last = port_sample(0, base + k);
        if (k < 7 || close)
            last = port_sample(1, base + k);
        if (k < 7)
            port_idle(150);
    }
    return last;
}

/* Window 0 triggers and its release is suppressed. Cavity 0 then opens window 1, and cavity 1
   sends the closing beat 0 of window 2, which waits for good. Its beat 1 follows unless lone is
   set. SKEW_LIMIT declares cavity 1 stale the given number of cycles before the bound cycle, and
   start returns the first stall cycle. Returns the recovery cycle. */
static long long bound_stall(int before, int lone, int *index, long long *start)
{
    long long recovery;

    port_reset(0);
    port_idle(1);
    gqm_apb_write(GQ_R_CAV_EN, 0x03, port.cycle - 1);
    port_idle(4);
    port_window(0, 1);
    port_idle(3);
    test_check(gqm_eval_count() == 1, "window 0 triggered");
    gqm_hold_release(0);
    port_idle(150);
    port_window(8, 0);
    *index = gqm_eval_count();
    port.wait_seq = 23;
    port.free_from = 1LL << 40;
    if (lone)
        *start = port_send(23, 1, 0) + 1;
    else
        *start = port_sample(1, 23);

    /* the window opened in the cycle before the first stall */
    test_check(gqm_apb_write(GQ_R_SKEW_LIMIT, PORT_BOUND - before, port.cycle - 1) == 0, "SKEW_LIMIT write");
    port_idle(2);
    test_check(gqm_bound_due() == *start + PORT_BOUND - 1, "bound cycle due");
    while (port.cycle < *start + PORT_BOUND + 3 && gqm_recovery_cycle() < 0)
        port_idle(1);
    recovery = gqm_recovery_cycle();
    return recovery;
}

static void test_ready(void)
{
    long long head;
    long long transfer;
    long long ref;
    long long start;
    long long recovery;
    long long features[8];
    int scores[8];
    int valid;
    int flags;
    int index;

    /* a beat is accepted in the cycle after its transfer */
    port_reset(0);
    test_check(port_cycle(0, 0, 0, 0) == 1 && port.rule == GQM_READY_TAKE, "slice empty after reset");
    gqm_apb_write(GQ_R_CAV_EN, 0x01, port.cycle - 1);
    port_idle(4);
    port_sample(0, 0);
    port_idle(20);
    transfer = port_sample(0, 2);
    test_check(port.rule == GQM_READY_TAKE && port.detail[0] == GQM_BEAT_ROOM, "back-to-back beats never fill it");
    test_check(port_read(GQ_R_FAULT_GAP, transfer + 2) == 0 && port_read(GQ_R_FAULT_GAP, transfer + 3) == 1,
               "gap fault of the sample taken in the cycle after its beat 1");
    test_check(gqm_slice_exit(transfer, &head) == transfer + 1 && head == transfer + 1,
               "beat 1 left the slice in the cycle after its transfer");

    /* a closing beat 0 waits at the output through the trigger and the slice fills */
    port_reset(0);
    port_idle(1);
    gqm_apb_write(GQ_R_CAV_EN, 0x03, port.cycle - 1);
    port_idle(4);
    port_window(0, 0);
    port.wait_seq = 23;
    port.free_from = 1LL << 40;
    start = port_sample(1, 23) + 1;
    port_idle(1);
    test_check(port.rule == GQM_READY_WAIT && port.detail[0] == GQM_BEAT_HELD && port.detail[1] == 0,
               "s_axis_tready falls once the waiting beat has its beat 1 behind it");
    while (gqm_eval_count() == 0 && port.cycle < start + 400)
        port_idle(1);
    test_check(gqm_eval_count() == 1, "skew trigger during the stall");
    gqm_eval_get(0, &ref, &valid, features, scores, &flags);
    port.free_from = ref + 70;
    port_idle(1);
    test_check(port.rule == GQM_READY_EITHER && port.detail[0] == GQM_BEAT_READING && port.detail[3] == ref,
               "read free after the trigger");
    while (port.cycle <= ref + 73)
        port_idle(1);
    test_check(port.ended == 1 && port.rule == GQM_READY_TAKE, "read seen to end when the slice made room");
    test_check(gqm_slice_exit(start - 2, &head) == ref + 70 && head == start - 1,
               "the waiting beat 0 stood at the output from the cycle after its transfer");
    test_check(gqm_slice_exit(start - 1, &head) == ref + 71 && head == ref + 71, "its beat 1 left after it");
    test_check(port.mismatches == 0, "s_axis_tready as the model gives it through a stall");

    /* beats taken as beat 1, dropped beats and the other parity never wait */
    port.wait_seq = -1;
    port.waits = 0;
    port_sample(0, 16);
    port_idle(10);
    port_window(0x400, 0);
    port_send(0x400 + 16, 1, 0);
    port_send(0x400 + 23, 1, 0);
    port_send(0x400 + 23, 1, 0);
    port_send(0x400 + 23, 1, 1);
    port_send(0x400 + 15, 1, 0);
    port_send(0, 1, 1);
    port_idle(3);
    test_check(port.waits == 0 && port.mismatches == 0, "beat 1, dropped beats and the other parity pass");

    /* past the latest read the beat must leave unless its evaluation raised a miss */
    port_reset(0);
    port_idle(1);
    gqm_apb_write(GQ_R_CAV_EN, 0x03, port.cycle - 1);
    gqm_apb_write(GQ_R_DEADLINE, 16, port.cycle - 1);
    port_idle(4);
    port_window(0, 0);
    port.wait_seq = 23;
    port.free_from = 1LL << 40;
    port_sample(1, 23);
    while (gqm_eval_count() == 0)
        port_idle(1);
    gqm_eval_get(0, &ref, &valid, features, scores, &flags);
    port.free_from = ref + 100;
    while (port.cycle <= ref + 85)
        port_idle(1);
    test_check(port.rule == GQM_READY_LATE && port.detail[0] == GQM_BEAT_OVERDUE && port.detail[4] == ref + 80,
               "latest read at latency DEADLINE + 64");
    port.miss = port.cycle;
    port_idle(3);
    test_check(gqm_eval_missed(0) == 2, "a miss seen late may be of the holding evaluation");
    test_check(port.rule == GQM_READY_EITHER, "no latest read after that miss");
    while (port.cycle <= ref + 103)
        port_idle(1);
    test_check(port.ended == 1 && port.mismatches == 0, "read seen to end after the latest read");

    /* after a lost release each buffer waits for the release of the next evaluation */
    port_reset(0);
    port_idle(1);
    gqm_apb_write(GQ_R_CAV_EN, 0x03, port.cycle - 1);
    port_idle(4);
    port_window(0, 1);
    port_idle(3);
    gqm_hold_release(0);
    port_idle(150);
    port_window(8, 1);
    port_idle(3);
    test_check(gqm_eval_count() == 2, "windows 0 and 1 triggered");
    gqm_eval_get(1, &ref, &valid, features, scores, &flags);
    port.wait_seq = 23;
    port.free_from = ref + 70;
    port_sample(1, 23);
    port_idle(1);
    test_check(port.rule == GQM_READY_EITHER && port.detail[1] == 0 && port.detail[2] == 1 && port.detail[3] == ref,
               "window 0's buffer freed by the release of evaluation 1");
    while (port.cycle <= ref + 73)
        port_idle(1);
    test_check(port.ended == 1, "and the read seen to end");
    port.wait_seq = 31;
    port.free_from = 1LL << 40;
    port_sample(0, 31);
    port_idle(1);
    test_check(port.rule == GQM_READY_WAIT && port.detail[1] == 1 && port.detail[2] == 2 && port.detail[3] == -1,
               "window 1's buffer waits for an evaluation not yet triggered");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "no API misuse after a lost release");

    /* a suppressed release holds the stream up to the bound, which recovers it */
    recovery = bound_stall(20, 0, &index, &start);
    test_check(recovery == start + PORT_BOUND - 1 && recovery == port.bound && port.waits + port.eithers >= PORT_BOUND - 1,
               "bound cycle the 4,096th stall cycle");
    test_check(port.cycle == recovery + 2 && port.rule == GQM_READY_WAIT && port.detail[0] == GQM_BEAT_BOUND,
               "s_axis_tready 0 in the cycle after the bound cycle");
    test_check(port_cycle(0, 0, 0, 0) == 1 && port.rule == GQM_READY_TAKE, "and 1 in the next");
    test_check(port_read(GQ_R_FAULT_STALE, recovery + 1) == 1 && port_read(GQ_R_FAULT_STALE, recovery + 2) == 3,
               "stale fault of every enabled cavity at the bound");
    test_check(port_read(GQ_R_FAULT_CAV0 + 4, recovery + 2) == 2 && port_read(GQ_R_FAULT_CAV0, recovery + 2) == 1,
               "the skew fault and the bound count apart");
    test_check(port_read(GQ_R_DISARM_CAUSE, recovery + 2) & (1u << GQ_CAUSE_STREAM_BIT), "disarm of cause STREAM");
    test_check(gqm_eval_count() == index + 1, "window 1 triggered by its skew declaration before the bound");
    gqm_eval_get(index, &ref, &valid, features, scores, &flags);
    test_check(ref == recovery - 20 && valid == 0 && features[0] == 0 && features[1] == 0,
               "evaluation that reads after the recovery uses zero features");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "s_axis_tready as the model gives it up to the bound");

    /* the stream resumes and the cavities synchronize again */
    port_idle(100);
    port_window(16, 1);
    port_idle(3);
    test_check(gqm_eval_count() == index + 2, "a window after the recovery triggers");
    gqm_eval_get(index + 1, &ref, &valid, features, scores, &flags);
    test_check(valid == 0x03, "and is valid");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "no API misuse in the slice test");

    /* an evaluation that takes cavity 0 before the bound cycle and cavity 1 after it */
    recovery = bound_stall(43, 0, &index, &start);
    gqm_eval_get(index, &ref, &valid, features, scores, &flags);
    test_check(recovery == start + PORT_BOUND - 1 && ref == recovery - 43 && valid == 0x01 && features[0] != 0 &&
                   features[1] == 0,
               "flushed evaluation keeps the features and window it took up to the bound cycle");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "no API misuse in the second bound case");

    /* a lone closing beat 0 waits with s_axis_tready 1 and the bound still ends the stall */
    port.waits = 0;
    recovery = bound_stall(-100, 1, &index, &start);
    transfer = start - 1;
    test_check(recovery == start + PORT_BOUND - 1 && recovery == port.bound && port.waits == 0,
               "bound cycle the 4,096th stall cycle behind a lone beat, s_axis_tready 1 throughout");
    test_check(port.rule == GQM_READY_TAKE && port.detail[0] == GQM_BEAT_ROOM, "s_axis_tready 1 after the bound cycle");
    test_check(port_read(GQ_R_FAULT_STALE, recovery + 1) == 0 && port_read(GQ_R_FAULT_STALE, recovery + 2) == 2,
               "stale fault of both enabled cavities at the bound");
    test_check(port_read(GQ_R_FAULT_CAV0, recovery + 2) == 1 && port_read(GQ_R_FAULT_CAV0 + 4, recovery + 2) == 1,
               "one fault per cavity");
    test_check(port_read(GQ_R_DISARM_CAUSE, recovery + 2) & (1u << GQ_CAUSE_STREAM_BIT), "disarm of cause STREAM");
    test_check(gqm_eval_count() == index, "the open window dropped without a trigger");
    test_check(gqm_slice_exit(transfer, &head) == recovery + 1 && head == start, "the lone beat taken after the bound");

    /* the controller comes back with its beat 1 and the cavities synchronize again */
    port_idle(50);
    port.pending_cycle = port_send(0x1234, 0, 1);
    port.pending = 1;
    port.pending_cav = 1;
    port.pending_seq = 23;
    port_idle(3);
    test_check(port_read(GQ_R_FAULT_STALE, port.cycle) == 2 && port_read(GQ_R_FAULT_GAP, port.cycle) == 0 &&
                   port_read(GQ_R_FAULT_ORDER, port.cycle) == 0,
               "its sample raises no fault on the waiting cavity");
    port_window(24, 1);
    port_idle(3);
    test_check(gqm_eval_count() == index + 1, "a window after the recovery triggers");
    gqm_eval_get(index, &ref, &valid, features, scores, &flags);
    test_check(valid == 0x03 && ref > recovery, "and is valid");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "no API misuse in the lone beat bound case");

    /* a release in stall cycle 4,095 frees the beat in the next cycle, and no bound follows */
    port_reset(0);
    port_idle(1);
    gqm_apb_write(GQ_R_CAV_EN, 0x03, port.cycle - 1);
    port_idle(4);
    port_window(0, 1);
    port_idle(3);
    gqm_hold_release(0);
    port_idle(150);
    port_window(8, 0);
    port.wait_seq = 23;
    port.free_from = 1LL << 40;
    start = port_sample(1, 23);
    gqm_apb_write(GQ_R_SKEW_LIMIT, PORT_BOUND - 60, port.cycle - 1);
    port.free_from = start + PORT_BOUND - 1;
    while (port.cycle < start + PORT_BOUND + 4)
        port_idle(1);
    test_check(gqm_recovery_cycle() < 0 && port.bound < 0, "no bound cycle after a release in stall cycle 4,095");
    test_check(gqm_slice_exit(start - 1, &head) == start + PORT_BOUND - 1, "the beat taken in the next cycle");
    test_check(port_read(GQ_R_FAULT_STALE, port.cycle) == 1, "only the skew declaration faults");
    test_check(port.mismatches == 0 && gqm_error()[0] == 0, "no API misuse in the broken run");

    gqm_beat(port.cycle - 1, 0, 0, 0, 0, 1);
    test_check(gqm_error()[0] != 0, "a beat reported out of order is a misuse");
}

void test_block(void)
{
    int before = test_failures;

    test_layout();
    test_network(8, 32, 6);
    test_network(1, 16, 4);
    test_network(8, 32, 8);
    test_registers();
    test_stream();
    test_end_to_end();
    test_arming();
    test_trip_push();
    test_review_rules();
    test_write_breaks();
    test_evaluation_end();
    test_bank_order();
    test_init_done();
    test_event_edges();
    test_last_triggered();
    test_stall();
    test_decisions();
    test_ready();
    printf("block model: %d failures\n", test_failures - before);
}
