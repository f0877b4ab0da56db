#include <complex.h>
#include <errno.h>
#include <inttypes.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* SAMPLING AND SCALES */
#define PI 3.14159265358979323846
#define SAMPLE_RATE 2.0e6
#define DT (1.0 / SAMPLE_RATE)
#define FULL_SCALE 32767.0
#define MAX_CAVITIES 8
#define MAX_QUENCHES 2
#define WARMUP_SAMPLES 20000 /* 10 ms */
#define LOOP_DELAY 2         /* samples, 1 us */

/* CAVITY CONSTANTS */
#define RF_FREQUENCY 1.3e9
#define Q0_NOMINAL 1.0e10
#define PROBE_FULL 0.60   /* full field as a fraction of full scale */
#define WAVE_FULL 0.85    /* saturated drive as a fraction of full scale */
#define DRIVE_LIMIT 2.5   /* drive amplitude limit, nominal on-resonance drive = 1 */
#define LFD_TAU 1.0e-3    /* mechanical response of the LFD */
#define LOOP_CROSSOVER 3000.0
#define LOOP_INTEGRAL 300.0
#define COLLAPSE_RAMP 10.0e-6

/* NOISE LEVELS */
#define ADC_NOISE 1.0           /* LSB rms per I or Q */
#define CONTROLLER_NOISE 2.0e-5 /* relative to full field, per I or Q */
#define DRIVE_AMPLITUDE_NOISE 1.0e-3
#define DRIVE_PHASE_NOISE (0.1 * PI / 180.0)

enum scenario { SCENARIO_STEADY, SCENARIO_QUENCH, SCENARIO_PHASE180, SCENARIO_MULTI };

static const char *const scenario_names[] = {"steady", "quench", "phase180", "multi"};

enum channel { PROBE_I, PROBE_Q, FORWARD_I, FORWARD_Q, REFLECTED_I, REFLECTED_Q, CHANNELS };

/* PRNG */
struct rng {
    uint64_t state;
};

static uint64_t rng_next(struct rng *rng)
{
    uint64_t z;

    rng->state += UINT64_C(0x9e3779b97f4a7c15);
    z = rng->state;
    z = (z ^ (z >> 30)) * UINT64_C(0xbf58476d1ce4e5b9);
    z = (z ^ (z >> 27)) * UINT64_C(0x94d049bb133111eb);
    return z ^ (z >> 31);
}

static struct rng rng_seed(uint64_t seed, unsigned cavity, unsigned stream)
{
    struct rng rng;

    rng.state = seed;
    rng.state = rng_next(&rng) ^ (UINT64_C(0x5851f42d4c957f2d) * (1u + cavity * 4u + stream));
    rng_next(&rng);
    return rng;
}

static double rng_uniform(struct rng *rng)
{
    return (double)(rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

static double rng_range(struct rng *rng, double low, double high)
{
    return low + (high - low) * rng_uniform(rng);
}

/* Draw both Box-Muller outputs every call so that every step consumes the same count. */
static double complex rng_gauss2(struct rng *rng)
{
    double u1 = 1.0 - rng_uniform(rng);
    double u2 = rng_uniform(rng);
    double radius = sqrt(-2.0 * log(u1));

    return radius * cos(2.0 * PI * u2) + I * radius * sin(2.0 * PI * u2);
}

/* MODEL */
struct quench {
    int cavity;
    long precursor_start;
    long collapse;
};

struct config {
    enum scenario scenario;
    uint64_t seed;
    int cavities;
    long samples;
    int named_cavity;
    long quench_at;
    long precursor;
    int second_cavity;
    long second_at;
    long second_precursor;
    double collapse_us; /* 0 takes the per-cavity value */
};

struct cavity {
    double w_half;
    double w_ext;
    double w0_nominal;
    double coupling; /* sqrt(2 w_ext) */
    double lfd_constant;
    double tuner;
    double microphonic_amplitude[3];
    double microphonic_frequency[3];
    double microphonic_phase[3];
    double phase_probe;
    double phase_forward;
    double phase_reflected;
    double complex rotation[3];
    double gain_p;
    double gain_i;
    double drive_scale;
    double probe_scale;
    double wave_scale;
    double precursor_fraction;
    double drift;
    double tau_collapse;

    int quench;
    long precursor_start;
    long collapse;

    double complex field;
    double lfd;
    double complex integral;
    double complex delay[LOOP_DELAY];
    struct rng noise;
};

struct truth {
    double energy; /* |a|^2 at the sample instant */
    double w0;     /* intrinsic half bandwidth over the step that follows */
};

struct model {
    struct config config;
    struct cavity cavity[MAX_CAVITIES];
    struct quench quench[MAX_QUENCHES];
    int quenches;
    long saturations;
};

static void cavity_draw(struct cavity *cavity, uint64_t seed, unsigned index)
{
    struct rng rng = rng_seed(seed, index, 0);
    double peak = 0.0;
    double limit;
    int i;

    cavity->w_half = 2.0 * PI * rng_range(&rng, 16.0, 100.0);
    cavity->w0_nominal = PI * RF_FREQUENCY / Q0_NOMINAL;
    cavity->w_ext = cavity->w_half - cavity->w0_nominal;
    cavity->coupling = sqrt(2.0 * cavity->w_ext);
    cavity->lfd_constant = 2.0 * PI * rng_range(&rng, 15.0, 40.0);
    cavity->tuner = cavity->lfd_constant + 2.0 * PI * rng_range(&rng, -3.0, 3.0);

    /* microphonics lines */
    cavity->microphonic_frequency[0] = rng_range(&rng, 2.0, 10.0);
    cavity->microphonic_amplitude[0] = rng_range(&rng, 10.0, 25.0);
    cavity->microphonic_frequency[1] = rng_range(&rng, 20.0, 80.0);
    cavity->microphonic_amplitude[1] = rng_range(&rng, 3.0, 10.0);
    cavity->microphonic_frequency[2] = rng_range(&rng, 100.0, 300.0);
    cavity->microphonic_amplitude[2] = rng_range(&rng, 1.0, 4.0);
    for (i = 0; i < 3; i++) {
        cavity->microphonic_phase[i] = rng_range(&rng, 0.0, 2.0 * PI);
        peak += cavity->microphonic_amplitude[i];
    }

    /* Narrow cavities get their microphonics scaled to 1.2 half bandwidths and their
       precursor drift to 0.4, to keep the drive inside its limit. */
    limit = 1.2 * cavity->w_half / (2.0 * PI);
    for (i = 0; i < 3; i++) {
        if (peak > limit)
            cavity->microphonic_amplitude[i] *= limit / peak;
        cavity->microphonic_amplitude[i] *= 2.0 * PI;
        cavity->microphonic_frequency[i] *= 2.0 * PI;
    }

    /* cable phases */
    cavity->phase_probe = rng_range(&rng, -PI, PI);
    cavity->phase_forward = rng_range(&rng, -PI, PI);
    cavity->phase_reflected = rng_range(&rng, -PI, PI);

    /* quench character */
    cavity->precursor_fraction = rng_range(&rng, 0.05, 0.20);
    cavity->drift = -2.0 * PI * rng_range(&rng, 5.0, 15.0);
    if (cavity->drift < -0.4 * cavity->w_half)
        cavity->drift = -0.4 * cavity->w_half;
    cavity->tau_collapse = rng_range(&rng, 30.0e-6, 150.0e-6);

    cavity->gain_p = LOOP_CROSSOVER / (cavity->w_half / (2.0 * PI));
    cavity->gain_i = cavity->gain_p * 2.0 * PI * LOOP_INTEGRAL * DT;
    cavity->drive_scale = cavity->w_half / cavity->coupling;
    cavity->probe_scale = PROBE_FULL * FULL_SCALE;
    cavity->wave_scale = WAVE_FULL * FULL_SCALE / (DRIVE_LIMIT * cavity->drive_scale);
}

static double cavity_ku(const struct cavity *cavity)
{
    return cavity->wave_scale * cavity->wave_scale /
           (cavity->probe_scale * cavity->probe_scale * DT);
}

static double microphonics(const struct cavity *cavity, double time)
{
    double sum = 0.0;
    int i;

    for (i = 0; i < 3; i++)
        sum += cavity->microphonic_amplitude[i] *
               sin(cavity->microphonic_frequency[i] * time + cavity->microphonic_phase[i]);
    return sum;
}

/* Runaway shape of the precursor, 0 at its start and 1 at the collapse. */
static double precursor_shape(double x)
{
    const double growth = 3.0;

    return (exp(growth * x) - 1.0) / (exp(growth) - 1.0);
}

static void event_state(const struct cavity *cavity, double collapse_us, long k,
                        double *w0, double *drift)
{
    double w0_precursor = cavity->w0_nominal + cavity->precursor_fraction * cavity->w_ext;
    double tau = collapse_us > 0.0 ? collapse_us * 1.0e-6 : cavity->tau_collapse;
    double w0_collapse = 1.0 / tau - cavity->w_ext;
    double y;

    *w0 = cavity->w0_nominal;
    *drift = 0.0;
    if (!cavity->quench || k < cavity->precursor_start)
        return;

    if (k < cavity->collapse) {
        double x = (double)(k - cavity->precursor_start) /
                   (double)(cavity->collapse - cavity->precursor_start);
        double p = precursor_shape(x);

        *w0 = cavity->w0_nominal + (w0_precursor - cavity->w0_nominal) * p;
        *drift = cavity->drift * p;
        return;
    }

    y = (double)(k - cavity->collapse) * DT / COLLAPSE_RAMP;
    if (y > 1.0)
        y = 1.0;
    *w0 = w0_precursor * pow(w0_collapse / w0_precursor, y);
    *drift = cavity->drift;
}

static double complex phasor(double phase)
{
    return cos(phase) + I * sin(phase);
}

static void cavity_rotations(struct cavity *cavity)
{
    cavity->rotation[0] = phasor(cavity->phase_probe);
    cavity->rotation[1] = phasor(cavity->phase_forward);
    cavity->rotation[2] = phasor(cavity->phase_reflected);
}

static int16_t quantize(double value, long *saturations)
{
    double rounded = floor(value + 0.5);

    if (rounded > 32767.0) {
        (*saturations)++;
        return 32767;
    }
    if (rounded < -32768.0) {
        (*saturations)++;
        return -32768;
    }
    return (int16_t)rounded;
}

static void cavity_step(struct model *model, struct cavity *cavity, long k,
                        int16_t out[CHANNELS], struct truth *truth)
{
    double time = (double)k * DT;
    double w0;
    double drift;
    double detuning;
    double complex measured;
    double complex error;
    double complex command;
    double complex applied;
    double complex drive_noise;
    double complex forward;
    double complex reflected;
    double complex pole;
    double complex decay;
    double complex adc[3];
    double energy = creal(cavity->field) * creal(cavity->field) +
                    cimag(cavity->field) * cimag(cavity->field);
    int i;

    event_state(cavity, model->config.collapse_us, k, &w0, &drift);
    detuning = microphonics(cavity, time) + cavity->lfd + cavity->tuner + drift;

    /* PI controller on the probe */
    measured = cavity->field + CONTROLLER_NOISE * rng_gauss2(&cavity->noise);
    error = 1.0 - measured;
    command = 1.0 + cavity->gain_p * error + cavity->integral;
    if (cabs(command) > DRIVE_LIMIT)
        command *= DRIVE_LIMIT / cabs(command);
    else
        cavity->integral += cavity->gain_i * error;

    /* loop delay and drive noise */
    applied = cavity->delay[0];
    for (i = 0; i + 1 < LOOP_DELAY; i++)
        cavity->delay[i] = cavity->delay[i + 1];
    cavity->delay[LOOP_DELAY - 1] = command;
    drive_noise = rng_gauss2(&cavity->noise);
    applied *= (1.0 + DRIVE_AMPLITUDE_NOISE * creal(drive_noise)) *
               phasor(DRIVE_PHASE_NOISE * cimag(drive_noise));
    forward = applied * cavity->drive_scale;
    reflected = forward - cavity->coupling * cavity->field;

    /* ADC records */
    adc[0] = cavity->field * cavity->probe_scale * cavity->rotation[0] +
             ADC_NOISE * rng_gauss2(&cavity->noise);
    adc[1] = forward * cavity->wave_scale * cavity->rotation[1] +
             ADC_NOISE * rng_gauss2(&cavity->noise);
    adc[2] = reflected * cavity->wave_scale * cavity->rotation[2] +
             ADC_NOISE * rng_gauss2(&cavity->noise);
    for (i = 0; i < 3; i++) {
        out[2 * i] = quantize(creal(adc[i]), &model->saturations);
        out[2 * i + 1] = quantize(cimag(adc[i]), &model->saturations);
    }

    if (truth) {
        truth->energy = energy;
        truth->w0 = w0;
    }

    /* Exact step for a drive held over the sample period. */
    pole = -(cavity->w_ext + w0) + I * detuning;
    decay = cexp(pole * DT);
    cavity->field = cavity->field * decay + (decay - 1.0) / pole * cavity->coupling * forward;
    cavity->lfd += DT / LFD_TAU * (-cavity->lfd_constant * energy - cavity->lfd);
}

static void cavity_reset(struct cavity *cavity, uint64_t seed, unsigned index)
{
    double static_detuning = cavity->tuner - cavity->lfd_constant;
    double complex drive = (cavity->w_half - I * static_detuning) / cavity->w_half;
    int i;

    cavity->field = 1.0;
    cavity->lfd = -cavity->lfd_constant;
    cavity->integral = drive - 1.0;
    for (i = 0; i < LOOP_DELAY; i++)
        cavity->delay[i] = drive;
    cavity->noise = rng_seed(seed, index, 1);
    cavity->quench = 0;
    cavity->precursor_start = 0;
    cavity->collapse = 0;
}

static int add_quench(struct model *model, int cavity, long collapse, long precursor)
{
    struct quench *quench = &model->quench[model->quenches];

    if (cavity < 0 || cavity >= model->config.cavities) {
        fprintf(stderr, "gq_envelope: quench cavity %d is out of range\n", cavity);
        return -1;
    }
    if (model->cavity[cavity].quench) {
        fprintf(stderr, "gq_envelope: cavity %d already quenches\n", cavity);
        return -1;
    }
    if (precursor < 0 || collapse < precursor || collapse >= model->config.samples) {
        fprintf(stderr,
                "gq_envelope: quench at %ld with precursor %ld does not fit in %ld samples\n",
                collapse, precursor, model->config.samples);
        return -1;
    }

    quench->cavity = cavity;
    quench->precursor_start = collapse - precursor;
    quench->collapse = collapse;
    model->cavity[cavity].quench = 1;
    model->cavity[cavity].precursor_start = quench->precursor_start;
    model->cavity[cavity].collapse = collapse;
    model->quenches++;
    return 0;
}

/* Run the named cavity once ahead on a copy and turn its probe cable so that the mean
   probe-forward phase over the record is 179.4 degrees. The detuning shifts that phase by
   tens of degrees, so a fixed cable phase near 180 would not keep it on the branch cut.
   The probe rotation does not feed back, so the record is otherwise unchanged. */
static int place_phase180(struct model *model)
{
    int c = model->config.named_cavity;
    struct cavity *cavity = &model->cavity[c];
    struct model *scratch = malloc(sizeof(*scratch));
    double sum_cos = 0.0;
    double sum_sin = 0.0;
    double phase;
    long k;

    if (!scratch) {
        fprintf(stderr, "gq_envelope: out of memory\n");
        return -1;
    }
    *scratch = *model;
    for (k = 0; k < model->config.samples; k++) {
        int16_t out[CHANNELS];
        double delta;

        cavity_step(scratch, &scratch->cavity[c], k, out, NULL);
        delta = atan2(out[PROBE_Q], out[PROBE_I]) - atan2(out[FORWARD_Q], out[FORWARD_I]);
        sum_cos += cos(delta);
        sum_sin += sin(delta);
    }
    free(scratch);

    phase = cavity->phase_probe + 179.4 * PI / 180.0 - atan2(sum_sin, sum_cos);
    cavity->phase_probe = atan2(sin(phase), cos(phase));
    cavity_rotations(cavity);
    return 0;
}

static int model_init(struct model *model, const struct config *config)
{
    int c;
    long k;

    memset(model, 0, sizeof(*model));
    model->config = *config;
    if (config->cavities < 1 || config->cavities > MAX_CAVITIES) {
        fprintf(stderr, "gq_envelope: cavities must be 1 to %d\n", MAX_CAVITIES);
        return -1;
    }
    if (config->samples < 1) {
        fprintf(stderr, "gq_envelope: samples must be positive\n");
        return -1;
    }
    if (config->named_cavity < 0 || config->named_cavity >= config->cavities) {
        fprintf(stderr, "gq_envelope: cavity %d is out of range\n", config->named_cavity);
        return -1;
    }

    for (c = 0; c < config->cavities; c++) {
        cavity_draw(&model->cavity[c], config->seed, (unsigned)c);
        cavity_rotations(&model->cavity[c]);
        cavity_reset(&model->cavity[c], config->seed, (unsigned)c);
    }

    if (config->scenario == SCENARIO_QUENCH || config->scenario == SCENARIO_MULTI) {
        if (add_quench(model, config->named_cavity, config->quench_at, config->precursor))
            return -1;
    }
    if (config->scenario == SCENARIO_MULTI) {
        if (config->cavities < 2) {
            fprintf(stderr, "gq_envelope: scenario multi needs two cavities\n");
            return -1;
        }
        if (add_quench(model, config->second_cavity, config->second_at,
                       config->second_precursor))
            return -1;
    }

    /* warm-up, not recorded */
    for (k = -WARMUP_SAMPLES; k < 0; k++) {
        for (c = 0; c < config->cavities; c++) {
            int16_t discard[CHANNELS];

            cavity_step(model, &model->cavity[c], k, discard, NULL);
        }
    }
    model->saturations = 0;

    if (config->scenario == SCENARIO_PHASE180)
        return place_phase180(model);
    return 0;
}

static void model_sample(struct model *model, long k, int16_t out[][CHANNELS],
                         struct truth *truth)
{
    int c;

    for (c = 0; c < model->config.cavities; c++)
        cavity_step(model, &model->cavity[c], k, out[c], truth ? &truth[c] : NULL);
}

/* OUTPUT FILES */
static int write_records(struct model *model, const char *path)
{
    const struct config *config = &model->config;
    FILE *file = fopen(path, "w");
    int16_t out[MAX_CAVITIES][CHANNELS];
    int failed;
    long k;
    int c;

    if (!file) {
        fprintf(stderr, "gq_envelope: cannot write %s: %s\n", path, strerror(errno));
        return -1;
    }
    fprintf(file, "# generated by gq_envelope: scenario %s seed %" PRIu64
                  " cavities %d samples %ld\n",
            scenario_names[config->scenario], config->seed, config->cavities,
            config->samples);
    fprintf(file, "%d %ld\n", config->cavities, config->samples);
    for (k = 0; k < config->samples; k++) {
        model_sample(model, k, out, NULL);
        for (c = 0; c < config->cavities; c++)
            fprintf(file, "%ld %d %d %d %d %d %d %d\n", k, c, out[c][PROBE_I],
                    out[c][PROBE_Q], out[c][FORWARD_I], out[c][FORWARD_Q],
                    out[c][REFLECTED_I], out[c][REFLECTED_Q]);
    }
    failed = ferror(file);
    if (fclose(file) != 0 || failed) {
        fprintf(stderr, "gq_envelope: error writing %s\n", path);
        return -1;
    }
    if (model->saturations) {
        fprintf(stderr, "gq_envelope: %ld values clipped to int16\n", model->saturations);
        return -1;
    }
    return 0;
}

static int write_events(const struct model *model, const char *path)
{
    FILE *file = fopen(path, "w");
    int order[MAX_QUENCHES] = {0, 1};
    int i;

    if (!file) {
        fprintf(stderr, "gq_envelope: cannot write %s: %s\n", path, strerror(errno));
        return -1;
    }
    if (model->quenches == 2 && model->quench[1].collapse < model->quench[0].collapse) {
        order[0] = 1;
        order[1] = 0;
    }
    fprintf(file, "# cavity precursor_start_sample collapse_sample\n");
    for (i = 0; i < model->quenches; i++) {
        const struct quench *quench = &model->quench[order[i]];

        fprintf(file, "%d %ld %ld\n", quench->cavity, quench->precursor_start,
                quench->collapse);
    }
    return fclose(file) == 0 ? 0 : -1;
}

/* Register values of the block's energy balance. KF, KR and KU are u12.20,
   and the common gain of 1/32 keeps the collapse of a 16 Hz cavity inside the
   signed 32-bit Pd. */
#define REG_ONE 1048576.0
#define REG_GAIN (1.0 / 32.0)

static int write_calibration(const struct model *model, const char *path)
{
    FILE *file = fopen(path, "w");
    int c;

    if (!file) {
        fprintf(stderr, "gq_envelope: cannot write %s: %s\n", path, strerror(errno));
        return -1;
    }
    fprintf(file, "# cavity kf kr ku probe_forward_deg half_bandwidth_hz CAL_KF CAL_KR CAL_KU PHI_REF\n");
    for (c = 0; c < model->config.cavities; c++) {
        const struct cavity *cavity = &model->cavity[c];
        double phase = cavity->phase_probe - cavity->phase_forward;
        double unit = REG_GAIN * REG_ONE;
        long phi_ref;

        phase = atan2(sin(phase), cos(phase));
        phi_ref = lround(phase / (2.0 * PI) * 65536.0) & 0xFFFF;
        fprintf(file, "%d 1.0 1.0 %.6e %.3f %.3f %ld %ld %ld %ld\n", c, cavity_ku(cavity),
                phase * 180.0 / PI, cavity->w_half / (2.0 * PI), lround(unit), lround(unit),
                lround(cavity_ku(cavity) * unit), phi_ref);
    }
    return fclose(file) == 0 ? 0 : -1;
}

/* SELF-TEST */
#define BALANCE_BLOCK 1000
#define SETTLE_AMPLITUDE 0.01
#define SETTLE_PHASE 1.0         /* degrees */
#define BALANCE_FORWARD 0.05     /* of nominal Pf */
#define BALANCE_RELATIVE 0.05    /* of true Pd */
#define PRECURSOR_VISIBLE 0.05   /* Pd rise as a fraction of steady Pf */
#define HEADROOM 0.97            /* largest allowed |value| as a fraction of full scale */

struct trace {
    long samples;
    int16_t *record; /* [k][c][channel] */
    struct truth *truth;
};

struct features {
    double amplitude;
    double forward;
    double reflected;
    double dissipated;
    double decay;
    double phase;
};

static int failures;

static struct {
    double amplitude;
    double phase;
    double balance;
    double peak;
    double collapse;
    double rise;
} worst = {0.0, 0.0, 0.0, 0.0, 0.0, 1.0e9};

static void fail(const char *case_name, const char *message, int cavity, double value,
                 double limit)
{
    printf("FAIL %-22s cavity %d: %s (%.4g, limit %.4g)\n", case_name, cavity, message, value,
           limit);
    failures++;
}

static const int16_t *record_at(const struct trace *trace, int cavities, long k, int c)
{
    return trace->record + ((size_t)k * (size_t)cavities + (size_t)c) * CHANNELS;
}

static double amplitude_of(const int16_t *r)
{
    return sqrt((double)r[PROBE_I] * r[PROBE_I] + (double)r[PROBE_Q] * r[PROBE_Q]);
}

static double power_of(const int16_t *r, int channel)
{
    return (double)r[channel] * r[channel] + (double)r[channel + 1] * r[channel + 1];
}

static void features_at(const struct trace *trace, const struct cavity *cavity, int cavities,
                        long k, int c, struct features *f)
{
    const int16_t *now = record_at(trace, cavities, k, c);
    const int16_t *before = record_at(trace, cavities, k > 0 ? k - 1 : 0, c);
    double a_now = amplitude_of(now);
    double a_before = amplitude_of(before);
    double phase = atan2(now[PROBE_Q], now[PROBE_I]) - atan2(now[FORWARD_Q], now[FORWARD_I]);

    f->amplitude = a_now;
    f->forward = power_of(now, FORWARD_I);
    f->reflected = power_of(now, REFLECTED_I);
    f->dissipated = f->forward - f->reflected -
                    cavity_ku(cavity) * (a_now * a_now - a_before * a_before);
    f->decay = a_before - a_now;
    f->phase = atan2(sin(phase), cos(phase));
}

static double true_dissipated(const struct trace *trace, const struct cavity *cavity,
                              int cavities, long k, int c)
{
    const struct truth *now = &trace->truth[(size_t)k * (size_t)cavities + (size_t)c];
    const struct truth *before = &trace->truth[(size_t)(k - 1) * (size_t)cavities + (size_t)c];

    return before->w0 * (before->energy + now->energy) * cavity->wave_scale *
           cavity->wave_scale;
}

static int run_trace(const struct config *config, struct model *model, struct trace *trace)
{
    long k;

    if (model_init(model, config))
        return -1;
    trace->samples = config->samples;
    trace->record = malloc((size_t)config->samples * (size_t)config->cavities * CHANNELS *
                           sizeof(int16_t));
    trace->truth =
        malloc((size_t)config->samples * (size_t)config->cavities * sizeof(struct truth));
    if (!trace->record || !trace->truth) {
        fprintf(stderr, "gq_envelope: out of memory\n");
        return -1;
    }
    for (k = 0; k < config->samples; k++)
        model_sample(model, k,
                     (int16_t(*)[CHANNELS])(trace->record +
                                            (size_t)k * (size_t)config->cavities * CHANNELS),
                     trace->truth + (size_t)k * (size_t)config->cavities);
    return 0;
}

static void free_trace(struct trace *trace)
{
    free(trace->record);
    free(trace->truth);
    trace->record = NULL;
    trace->truth = NULL;
}

static uint64_t trace_hash(const struct trace *trace, int cavities)
{
    uint64_t hash = UINT64_C(1469598103934665603);
    size_t n = (size_t)trace->samples * (size_t)cavities * CHANNELS;
    size_t i;

    for (i = 0; i < n; i++) {
        hash ^= (uint16_t)trace->record[i];
        hash *= UINT64_C(1099511628211);
    }
    return hash;
}

static void check_headroom(const char *name, const struct model *model,
                           const struct trace *trace)
{
    int cavities = model->config.cavities;
    size_t n = (size_t)trace->samples * (size_t)cavities * CHANNELS;
    double peak = 0.0;
    size_t i;

    for (i = 0; i < n; i++) {
        double v = fabs((double)trace->record[i]);

        if (v > peak)
            peak = v;
    }
    if (peak / FULL_SCALE > worst.peak)
        worst.peak = peak / FULL_SCALE;
    if (model->saturations)
        fail(name, "values clipped", -1, (double)model->saturations, 0.0);
    if (peak > HEADROOM * FULL_SCALE)
        fail(name, "peak value above headroom", -1, peak, HEADROOM * FULL_SCALE);
}

static void check_settled(const char *name, const struct model *model,
                          const struct trace *trace)
{
    int cavities = model->config.cavities;
    int c;

    for (c = 0; c < cavities; c++) {
        const struct cavity *cavity = &model->cavity[c];
        long end = cavity->quench ? cavity->precursor_start : trace->samples;
        double worst_amplitude = 0.0;
        double worst_phase = 0.0;
        long k;

        for (k = 0; k < end; k++) {
            const int16_t *r = record_at(trace, cavities, k, c);
            double amplitude = amplitude_of(r) / cavity->probe_scale - 1.0;
            double phase = atan2(r[PROBE_Q], r[PROBE_I]) - cavity->phase_probe;

            phase = fabs(atan2(sin(phase), cos(phase))) * 180.0 / PI;
            if (fabs(amplitude) > worst_amplitude)
                worst_amplitude = fabs(amplitude);
            if (phase > worst_phase)
                worst_phase = phase;
        }
        if (worst_amplitude > worst.amplitude)
            worst.amplitude = worst_amplitude;
        if (worst_phase > worst.phase)
            worst.phase = worst_phase;
        if (worst_amplitude > SETTLE_AMPLITUDE)
            fail(name, "amplitude off set point before the event", c, worst_amplitude,
                 SETTLE_AMPLITUDE);
        if (worst_phase > SETTLE_PHASE)
            fail(name, "phase off set point before the event", c, worst_phase, SETTLE_PHASE);
    }
}

static void check_balance(const char *name, const struct model *model,
                          const struct trace *trace)
{
    int cavities = model->config.cavities;
    int c;

    for (c = 0; c < cavities; c++) {
        const struct cavity *cavity = &model->cavity[c];
        double nominal = cavity->wave_scale * cavity->drive_scale;
        double limit_forward = BALANCE_FORWARD * nominal * nominal;
        long start;

        for (start = 1; start + BALANCE_BLOCK <= trace->samples; start += BALANCE_BLOCK) {
            double measured = 0.0;
            double expected = 0.0;
            long k;

            for (k = start; k < start + BALANCE_BLOCK; k++) {
                struct features f;

                features_at(trace, cavity, cavities, k, c, &f);
                measured += f.dissipated;
                expected += true_dissipated(trace, cavity, cavities, k, c);
            }
            measured /= BALANCE_BLOCK;
            expected /= BALANCE_BLOCK;
            if (fabs(measured - expected) / (limit_forward + BALANCE_RELATIVE * fabs(expected)) >
                worst.balance)
                worst.balance = fabs(measured - expected) /
                                (limit_forward + BALANCE_RELATIVE * fabs(expected));
            if (fabs(measured - expected) > limit_forward + BALANCE_RELATIVE * fabs(expected)) {
                fail(name, "energy balance off in a block", c, measured - expected,
                     limit_forward + BALANCE_RELATIVE * fabs(expected));
                break;
            }
        }
    }
}

static long collapse_window(const struct cavity *cavity, double collapse_us)
{
    double tau = collapse_us > 0.0 ? collapse_us * 1.0e-6 : cavity->tau_collapse;

    return (long)ceil((COLLAPSE_RAMP + 2.0 * tau) * SAMPLE_RATE);
}

static void mean_features(const struct trace *trace, const struct cavity *cavity,
                          int cavities, int c, long first, long last, struct features *mean)
{
    double phase_cos = 0.0;
    double phase_sin = 0.0;
    long k;

    memset(mean, 0, sizeof(*mean));
    if (first < 1)
        first = 1;
    for (k = first; k < last; k++) {
        struct features f;

        features_at(trace, cavity, cavities, k, c, &f);
        mean->amplitude += f.amplitude;
        mean->forward += f.forward;
        mean->reflected += f.reflected;
        mean->dissipated += f.dissipated;
        mean->decay += f.decay;
        phase_cos += cos(f.phase);
        phase_sin += sin(f.phase);
    }
    mean->amplitude /= (double)(last - first);
    mean->forward /= (double)(last - first);
    mean->reflected /= (double)(last - first);
    mean->dissipated /= (double)(last - first);
    mean->decay /= (double)(last - first);
    mean->phase = atan2(phase_sin, phase_cos) * 180.0 / PI;
}

static void check_quenches(const char *name, const struct model *model,
                           const struct trace *trace)
{
    int cavities = model->config.cavities;
    int q;

    for (q = 0; q < model->quenches; q++) {
        int c = model->quench[q].cavity;
        const struct cavity *cavity = &model->cavity[c];
        long start = cavity->precursor_start;
        long collapse = cavity->collapse;
        long window = collapse_window(cavity, model->config.collapse_us);
        long late = collapse - (collapse - start) / 10;
        double before = amplitude_of(record_at(trace, cavities, collapse, c));
        struct features steady;
        struct features precursor;
        long k;
        long dropped = -1;

        if (start < 1000 || late >= collapse || collapse + window >= trace->samples) {
            fail(name, "self-test quench placed too close to the record ends", c,
                 (double)collapse, (double)trace->samples);
            continue;
        }

        for (k = collapse; k <= collapse + window; k++) {
            if (amplitude_of(record_at(trace, cavities, k, c)) < 0.5 * before) {
                dropped = k;
                break;
            }
        }
        if (dropped >= 0 && (double)(dropped - collapse) / (double)window > worst.collapse)
            worst.collapse = (double)(dropped - collapse) / (double)window;
        if (dropped < 0)
            fail(name, "field not below half within the collapse time", c,
                 amplitude_of(record_at(trace, cavities, collapse + window, c)) / before, 0.5);

        if (fabs(before / cavity->probe_scale - 1.0) > 2.0 * SETTLE_AMPLITUDE)
            fail(name, "field not held through the precursor", c,
                 before / cavity->probe_scale - 1.0, 2.0 * SETTLE_AMPLITUDE);

        mean_features(trace, cavity, cavities, c, 0, start, &steady);
        mean_features(trace, cavity, cavities, c, late, collapse, &precursor);
        if ((precursor.dissipated - steady.dissipated) / steady.forward < worst.rise)
            worst.rise = (precursor.dissipated - steady.dissipated) / steady.forward;
        if (precursor.dissipated - steady.dissipated < PRECURSOR_VISIBLE * steady.forward)
            fail(name, "precursor rise in Pd too small", c,
                 (precursor.dissipated - steady.dissipated) / steady.forward,
                 PRECURSOR_VISIBLE);
    }
}

static void check_phase180(const char *name, const struct model *model,
                           const struct trace *trace)
{
    int cavities = model->config.cavities;
    int c = model->config.named_cavity;
    const struct cavity *cavity = &model->cavity[c];
    struct features mean;
    long positive = 0;
    long negative = 0;
    long k;

    mean_features(trace, cavity, cavities, c, 0, trace->samples, &mean);
    if (180.0 - fabs(mean.phase) > 10.0)
        fail(name, "mean probe-forward phase not near 180 degrees", c, mean.phase, 170.0);
    for (k = 0; k < trace->samples; k++) {
        struct features f;

        features_at(trace, cavity, cavities, k, c, &f);
        if (f.phase > 0.0)
            positive++;
        else
            negative++;
    }
    if (positive == 0 || negative == 0)
        fail(name, "phase never crosses the branch cut", c, (double)positive,
             (double)negative);
}

/* Cavities that do not differ between two scenarios must give identical records. */
static void check_same(const char *name, const struct model *model, const struct trace *a,
                       const struct trace *b, int skip_cavity, long skip_from)
{
    int cavities = model->config.cavities;
    long k;
    int c;

    for (c = 0; c < cavities; c++) {
        long end = c == skip_cavity ? skip_from : a->samples;

        for (k = 0; k < end; k++) {
            if (memcmp(record_at(a, cavities, k, c), record_at(b, cavities, k, c),
                       CHANNELS * sizeof(int16_t)) != 0) {
                fail(name, "record differs from the steady run", c, (double)k, (double)end);
                break;
            }
        }
    }
}

static void print_row(const char *label, const struct features *f)
{
    printf("  %-10s %9.1f %11.4g %11.4g %11.4g %8.3f %8.2f\n", label, f->amplitude, f->forward,
           f->reflected, f->dissipated, f->decay, f->phase);
}

static void print_figures(const struct model *model, const struct trace *trace)
{
    int cavities = model->config.cavities;
    const struct quench *quench = &model->quench[0];
    int c = quench->cavity;
    const struct cavity *cavity = &model->cavity[c];
    long start = quench->precursor_start;
    long collapse = quench->collapse;
    long window = collapse_window(cavity, model->config.collapse_us);
    long late = collapse - (collapse - start) / 10;
    struct features steady;
    struct features precursor;
    struct features falling;
    struct features collapsed;
    double mean = 0.0;
    double squares = 0.0;
    double window_squares = 0.0;
    double decay_squares = 0.0;
    double amplitude_squares = 0.0;
    double phase_squares = 0.0;
    double peak_dissipated = 0.0;
    double peak_decay = 0.0;
    double steady_dissipated = 0.0;
    double steady_decay = 0.0;
    long windows = 0;
    long count = start - 1;
    long k;

    mean_features(trace, cavity, cavities, c, start - 500, start, &steady);
    mean_features(trace, cavity, cavities, c, late, collapse, &precursor);
    mean_features(trace, cavity, cavities, c, collapse, collapse + window, &falling);
    mean_features(trace, cavity, cavities, c, trace->samples - 1000, trace->samples,
                  &collapsed);

    /* steady noise */
    for (k = 1; k < start; k++) {
        const int16_t *r = record_at(trace, cavities, k, c);
        double phase = atan2(r[PROBE_Q], r[PROBE_I]) - cavity->phase_probe;
        double error;
        struct features f;

        phase = atan2(sin(phase), cos(phase));
        features_at(trace, cavity, cavities, k, c, &f);
        error = f.amplitude / cavity->probe_scale - 1.0;
        if (fabs(f.dissipated) > steady_dissipated)
            steady_dissipated = fabs(f.dissipated);
        if (fabs(f.decay) > steady_decay)
            steady_decay = fabs(f.decay);
        mean += f.dissipated;
        squares += f.dissipated * f.dissipated;
        decay_squares += f.decay * f.decay;
        amplitude_squares += error * error;
        phase_squares += phase * phase;
    }
    mean /= (double)count;
    squares = squares / (double)count - mean * mean;
    for (k = 8; k + 8 <= start; k += 8) {
        double window_mean = 0.0;
        long j;

        for (j = k; j < k + 8; j++) {
            struct features f;

            features_at(trace, cavity, cavities, j, c, &f);
            window_mean += f.dissipated / 8.0;
        }
        window_squares += (window_mean - mean) * (window_mean - mean);
        windows++;
    }

    /* peaks */
    for (k = 1; k < trace->samples; k++) {
        struct features f;

        features_at(trace, cavity, cavities, k, c, &f);
        if (fabs(f.dissipated) > peak_dissipated)
            peak_dissipated = fabs(f.dissipated);
        if (f.decay > peak_decay)
            peak_decay = f.decay;
    }

    printf("figures: quench seed %" PRIu64 " cavity %d, f_half %.1f Hz, ku %.4g, "
           "tau_collapse %.1f us, precursor %ld samples\n",
           model->config.seed, c, cavity->w_half / (2.0 * PI), cavity_ku(cavity),
           cavity->tau_collapse * 1.0e6, collapse - start);
    printf("  %-10s %9s %11s %11s %11s %8s %8s\n", "interval", "A", "Pf", "Pr", "Pd", "D",
           "phi_deg");
    print_row("steady", &steady);
    print_row("precursor", &precursor);
    print_row("collapse", &falling);
    print_row("collapsed", &collapsed);
    printf("  steady rms: Pd %.3g, Pd over 8 samples %.3g, D %.2f, A %.2e, probe phase %.4f deg\n",
           sqrt(squares), sqrt(window_squares / (double)windows),
           sqrt(decay_squares / (double)count), sqrt(amplitude_squares / (double)count),
           sqrt(phase_squares / (double)count) * 180.0 / PI);
    printf("  peaks: steady |Pd| %.3g, steady |D| %.1f, record |Pd| %.3g, record D %.1f\n",
           steady_dissipated, steady_decay, peak_dissipated, peak_decay);
}

/* Quench the narrowest and the widest cavity of seed 1 to bracket the signal levels. */
static int figure_runs(void)
{
    struct config config;
    struct model model;
    struct trace trace = {0, NULL, NULL};
    int narrowest = 0;
    int widest = 0;
    int pass;
    int c;

    memset(&config, 0, sizeof(config));
    config.scenario = SCENARIO_STEADY;
    config.seed = 1;
    config.cavities = 8;
    config.samples = 16000;
    if (model_init(&model, &config))
        return -1;
    for (c = 1; c < config.cavities; c++) {
        if (model.cavity[c].w_half < model.cavity[narrowest].w_half)
            narrowest = c;
        if (model.cavity[c].w_half > model.cavity[widest].w_half)
            widest = c;
    }

    config.scenario = SCENARIO_QUENCH;
    config.quench_at = 10000;
    config.precursor = 2000;
    for (pass = 0; pass < 2; pass++) {
        config.named_cavity = pass == 0 ? narrowest : widest;
        if (run_trace(&config, &model, &trace))
            return -1;
        check_headroom("figures", &model, &trace);
        check_settled("figures", &model, &trace);
        check_balance("figures", &model, &trace);
        check_quenches("figures", &model, &trace);
        print_figures(&model, &trace);
        free_trace(&trace);
    }
    return 0;
}

static int selftest(void)
{
    const int seeds = 8;
    int seed;

    if (figure_runs())
        return 2;

    for (seed = 1; seed <= seeds; seed++) {
        struct config base;
        struct model steady_model;
        struct model model;
        struct trace steady = {0, NULL, NULL};
        struct trace again = {0, NULL, NULL};
        struct trace trace = {0, NULL, NULL};
        char name[64];
        int cavities;

        for (cavities = 8; cavities >= 1; cavities -= 7) {
            memset(&base, 0, sizeof(base));
            base.seed = (uint64_t)seed;
            base.cavities = cavities;
            base.samples = 16000;
            base.named_cavity = cavities > 1 ? seed % cavities : 0;
            base.quench_at = 10000;
            base.precursor = 1000 + 700 * seed;
            base.second_cavity = (base.named_cavity + 3) % cavities;
            base.second_at = 12500;
            base.second_precursor = 2500;

            /* steady */
            base.scenario = SCENARIO_STEADY;
            snprintf(name, sizeof(name), "steady/%d/c%d", seed, cavities);
            if (run_trace(&base, &steady_model, &steady))
                return 2;
            check_headroom(name, &steady_model, &steady);
            check_settled(name, &steady_model, &steady);
            check_balance(name, &steady_model, &steady);

            /* determinism */
            if (run_trace(&base, &model, &again))
                return 2;
            if (trace_hash(&steady, cavities) != trace_hash(&again, cavities))
                fail(name, "second run with the same seed differs", -1, 0.0, 0.0);
            free_trace(&again);
            base.seed += 1000;
            if (run_trace(&base, &model, &again))
                return 2;
            if (trace_hash(&steady, cavities) == trace_hash(&again, cavities))
                fail(name, "another seed gives the same record", -1, 0.0, 0.0);
            base.seed -= 1000;
            free_trace(&again);

            /* quench */
            base.scenario = SCENARIO_QUENCH;
            snprintf(name, sizeof(name), "quench/%d/c%d", seed, cavities);
            if (run_trace(&base, &model, &trace))
                return 2;
            check_headroom(name, &model, &trace);
            check_settled(name, &model, &trace);
            check_balance(name, &model, &trace);
            check_quenches(name, &model, &trace);
            check_same(name, &model, &steady, &trace, base.named_cavity,
                       base.quench_at - base.precursor);
            free_trace(&trace);

            /* phase180 */
            base.scenario = SCENARIO_PHASE180;
            snprintf(name, sizeof(name), "phase180/%d/c%d", seed, cavities);
            if (run_trace(&base, &model, &trace))
                return 2;
            check_headroom(name, &model, &trace);
            check_settled(name, &model, &trace);
            check_balance(name, &model, &trace);
            check_phase180(name, &model, &trace);
            check_same(name, &model, &steady, &trace, base.named_cavity, 0);
            free_trace(&trace);

            /* multi */
            if (cavities > 1) {
                base.scenario = SCENARIO_MULTI;
                snprintf(name, sizeof(name), "multi/%d/c%d", seed, cavities);
                if (run_trace(&base, &model, &trace))
                    return 2;
                check_headroom(name, &model, &trace);
                check_settled(name, &model, &trace);
                check_balance(name, &model, &trace);
                check_quenches(name, &model, &trace);
                if (model.quenches != 2)
                    fail(name, "expected two quenches", -1, (double)model.quenches, 2.0);
                free_trace(&trace);
            }

            free_trace(&steady);
        }
    }

    /* one long steady record covering the slow microphonics */
    {
        struct config config;
        struct model model;
        struct trace trace = {0, NULL, NULL};

        memset(&config, 0, sizeof(config));
        config.scenario = SCENARIO_STEADY;
        config.seed = 99;
        config.cavities = 8;
        config.samples = 200000;
        if (run_trace(&config, &model, &trace))
            return 2;
        check_headroom("steady/99/long", &model, &trace);
        check_settled("steady/99/long", &model, &trace);
        check_balance("steady/99/long", &model, &trace);
        free_trace(&trace);
    }

    printf("worst cases over all runs:\n");
    printf("  field error before the event   %.4f relative, %.3f degrees (limits %.2f, %.1f)\n",
           worst.amplitude, worst.phase, SETTLE_AMPLITUDE, SETTLE_PHASE);
    printf("  energy balance error           %.3f of its limit\n", worst.balance);
    printf("  peak output                    %.3f of full scale (limit %.2f)\n", worst.peak,
           HEADROOM);
    printf("  time to half field             %.3f of the collapse window\n", worst.collapse);
    printf("  precursor Pd rise              %.3f of steady Pf (limit %.2f)\n", worst.rise,
           PRECURSOR_VISIBLE);
    if (failures) {
        printf("envelope self-test: %d failures\n", failures);
        return 1;
    }
    printf("envelope self-test: all checks passed\n");
    return 0;
}

/* COMMAND LINE */
static void usage(void)
{
    fprintf(stderr,
            "usage: gq_envelope --scenario steady|quench|phase180|multi --seed N\n"
            "                   --cavities C --samples S --out FILE [--events FILE]\n"
            "                   [--calib FILE] [--quench-cavity K] [--quench-at SAMPLE]\n"
            "                   [--precursor SAMPLES] [--second-cavity K]\n"
            "                   [--second-at SAMPLE] [--second-precursor SAMPLES]\n"
            "                   [--collapse-us T]\n"
            "       gq_envelope --selftest\n");
}

static int parse_long(const char *text, long *value)
{
    char *end;

    errno = 0;
    *value = strtol(text, &end, 10);
    return errno != 0 || end == text || *end != '\0' ? -1 : 0;
}

int main(int argc, char **argv)
{
    struct config config;
    struct model model;
    const char *out = NULL;
    const char *events = NULL;
    const char *calib = NULL;
    int have_scenario = 0;
    int have_seed = 0;
    long named = -1;
    long quench_at = -1;
    long precursor = 1000;
    long second = -1;
    long second_at = -1;
    long second_precursor = -1;
    long value;
    int i;

    memset(&config, 0, sizeof(config));
    config.cavities = -1;
    config.samples = -1;

    for (i = 1; i < argc; i++) {
        const char *option = argv[i];
        const char *argument = i + 1 < argc ? argv[i + 1] : NULL;

        if (strcmp(option, "--selftest") == 0)
            return selftest();
        if (!argument) {
            usage();
            return 2;
        }
        i++;

        if (strcmp(option, "--scenario") == 0) {
            int s;

            for (s = 0; s < 4; s++)
                if (strcmp(argument, scenario_names[s]) == 0)
                    break;
            if (s == 4) {
                fprintf(stderr, "gq_envelope: unknown scenario %s\n", argument);
                return 2;
            }
            config.scenario = (enum scenario)s;
            have_scenario = 1;
            continue;
        }
        if (strcmp(option, "--out") == 0) {
            out = argument;
            continue;
        }
        if (strcmp(option, "--events") == 0) {
            events = argument;
            continue;
        }
        if (strcmp(option, "--calib") == 0) {
            calib = argument;
            continue;
        }
        if (strcmp(option, "--collapse-us") == 0) {
            char *end;

            config.collapse_us = strtod(argument, &end);
            if (end == argument || *end != '\0' || config.collapse_us < 10.0 ||
                config.collapse_us > 1000.0) {
                fprintf(stderr, "gq_envelope: --collapse-us must be 10 to 1000\n");
                return 2;
            }
            continue;
        }

        if (parse_long(argument, &value) || value < 0) {
            fprintf(stderr, "gq_envelope: bad value for %s: %s\n", option, argument);
            return 2;
        }
        if (strcmp(option, "--seed") == 0) {
            config.seed = (uint64_t)value;
            have_seed = 1;
        } else if (strcmp(option, "--cavities") == 0) {
            config.cavities = (int)(value > MAX_CAVITIES ? MAX_CAVITIES + 1 : value);
        } else if (strcmp(option, "--samples") == 0) {
            config.samples = value;
        } else if (strcmp(option, "--quench-cavity") == 0) {
            named = value;
        } else if (strcmp(option, "--quench-at") == 0) {
            quench_at = value;
        } else if (strcmp(option, "--precursor") == 0) {
            precursor = value;
        } else if (strcmp(option, "--second-cavity") == 0) {
            second = value;
        } else if (strcmp(option, "--second-at") == 0) {
            second_at = value;
        } else if (strcmp(option, "--second-precursor") == 0) {
            second_precursor = value;
        } else {
            fprintf(stderr, "gq_envelope: unknown option %s\n", option);
            usage();
            return 2;
        }
    }

    if (!have_scenario || !have_seed || config.cavities < 0 || config.samples < 0 || !out) {
        usage();
        return 2;
    }

    /* defaults */
    if (named < 0)
        named = (config.cavities - 1) / 2;
    if (quench_at < 0)
        quench_at = config.scenario == SCENARIO_MULTI ? config.samples / 2
                                                      : 3 * config.samples / 4;
    if (second < 0)
        second = (named + (config.cavities + 1) / 2) % (config.cavities > 0 ? config.cavities : 1);
    if (second_at < 0)
        second_at = 3 * config.samples / 4;
    if (second_precursor < 0)
        second_precursor = precursor;
    config.named_cavity = (int)(named > MAX_CAVITIES ? MAX_CAVITIES : named);
    config.quench_at = quench_at;
    config.precursor = precursor;
    config.second_cavity = (int)(second > MAX_CAVITIES ? MAX_CAVITIES : second);
    config.second_at = second_at;
    config.second_precursor = second_precursor;

    if (model_init(&model, &config))
        return 2;
    if (events && write_events(&model, events))
        return 1;
    if (calib && write_calibration(&model, calib))
        return 1;
    if (write_records(&model, out))
        return 1;
    return 0;
}
