#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gq_arith.h"
#include "gq_model.h"
#include "gq_net.h"
#include "gqm_regs.h"

#define TICK_CYCLES 1332
#define INIT_BANK_WORDS 512
#define INIT_RING_LIMIT 1024
#define CLEAR_KEY 0xC1EA5AFEu
#define CLEAR_WINDOW 64
#define TRIP_FIFO_DEPTH 16
#define PM_DEPTH 512
#define RECENT_TICKS 64
#define WITHHOLD_LIMIT 32
#define NEVER (-(1LL << 62))
#define WRITE_SPAN 33 /* cycles after a closing sample in which a NORM or CAL write zeroes its window */

/* input slice and stall bound */
#define SLICE_ENTRIES 2
#define STALL_LIMIT 4096
#define PORT_LOG 64     /* beats transferred and s_axis_tready seen, kept by cycle */
#define EXIT_LOG 1024   /* beats taken from the slice, for gqm_slice_exit */
#define READ_LATENCY 41 /* an evaluation that does not wait takes cavity 0's features */
#define START_LATENCY 39 /* start of an evaluation on a free network */

/* trip causes, as in REC0 6:4 */
#define TRIP_NET 0x1
#define TRIP_BACKSTOP 0x2
#define TRIP_POLICY 0x4

/* how long after its event cycle the block may set a latch */
#define POLICY_BOUND 8

#define CONDITION_DELAY 24 /* from a sample's acceptance to the edge that changes the condition */
#define HIT_DELAY 25       /* from a sample's acceptance to the trip cycle of its hit */
#define BACKSTOP_STEPS 64

/* STATE */

struct sticky {
    uint32_t value;
    long long cycle; /* cycle of the latest event */
    uint32_t now;    /* bits set by events in that cycle */
};

struct counter {
    uint32_t value;
    long long cycle;
    uint32_t now; /* increments in that cycle */
};

struct stream {
    int synced;
    uint16_t expected; /* next sequence number while synced */
    int in_window;     /* samples 0 to 6 of the current window accepted */
    long long accept_cycle; /* latest sample */
    long long accept_time;
    long long window_time; /* last completed window or synchronization */
    int current_invalid;
    struct gq_sample_values window[8];

    int have_previous; /* previous sample for D and dE */
    uint16_t previous_seq;
    struct gq_sample_values previous;

    int pending; /* a complete window waits for its trigger */
    uint16_t pending_window;
    int pending_invalid;
    int8_t pending_features[GQ_N_FEAT];

    /* latest closed window, for the writes up to WRITE_SPAN cycles after it */
    long long sample0_cycle;
    long long close_cycle;
    int close_saturations;
    int closed_eval; /* evaluation that took it, or -1 */
    int zeroed;
};

/* status bits and counts waiting for the edge that sets them */
#define EDGE_QUEUE 128
#define FAULT_FRAME_KIND 3

struct edge_change {
    long long edge;
    struct sticky *sticky;
    uint32_t bits;
    struct counter *counter;
};

/* armed flag as reads see it, from the changes at the edges before the read */
#define FLAG_LOG 16

struct flag_change {
    long long edge;
    int value;
};

/* DISARM_CAUSE changes by the edge that makes them, an event's bits at the
   edge that ends the cycle after it and a W1C at the edge that completes it */
#define CAUSE_LOG 32

struct cause_change {
    long long edge; /* the edge that ends this cycle */
    uint32_t set;
    uint32_t clear;
};

struct evaluation {
    long long ref_cycle;
    uint8_t valid_mask;
    uint64_t features[GQ_MAX_CAV];
    int8_t scores[GQ_MAX_CAV];
    uint32_t flags;
    uint32_t tick[24];
    uint32_t tick_mask[24];
    uint8_t withheld;                /* cavities whose decision never came */
    int8_t decided[GQ_MAX_CAV];      /* SCORE after the evaluation's decisions */
    long long miss_cycle;            /* cycle of its deadline miss, or 0 */
    uint32_t index;                  /* t of the network */
    int flushed;                     /* recovered at the stall bound before its read ended */
    int bank;
    long long start_cycle;
    long long end_cycle; /* the edge that ends this cycle ends the evaluation */
    uint8_t broken;      /* cavities whose count it leaves at 0, after a break before its end */
};

/* LATENCY TABLE */
struct latency_row {
    int n_cav;
    int n_ch;
    int n_layers;
    int first_decision; /* decision latency of cavity 0 on a free network */
    int held_start;     /* start of a trigger held over the init pass, from cycle 1 after reset */
    int waiting_start;  /* start of a waiting evaluation after the cycle of the end before it */
};

static const struct latency_row latency_rows[] = {
    {8, 32, 6, 493, 599, 85},  {1, 16, 4, 115, 555, 41}, {8, 32, 8, 687, 1111, 85}, {3, 16, 8, 191, 811, 41},
    {5, 32, 5, 276, 599, 85},  {2, 16, 7, 172, 555, 41}, {8, 16, 6, 179, 555, 41},  {4, 32, 4, 205, 599, 85},
    {6, 16, 5, 134, 555, 41},  {7, 32, 7, 526, 983, 85},
};

struct withhold {
    int index;
    int cav;
};

/* record states, as gqm_trip_get returns them */
#define RECORD_PUSHED 0
#define RECORD_LOST 1
#define RECORD_WAITING 2

struct trip_record {
    uint32_t rec[5];
    long long cycle; /* trip cycle */
    long long push_cycle;
    int cav;
    int state;
    int bound;
};

/* window buffers, one per window parity */
#define BUFFER_FREE 0
#define BUFFER_OPEN 1      /* held by the open window */
#define BUFFER_TRIGGERED 2 /* held until its evaluation reads it, release not seen */

struct window_buffer {
    int state;
    uint16_t window;
    int eval; /* evaluation that reads it, once triggered */
};

/* place of the next beat in a packet */
#define PLACE_BEAT0 0
#define PLACE_BEAT1 1
#define PLACE_DROP 2 /* after a beat 1 without TLAST, up to a beat with TLAST */

/* a beat transferred at the port, held until the slice output takes it */
struct port_beat {
    long long cycle;
    uint16_t seq;
    int cav;
    int last;
    int place;
    int has_sample; /* beat 1 of a sample whose data the testbench gave */
    int sample_cav;
    int16_t iq[6];
};

/* outcome of the slice output in one cycle, for the ready of the next */
struct output_step {
    long long cycle;
    int rule;     /* GQM_READY_* of the beat at the output */
    int reason;   /* GQM_BEAT_* */
    int taken;
    int observed; /* decided by the s_axis_tready seen in the next cycle */
    long long detail[5];
};

/* a sample's backstop result on its way to the condition or the latch */
struct backstop_step {
    long long cycle; /* the edge that ends this cycle applies it */
    int cav;
    int kind; /* STEP_* */
};

#define STEP_CLEAR 0
#define STEP_SET 1
#define STEP_TRIP 2

struct decision {
    int latch;
    int count;
    long long cleared_cycle;
    int record; /* index of the cavity's latest record, or -1 */
    long long record_cycle;
};

struct model {
    struct gq_net_config config;
    long long now;
    long long reset_cycle;
    char error[160];

    /* registers */
    uint32_t scratch;
    uint32_t cav_en;
    uint32_t policy;
    uint32_t stale_limit;
    uint32_t skew_limit;
    uint32_t stale_limit_before; /* in effect up to the cycle of the latest limit write */
    uint32_t skew_limit_before;
    long long limit_cycle;
    long long limit_time;
    uint32_t deadline;
    long long deadline_cycle; /* latest DEADLINE write */
    uint32_t digest;
    uint32_t digest_before; /* DIGEST before its latest write */
    long long digest_cycle; /* cycle of that write */
    uint32_t trip_hi;
    uint32_t trip_lo;
    uint32_t persist;
    uint32_t irq_enable;
    uint32_t bank_addr;
    uint32_t bank_data[8];
    uint32_t bank_status;
    uint32_t pm_ctrl;
    uint32_t pm_post;
    uint32_t dma_addr_lo;
    uint32_t dma_addr_hi;
    uint32_t norm_off[GQ_MAX_CAV][GQ_N_FEAT];
    uint32_t norm_scl[GQ_MAX_CAV][GQ_N_FEAT];
    uint32_t cal[GQ_MAX_CAV][4]; /* KF KR KU PHI_REF */
    uint32_t bs[GQ_MAX_CAV][3];  /* PD D PR */
    struct sticky irq_status;
    struct sticky module_fault;
    uint32_t cause_base; /* DISARM_CAUSE before the changes in cause_log */
    struct cause_change cause_log[CAUSE_LOG];
    int cause_changes;
    long long last_event_edge; /* edge of the latest disarm event */
    struct sticky fifo_ovf;
    struct sticky fault_cause[GQ_MAX_CAV];
    struct edge_change edges[EDGE_QUEUE];
    int edge_count;
    struct counter counters[16]; /* 0x180 to 0x1BC */
    struct counter fault_cav[GQ_MAX_CAV];
    struct counter sat_cav[GQ_MAX_CAV];
    uint32_t refill[GQ_MAX_CAV];
    int score[GQ_MAX_CAV];
    long long last_refill_restart;
    long long refill_restart_cycle[GQ_MAX_CAV];
    uint32_t refill_before[GQ_MAX_CAV]; /* count before that restart */
    long long write_break[GQ_MAX_CAV]; /* latest NORM or CAL write */
    int refill_free; /* ARM_STATUS bit 9 of the latest swap is free */
    int refill_next; /* oldest evaluation whose refill step is still to come */

    /* schedule timing */
    struct latency_row latency;
    int have_latency;
    long long last_end; /* end cycle of the latest evaluation, or NEVER */

    /* arm monitor */
    int armed; /* after the latest edge the model has taken */
    int flag_base; /* flag before the changes in flag_log */
    struct flag_change flag_log[FLAG_LOG];
    int flag_changes;
    long long fell_cycle; /* latest disarming event of an armed block */
    long long release_cycle; /* trigger reference cycle of a CAV_EN release, or NEVER */
    int active_bank;
    int swap_pending;
    int swap_target;
    int swap_count;
    uint32_t swap_outcome; /* ARM_STATUS 12:8 */
    long long swap_cycle;
    long long bank_restart; /* latest walk restart by a bank port write */
    long long access_cycle; /* first access cycle of the open BANK_CMD, or NEVER */
    uint32_t access_command;
    int access_active; /* active bank as the open command compares it */
    int crc_known;
    uint32_t crc_result;
    long long ecc_cycle[3];

    /* banks and network */
    gq_bank_t bank[2];
    int weights_bank; /* bank parsed into weights, or -1 */
    struct gq_weights weights;
    struct gq_history *history;
    uint32_t eval_index;

    /* stream and trigger */
    struct stream stream[GQ_MAX_CAV];
    int window_open;
    uint16_t open_window;
    long long open_cycle;
    long long stalls; /* stall cycles since reset */
    long long last_stall;
    int stall_run; /* consecutive stall cycles reported by gqm_stall */
    int have_triggered;
    uint16_t last_triggered;
    long long trigger_cycle;
    long long idle_cycle; /* first cycle with no enabled cavity synchronized, or NEVER */

    /* window buffers and beats at the port */
    struct window_buffer buffers[2];
    int beat_place;
    long long last_beat;
    long long untied_miss; /* latest reported miss not tied to an evaluation */
    int lost[WITHHOLD_LIMIT]; /* evaluations whose release never reaches the ingest */
    int lost_count;
    int release_first;        /* first evaluation whose release counts, after a recovery */

    /* input slice */
    int port_mode; /* beats come from gqm_beat and leave through the slice */
    struct port_beat beats[PORT_LOG];
    int beat_first; /* oldest beat not taken */
    int beat_count;
    long long seen_cycle[PORT_LOG];
    int seen_ready[PORT_LOG];
    long long out_next; /* first cycle of the slice output not yet processed */
    int run;            /* consecutive stall cycles */
    int pair_bad;       /* beat 0 named a cavity out of range, so its beat 1 is dropped */
    struct output_step last_step;
    int reads_ended;
    long long recovery_cycle;
    int recoveries;
    long long exit_port[EXIT_LOG]; /* beats taken: port cycle, first cycle at the output, take */
    long long exit_head[EXIT_LOG];
    long long exit_take[EXIT_LOG];
    int exit_next;
    long long last_take;

    /* decision path */
    struct decision decision[GQ_MAX_CAV];
    int backstop;
    struct backstop_step steps[BACKSTOP_STEPS]; /* in cycle order */
    int step_count;
    int clear_open;
    long long clear_cycle;
    int fifo_count;
    int fifo_head; /* slot of fifo_index holding the oldest record */
    int fifo_index[TRIP_FIFO_DEPTH];

    /* timing */
    int have_tick;
    long long tick_cycle;
    long long tick_time;
    long long recent_ticks[RECENT_TICKS];
    long long recent_times[RECENT_TICKS];
    int recent_count;
    int recent_next;

    /* logs */
    struct evaluation *evals;
    int eval_count;
    int eval_capacity;
    struct trip_record *trips;
    int trip_count;
    int trip_capacity;
    int first_waiting; /* no record below this index waits for its push */
    int deciding; /* the evaluation being decided is not marked by its own trips */

    /* withheld decisions */
    struct withhold withholds[WITHHOLD_LIMIT];
    int withhold_count;
    int late[WITHHOLD_LIMIT]; /* evaluations still owing a miss */
    int late_count;
};

static struct model *model;

/* HELPERS */

/* the longest init pass: a bank, a post-mortem memory or the largest history ring */
static long long init_cycles(void)
{
    long long ring = (long long)model->config.n_cav << model->config.n_layers;

    if (ring > INIT_RING_LIMIT)
        ring = INIT_RING_LIMIT;
    return ring > INIT_BANK_WORDS ? ring : INIT_BANK_WORDS;
}

static void note_error(const char *message)
{
    if (model && !model->error[0])
        snprintf(model->error, sizeof(model->error), "%s", message);
}

static void sticky_set(struct sticky *reg, uint32_t bits, long long cycle)
{
    if (reg->cycle != cycle) {
        reg->cycle = cycle;
        reg->now = 0;
    }
    reg->now |= bits;
    reg->value |= bits;
}

/* An event in the same cycle as the clear keeps its bit. */
static void sticky_clear(struct sticky *reg, uint32_t bits, long long cycle)
{
    uint32_t keep = reg->cycle == cycle ? reg->now : 0;

    reg->value &= ~bits | keep;
}

static void counter_add(struct counter *counter, uint32_t amount, long long cycle)
{
    if (counter->cycle != cycle) {
        counter->cycle = cycle;
        counter->now = 0;
    }
    counter->now += amount;
    counter->value = counter->value > UINT32_MAX - amount ? UINT32_MAX : counter->value + amount;
}

static void counter_clear(struct counter *counter, long long cycle)
{
    counter->value = counter->cycle == cycle ? counter->now : 0;
}

/* DISARM_CAUSE as it stands in a cycle, from the changes at the edges before
   it. At one edge a set wins over a clear. */
static uint32_t cause_in(long long cycle)
{
    uint32_t value = model->cause_base;
    int k;

    for (k = 0; k < model->cause_changes; k++) {
        const struct cause_change *change = &model->cause_log[k];

        if (change->edge < cycle)
            value = (value & ~change->clear) | change->set;
    }
    return value;
}

static uint32_t cause_final(void)
{
    return cause_in(1LL << 62);
}

static void cause_change(long long edge, uint32_t set, uint32_t clear)
{
    struct cause_change *change;
    int k;

    /* fold changes older than any that can still meet a new one */
    while (model->cause_changes == CAUSE_LOG ||
           (model->cause_changes && model->cause_log[0].edge < model->now - 8)) {
        model->cause_base = (model->cause_base & ~model->cause_log[0].clear) | model->cause_log[0].set;
        memmove(model->cause_log, model->cause_log + 1, (size_t)(model->cause_changes - 1) * sizeof(*change));
        model->cause_changes--;
    }
    for (k = model->cause_changes;
         k > 0 && (model->cause_log[k - 1].edge > edge || (model->cause_log[k - 1].edge == edge && !set)); k--)
        model->cause_log[k] = model->cause_log[k - 1];
    change = &model->cause_log[k];
    change->edge = edge;
    change->set = set;
    change->clear = clear;
    model->cause_changes++;
}

/* The flag as a read in the cycle returns it. A change at a later edge is not yet seen, and at
   one edge the change logged last wins. */
static int armed_in(long long cycle)
{
    int value = model->flag_base;
    int k;

    for (k = 0; k < model->flag_changes; k++)
        if (model->flag_log[k].edge < cycle)
            value = model->flag_log[k].value;
    return value;
}

static void flag_change(long long edge, int value)
{
    struct flag_change *change;
    int k;

    while (model->flag_changes == FLAG_LOG ||
           (model->flag_changes && model->flag_log[0].edge < model->now - 8)) {
        model->flag_base = model->flag_log[0].value;
        memmove(model->flag_log, model->flag_log + 1, (size_t)(model->flag_changes - 1) * sizeof(*change));
        model->flag_changes--;
    }
    for (k = model->flag_changes; k > 0 && model->flag_log[k - 1].edge > edge; k--)
        model->flag_log[k] = model->flag_log[k - 1];
    change = &model->flag_log[k];
    change->edge = edge;
    change->value = value;
    model->flag_changes++;
}

static void at_edge(long long edge, struct sticky *sticky, uint32_t bits, struct counter *counter)
{
    struct edge_change *change;

    if (model->edge_count == EDGE_QUEUE) {
        note_error("edge queue full");
        return;
    }
    change = &model->edges[model->edge_count++];
    change->edge = edge;
    change->sticky = sticky;
    change->bits = bits;
    change->counter = counter;
}

static struct counter *counter_at(int offset)
{
    return &model->counters[(offset - GQ_R_ECC_CORR_WBANK) / 4];
}

static int enabled(int cav)
{
    return (model->cav_en >> cav) & 1;
}

static uint32_t cav_mask_all(void)
{
    return (1u << model->config.n_cav) - 1u;
}

static int8_t signed8(uint32_t value)
{
    return (int8_t)(uint8_t)value;
}

static void timestamp_at(long long cycle, uint64_t *time, uint32_t *offset)
{
    long long since;

    if (model->have_tick) {
        *time = (uint64_t)model->tick_time;
        since = cycle - model->tick_cycle;
    } else {
        *time = 0;
        since = cycle - model->reset_cycle;
    }
    if (since < 0)
        since = 0;
    *offset = since > 65535 ? 65535u : (uint32_t)since;
}

static int tick_between(long long after, long long until)
{
    int k;

    for (k = 0; k < model->recent_count; k++)
        if (model->recent_ticks[k] > after && model->recent_ticks[k] <= until)
            return 1;
    return 0;
}

/* Later events that fall inside an evaluation's decision window make its
   outcome free, so mark the evaluations still inside their window. */
static void mark_evaluations(long long cycle, uint32_t flag)
{
    int k;

    for (k = model->eval_count - 1; k >= 0; k--) {
        struct evaluation *eval = &model->evals[k];

        if (eval->ref_cycle + (long long)model->deadline < cycle)
            break;
        if (cycle >= eval->ref_cycle)
            eval->flags |= flag;
    }
}

/* The restart takes effect at the edge that ends the cycle given. */
static void refill_restart(int cav, long long cycle)
{
    if (model->refill_restart_cycle[cav] != cycle)
        model->refill_before[cav] = model->refill[cav];
    model->refill_restart_cycle[cav] = cycle;
    model->refill[cav] = 0;
    model->last_refill_restart = cycle;
    mark_evaluations(cycle, GQM_FLAG_REFILL_FREE);
}

/* A fault or a NORM or CAL write breaks the history, so every evaluation that ends at or after
   the edge of the restart leaves the count at 0. */
static void refill_break(int cav, long long cycle)
{
    int k;

    for (k = model->refill_next; k < model->eval_count; k++)
        if (model->evals[k].end_cycle >= cycle)
            model->evals[k].broken |= (uint8_t)(1u << cav);
    refill_restart(cav, cycle);
}

/* TRIPS */

/* timestamp and offset as they stood in a past cycle */
static void timestamp_in(long long cycle, uint64_t *time, uint32_t *offset)
{
    long long latest = NEVER;
    long long since;
    int k;

    *time = 0;
    for (k = 0; k < model->recent_count; k++)
        if (model->recent_ticks[k] <= cycle && model->recent_ticks[k] > latest) {
            latest = model->recent_ticks[k];
            *time = (uint64_t)model->recent_times[k];
        }
    since = cycle - (latest == NEVER ? model->reset_cycle : latest);
    if (since < 0)
        since = 0;
    *offset = since > 65535 ? 65535u : (uint32_t)since;
}

/* The trip cycle of a backstop hit is exact. */
static int record_bound(uint32_t cause)
{
    if (cause & TRIP_NET)
        return (int)model->deadline + POLICY_BOUND;
    return cause & TRIP_POLICY ? POLICY_BOUND : 0;
}

/* A record is made in its trip cycle and pushed at the edge that ends the next
   cycle, after any TRIP_POP of that cycle, so its FIFO slot, TRIP_COUNT and the
   interrupt bits wait until the model has taken every input of that cycle. */
static void new_record(int cav, uint32_t cause, long long trip_cycle)
{
    struct decision *decision = &model->decision[cav];
    struct trip_record *record;

    if (model->trip_count == model->trip_capacity) {
        model->trip_capacity = model->trip_capacity ? 2 * model->trip_capacity : 64;
        model->trips = (struct trip_record *)realloc(model->trips, (size_t)model->trip_capacity * sizeof(*model->trips));
        if (!model->trips) {
            fprintf(stderr, "gq_model: out of memory\n");
            exit(2);
        }
    }
    record = &model->trips[model->trip_count];
    memset(record, 0, sizeof(*record));
    record->rec[0] = (uint32_t)cav | cause << 4 | (uint32_t)model->armed << 8 |
                     ((uint32_t)model->score[cav] & 0xFFu) << 16;
    record->cycle = trip_cycle;
    record->push_cycle = trip_cycle + 1;
    record->cav = cav;
    record->state = RECORD_WAITING;
    record->bound = record_bound(cause);
    decision->record = model->trip_count;
    decision->record_cycle = trip_cycle;
    model->trip_count++;
}

static void push_record(struct trip_record *record)
{
    uint64_t time;
    uint32_t offset;
    long long cycle = record->push_cycle;

    timestamp_in(record->cycle, &time, &offset);
    record->rec[1] = model->digest_cycle >= record->cycle ? model->digest_before : model->digest;
    record->rec[2] = (uint32_t)time;
    record->rec[3] = (uint32_t)(time >> 32);
    record->rec[4] = offset;

    counter_add(counter_at(GQ_R_TRIP_COUNT), 1, cycle);
    sticky_set(&model->irq_status, 1u << 0, cycle);
    if (model->fifo_count == TRIP_FIFO_DEPTH) {
        record->state = RECORD_LOST;
        sticky_set(&model->fifo_ovf, 1u << GQ_TRIP_FIFO_OVF, cycle);
        sticky_set(&model->irq_status, 1u << 10, cycle);
    } else {
        model->fifo_index[(model->fifo_head + model->fifo_count) % TRIP_FIFO_DEPTH] = (int)(record - model->trips);
        model->fifo_count++;
        record->state = RECORD_PUSHED;
    }
}

/* Pushes every waiting record whose push edge comes before the cycle, by edge
   and then in cavity order. */
static void push_waiting(long long before)
{
    for (;;) {
        struct trip_record *next = NULL;
        int k;

        for (k = model->first_waiting; k < model->trip_count; k++) {
            struct trip_record *record = &model->trips[k];

            if (record->state != RECORD_WAITING || record->push_cycle >= before)
                continue;
            if (!next || record->push_cycle < next->push_cycle ||
                (record->push_cycle == next->push_cycle && record->cav < next->cav))
                next = record;
        }
        if (!next)
            break;
        push_record(next);
    }
    while (model->first_waiting < model->trip_count && model->trips[model->first_waiting].state != RECORD_WAITING)
        model->first_waiting++;
}

static void set_trip(int cav, uint32_t cause, long long cycle, long long trip_cycle)
{
    struct decision *decision = &model->decision[cav];

    if (!enabled(cav))
        return;
    if (decision->latch) {
        /* two trips in one cycle make one record */
        if (decision->record >= 0 && decision->record_cycle == trip_cycle) {
            struct trip_record *record = &model->trips[decision->record];

            record->rec[0] |= cause << 4;
            record->bound = record_bound(record->rec[0] >> 4 & 7);
        }
        return;
    }
    decision->latch = 1;
    if (!model->deciding)
        mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
    /* the clear lost, so the latch never fell */
    if (decision->cleared_cycle == trip_cycle)
        return;
    new_record(cav, cause, trip_cycle);
}

/* BACKSTOP */

static void backstop_push(int cav, int kind, long long cycle)
{
    int k;

    if (model->step_count == BACKSTOP_STEPS) {
        note_error("backstop delay line full");
        return;
    }
    for (k = model->step_count; k > 0 && model->steps[k - 1].cycle > cycle; k--)
        model->steps[k] = model->steps[k - 1];
    model->steps[k].cycle = cycle;
    model->steps[k].cav = cav;
    model->steps[k].kind = kind;
    model->step_count++;
}

static long long backstop_due(long long last)
{
    if (!model->step_count || model->steps[0].cycle > last)
        return NEVER;
    return model->steps[0].cycle;
}

/* The oldest step takes effect at the edge that ends its cycle, after every input of that
   cycle, so a clear in that cycle still sees the condition as it was. */
static void backstop_apply(void)
{
    struct backstop_step step = model->steps[0];
    int records = model->trip_count;

    model->step_count--;
    memmove(model->steps, model->steps + 1, (size_t)model->step_count * sizeof(step));
    if (!enabled(step.cav))
        return;
    if (step.kind == STEP_CLEAR) {
        model->backstop &= ~(1 << step.cav);
        return;
    }
    if (step.kind == STEP_SET) {
        model->backstop |= 1 << step.cav;
        return;
    }
    set_trip(step.cav, TRIP_BACKSTOP, step.cycle, step.cycle);

    /* armed flag as it reads in the trip cycle */
    if (model->trip_count > records) {
        struct trip_record *record = &model->trips[model->trip_count - 1];

        record->rec[0] = (record->rec[0] & ~(1u << 8)) | (uint32_t)armed_in(step.cycle) << 8;
    }
}

static int policy_dropping(void)
{
    return !model->armed && (model->policy & 1);
}

static void apply_policy(long long cycle)
{
    long long trip_cycle;
    int c;

    if (!policy_dropping())
        return;
    /* A written register reads its new value in the next cycle, while the armed flag falls
       at the end of the cycle after its disarming event. */
    trip_cycle = model->fell_cycle >= cycle ? model->fell_cycle + 2 : cycle + 1;
    for (c = 0; c < model->config.n_cav; c++)
        set_trip(c, TRIP_POLICY, cycle, trip_cycle);
}

static int network_alarm(int cav)
{
    int threshold = model->persist ? (int)model->persist : 1;

    return model->armed && model->decision[cav].count >= threshold;
}

/* ARMING */

/* The flag clears and the cause bit sets at the edge of the event, which ends
   the event's own cycle or the one after it. */
static void disarm_at(int cause, long long cycle, long long edge)
{
    int c;

    cause_change(edge, 1u << cause, 0);
    if (edge > model->last_event_edge)
        model->last_event_edge = edge;
    if (model->armed) {
        model->armed = 0;
        model->fell_cycle = edge - 1;
        flag_change(edge, 0);
        at_edge(edge, &model->irq_status, 1u << 5, NULL);
        mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
    }
    for (c = 0; c < GQ_MAX_CAV; c++)
        model->decision[c].count = 0;
    apply_policy(cycle);
}

static void disarm(int cause, long long cycle)
{
    disarm_at(cause, cycle, cycle + 1);
}

static int register_list(uint32_t *registers)
{
    int count = 0;
    int c;
    int j;

    for (c = 0; c < model->config.n_cav; c++)
        for (j = 0; j < GQ_N_FEAT; j++) {
            registers[count++] = model->norm_off[c][j];
            registers[count++] = model->norm_scl[c][j];
        }
    for (c = 0; c < model->config.n_cav; c++)
        for (j = 0; j < 4; j++)
            registers[count++] = model->cal[c][j];
    for (c = 0; c < model->config.n_cav; c++)
        for (j = 0; j < 3; j++)
            registers[count++] = model->bs[c][j];
    registers[count++] = model->trip_hi;
    registers[count++] = model->trip_lo;
    registers[count++] = model->persist;
    return count;
}

static uint32_t compute_digest(int bank)
{
    uint32_t registers[23 * GQ_MAX_CAV + 3];
    int count = register_list(registers);

    return gq_net_digest(&model->config, (const uint8_t(*)[GQ_ROW_BYTES])model->bank[bank], registers, count);
}

/* Only a pending swap has a walk to restart. */
static void walk_restart(void)
{
    if (model->swap_pending)
        model->crc_known = 0;
}

/* TIME AND STREAM */

static void check_trigger(long long cycle);
static long long output_due(long long last);
static void output_cycle(long long cycle);
static void recover(long long cycle);

static int any_synced(void)
{
    int c;

    for (c = 0; c < model->config.n_cav; c++)
        if (enabled(c) && model->stream[c].synced)
            return 1;
    return 0;
}

static void note_idle(long long cycle)
{
    if (model->idle_cycle == NEVER && !any_synced())
        model->idle_cycle = cycle;
}

/* A cavity synchronizes in the cycle. The last triggered window is forgotten if any cycle
   since the others were lost ended with none synchronized and no trigger. */
static void end_idle(long long cycle)
{
    long long first = model->idle_cycle;

    if (first == NEVER)
        return;
    if (model->trigger_cycle >= first)
        first = model->trigger_cycle + 1;
    if (first < cycle)
        model->have_triggered = 0;
    model->idle_cycle = NEVER;
}

static void fault_status(int cav, int kind, long long edge)
{
    static const int counters[3] = {GQ_R_FAULT_GAP, GQ_R_FAULT_ORDER, GQ_R_FAULT_STALE};

    if (kind == FAULT_FRAME_KIND) {
        at_edge(edge, &model->module_fault, 1u, counter_at(GQ_R_FAULT_FRAME));
    } else {
        at_edge(edge, &model->fault_cause[cav], 1u << kind, counter_at(counters[kind]));
        at_edge(edge, NULL, 0, &model->fault_cav[cav]);
    }
    at_edge(edge, &model->irq_status, 1u << 1, NULL);
}

/* Evaluations that ended at edges before the cycle take their refill steps, and their tick
   records the timestamp of the end cycle. A restart at the same edge wins. A restart already
   logged for a later edge leaves the count at 0, and the step goes to the count before it,
   which a swap at an earlier edge still sees. */
static void end_evaluations(long long before)
{
    while (model->refill_next < model->eval_count && model->evals[model->refill_next].end_cycle < before) {
        struct evaluation *eval = &model->evals[model->refill_next];
        uint8_t counted = eval->valid_mask & (uint8_t)~eval->broken;
        uint64_t time;
        uint32_t offset;
        int c;

        for (c = 0; c < model->config.n_cav; c++) {
            uint32_t *count = &model->refill[c];

            if (model->refill_restart_cycle[c] == eval->end_cycle)
                continue;
            if (model->refill_restart_cycle[c] > eval->end_cycle)
                count = &model->refill_before[c];
            if (!((counted >> c) & 1))
                *count = 0;
            else if (*count < (uint32_t)model->config.rf)
                (*count)++;
        }

        timestamp_in(eval->end_cycle, &time, &offset);
        eval->tick[0] = (uint32_t)time;
        eval->tick[1] = (uint32_t)(time >> 32);
        eval->tick[2] = (eval->tick[2] & ~0xFFFFu) | offset;
        eval->tick_mask[0] = 0xFFFFFFFFu;
        eval->tick_mask[1] = 0xFFFFFFFFu;
        eval->tick_mask[2] |= 0xFFFFu;
        model->refill_next++;
    }
}

/* Applies the changes of every edge before the cycle. A W1C or counter clear made at the
   same edge has been applied already, so the event wins. */
static void settle_edges(long long before)
{
    int kept = 0;
    int k;

    for (k = 0; k < model->edge_count; k++) {
        const struct edge_change *change = &model->edges[k];

        if (change->edge >= before) {
            model->edges[kept++] = *change;
            continue;
        }
        if (change->sticky)
            sticky_set(change->sticky, change->bits, change->edge);
        if (change->counter)
            counter_add(change->counter, 1, change->edge);
    }
    model->edge_count = kept;
    end_evaluations(before);
}

static void stream_fault(int cav, int kind, long long cycle)
{
    struct stream *stream = &model->stream[cav];

    if (!stream->synced)
        return;
    stream->synced = 0;
    stream->in_window = 0;

    /* A window completed before the fault and not yet triggered is invalid. */
    if (stream->pending)
        stream->pending_invalid = 1;
    refill_break(cav, cycle + 1);

    fault_status(cav, kind, cycle + 1);
    disarm(GQ_CAUSE_STREAM_BIT, cycle);
    note_idle(cycle);
}

static int expected_in_open(int cav)
{
    const struct stream *stream = &model->stream[cav];

    return model->window_open && enabled(cav) && stream->synced &&
           (uint16_t)(stream->expected >> 3) == model->open_window;
}

/* The idle and completion timers hold in a stall cycle, so they count timer time, the cycle
   less the stall cycles up to it. The skew timer counts cycles. Every timer starts in a
   cycle with a beat accepted, which is never a stall cycle. */
static long long timer_time(long long cycle)
{
    return cycle - model->stalls;
}

static long long limit_of(uint32_t limit)
{
    return limit ? (long long)limit : 1;
}

/* Declaration cycle of the earliest timer under the given limits if no further stall
   comes. A timer declares in the first cycle in which it advances with its count at or
   above the limit and no sample of the cavity accepted. With new limits it declares no
   earlier than the cycle after their write. */
static long long due_with(int cav, uint32_t stale_limit, uint32_t skew_limit, int new_limits)
{
    const struct stream *stream = &model->stream[cav];
    long long held = stream->window_time + TICK_CYCLES + (long long)skew_limit;
    long long skew;
    long long due;

    if (stream->in_window && stream->accept_time + limit_of(stale_limit) < held)
        held = stream->accept_time + limit_of(stale_limit);
    if (new_limits && model->limit_cycle != NEVER && held <= model->limit_time)
        held = model->limit_time + 1;

    /* Samples of a cavity are two beats apart, and a stall ends with a beat 0, so the cycle
       after a sample that postpones the declaration never brings another sample. */
    if (held == stream->accept_time)
        held++;
    due = held + model->stalls;

    if (expected_in_open(cav)) {
        skew = model->open_cycle + limit_of(skew_limit);
        if (new_limits && model->limit_cycle != NEVER && skew <= model->limit_cycle)
            skew = model->limit_cycle + 1;
        if (skew == stream->accept_cycle)
            skew++;
        if (skew < due)
            due = skew;
    }
    return due;
}

/* earliest declaration cycle of a cavity, or NEVER */
static long long stale_due(int cav)
{
    const struct stream *stream = &model->stream[cav];
    long long before;

    if (!enabled(cav) || !stream->synced)
        return NEVER;
    if (model->limit_cycle != NEVER) {
        before = due_with(cav, model->stale_limit_before, model->skew_limit_before, 0);
        if (before <= model->limit_cycle)
            return before;
    }
    return due_with(cav, model->stale_limit, model->skew_limit, 1);
}

/* DEADLINE MISSES */

/* Cycle of an evaluation's miss under the DEADLINE in effect. A write that leaves the latency
   at or above the new value raises it in the second cycle after the write. */
static long long miss_due_from(long long ref_cycle)
{
    long long timed = model->deadline < 2 ? 2 : (long long)model->deadline;
    long long due = ref_cycle + timed + 1;

    if (model->deadline_cycle != NEVER && due < model->deadline_cycle + 2)
        due = model->deadline_cycle + 2;
    return due;
}

static long long miss_due(const struct evaluation *eval)
{
    return miss_due_from(eval->ref_cycle);
}

/* Misses of several evaluations in one cycle are one event. A testbench that polls
   DEADLINE_MISS reports every increment it read, several of them in the cycle of one read,
   and each of those counts. */
static void raise_miss(struct evaluation *eval, long long cycle, int reported)
{
    if (eval) {
        eval->miss_cycle = cycle;
        eval->flags |= GQM_FLAG_MISS;
    }
    if (reported || counter_at(GQ_R_DEADLINE_MISS)->cycle != cycle)
        counter_add(counter_at(GQ_R_DEADLINE_MISS), 1, cycle);
    sticky_set(&model->irq_status, 1u << 4, cycle);
    disarm_at(GQ_CAUSE_DEADLINE_BIT, cycle, cycle);
}

/* earliest miss of a late evaluation due up to last, or NEVER */
static long long next_miss(long long last, int *slot)
{
    long long earliest = NEVER;
    int k;

    for (k = 0; k < model->late_count; k++) {
        long long due = miss_due(&model->evals[model->late[k]]);

        if (due <= last && (earliest == NEVER || due < earliest)) {
            earliest = due;
            *slot = k;
        }
    }
    return earliest;
}

static void fire_miss(int slot, long long cycle)
{
    struct evaluation *eval = &model->evals[model->late[slot]];

    model->late[slot] = model->late[--model->late_count];
    push_waiting(cycle);
    raise_miss(eval, cycle, 0);
}

/* Timers due before the target fire first, in time order, each at its own cycle. One due in
   the target cycle itself waits for that cycle's inputs unless the target is inclusive,
   because a sample accepted in the limit cycle comes first. */
static void advance_to(long long cycle, int inclusive)
{
    long long last = inclusive ? cycle : cycle - 1;

    for (;;) {
        long long earliest = NEVER;
        long long fire;
        long long miss;
        long long output;
        long long step;
        int slot = 0;
        int c;

        for (c = 0; c < model->config.n_cav; c++) {
            long long due = stale_due(c);

            if (due != NEVER && due <= last && (earliest == NEVER || due < earliest))
                earliest = due;
        }

        /* The slice output of a cycle comes before its timers, because a sample accepted in
           the limit cycle takes effect first. */
        output = output_due(last);
        miss = next_miss(last, &slot);

        /* A backstop step comes before the other events of its cycle. */
        step = backstop_due(last);
        if (step != NEVER && (output == NEVER || step <= output) && (miss == NEVER || step <= miss) &&
            (earliest == NEVER || step <= earliest) &&
            (model->release_cycle == NEVER || model->release_cycle >= cycle || step <= model->release_cycle)) {
            settle_edges(step);
            push_waiting(step);
            backstop_apply();
            continue;
        }

        if (output != NEVER && (earliest == NEVER || output <= earliest) && (miss == NEVER || output <= miss) &&
            (model->release_cycle == NEVER || model->release_cycle >= cycle || output <= model->release_cycle)) {
            settle_edges(output);
            push_waiting(output);
            if (output > model->now)
                model->now = output;
            output_cycle(output);
            continue;
        }

        /* A trigger released in the cycle of a miss decides before the miss's edge. */
        if (miss != NEVER && (earliest == NEVER || miss <= earliest) &&
            !(model->release_cycle != NEVER && model->release_cycle < cycle && model->release_cycle <= miss)) {
            fire_miss(slot, miss < model->now ? model->now : miss);
            continue;
        }
        if (model->release_cycle != NEVER && model->release_cycle < cycle &&
            (earliest == NEVER || model->release_cycle < earliest)) {
            settle_edges(model->release_cycle);
            push_waiting(model->release_cycle);
            check_trigger(model->release_cycle);
            continue;
        }
        if (earliest == NEVER)
            break;
        fire = earliest < model->now ? model->now : earliest;
        settle_edges(fire);
        push_waiting(fire);
        for (c = 0; c < model->config.n_cav; c++)
            if (stale_due(c) == earliest)
                stream_fault(c, GQ_FLT_STALE_BIT, fire);
        check_trigger(fire);
    }
    settle_edges(cycle);
    push_waiting(cycle);
    if (cycle > model->now)
        model->now = cycle;
}

static int enter(long long cycle)
{
    if (!model) {
        fprintf(stderr, "gq_model: call before gqm_reset\n");
        return 0;
    }
    if (cycle < model->now) {
        char message[160];

        snprintf(message, sizeof(message), "cycle %lld after cycle %lld", cycle, model->now);
        note_error(message);
        return 0;
    }
    advance_to(cycle, 0);
    return 1;
}

/* EVALUATION */

static void load_weights(void)
{
    if (model->weights_bank == model->active_bank)
        return;
    gq_net_parse(&model->config, (const uint8_t(*)[GQ_ROW_BYTES])model->bank[model->active_bank], &model->weights);
    model->weights_bank = model->active_bank;
}

static void decide(int cav, int score, long long cycle)
{
    struct decision *decision = &model->decision[cav];

    if (!model->armed)
        decision->count = 0;
    else if (score >= signed8(model->trip_hi))
        decision->count = decision->count < 255 ? decision->count + 1 : 255;
    else if (score < signed8(model->trip_lo))
        decision->count = 0;

    if (network_alarm(cav))
        set_trip(cav, TRIP_NET, cycle, cycle);
}

/* PN, the window period of a hidden layer */
static int decision_period(void)
{
    int lanes = 3 * model->config.n_ch / model->config.n_lane;
    int channels = model->config.n_ch / 8;

    return lanes > channels ? lanes : channels;
}

/* An evaluation starts at latency 39 on a free network, in the held start cycle after reset, or
   the waiting start after the cycle in which the evaluation ahead of it ended, whichever is
   latest. It ends at the edge that ends the cycle after its last decision. */
static void schedule(struct evaluation *eval)
{
    const struct latency_row *row = &model->latency;
    long long start = eval->ref_cycle + START_LATENCY;
    long long held = model->reset_cycle + row->held_start - 1;

    if (!model->have_latency) {
        note_error("no latency figures for this build");
        eval->start_cycle = start;
        eval->end_cycle = start;
        return;
    }
    if (start < held)
        start = held;
    if (model->last_end != NEVER && start < model->last_end + row->waiting_start)
        start = model->last_end + row->waiting_start;
    eval->start_cycle = start;
    eval->end_cycle = start + row->first_decision - START_LATENCY +
                      (long long)(model->config.n_cav - 1) * decision_period() + 1;
    model->last_end = eval->end_cycle;
}

static void evaluate(long long cycle)
{
    struct evaluation *eval;
    uint64_t time;
    uint32_t offset;
    int c;

    load_weights();
    if (model->eval_count == model->eval_capacity) {
        model->eval_capacity = model->eval_capacity ? 2 * model->eval_capacity : 256;
        model->evals = (struct evaluation *)realloc(model->evals, (size_t)model->eval_capacity * sizeof(*model->evals));
        if (!model->evals) {
            fprintf(stderr, "gq_model: out of memory\n");
            exit(2);
        }
    }
    eval = &model->evals[model->eval_count];
    memset(eval, 0, sizeof(*eval));
    eval->ref_cycle = cycle;
    eval->index = model->eval_index;
    eval->bank = model->active_bank;
    schedule(eval);
    for (c = 0; c < model->withhold_count;) {
        if (model->withholds[c].index == model->eval_count) {
            eval->withheld |= (uint8_t)(1u << model->withholds[c].cav);
            model->withholds[c] = model->withholds[--model->withhold_count];
        } else {
            c++;
        }
    }

    for (c = 0; c < model->config.n_cav; c++) {
        struct stream *stream = &model->stream[c];
        int8_t features[GQ_N_FEAT];
        int valid = stream->pending && stream->pending_window == model->open_window && !stream->pending_invalid;
        int j;

        memset(features, 0, sizeof(features));
        if (stream->pending && stream->pending_window == model->open_window)
            stream->closed_eval = model->eval_count;
        if (valid) {
            memcpy(features, stream->pending_features, sizeof(features));
            eval->valid_mask |= (uint8_t)(1u << c);
        }
        stream->pending = 0;
        for (j = 0; j < GQ_N_FEAT; j++)
            eval->features[c] |= (uint64_t)(uint8_t)features[j] << (8 * j);
        eval->scores[c] = (int8_t)gq_net_eval(&model->config, &model->weights, &model->history[c],
                                              model->eval_index, features, NULL);
    }
    model->eval_index++;
    model->eval_count++;

    /* decisions */
    model->deciding = 1;
    for (c = 0; c < model->config.n_cav; c++) {
        int withheld = (eval->withheld >> c) & 1;

        if (!withheld)
            model->score[c] = eval->scores[c];
        eval->decided[c] = (int8_t)model->score[c];
        if (enabled(c) && !withheld)
            decide(c, eval->scores[c], cycle);
        if (network_alarm(c))
            eval->flags |= 1u << (GQM_FLAG_ALARM_LSB + c);
    }
    model->deciding = 0;
    counter_add(counter_at(GQ_R_EVAL_COUNT), 1, cycle);
    if (eval->withheld) {
        eval->flags |= (uint32_t)eval->withheld << GQM_FLAG_WITHHELD_LSB;
        if (model->late_count < WITHHOLD_LIMIT)
            model->late[model->late_count++] = model->eval_count - 1;
        else
            note_error("too many late evaluations");
    }

    /* tick record */
    timestamp_at(cycle, &time, &offset);
    eval->tick[0] = (uint32_t)time;
    eval->tick[1] = (uint32_t)(time >> 32);
    eval->tick[2] = offset | (uint32_t)model->armed << 16 | (uint32_t)model->active_bank << 17;
    for (c = 0; c < model->config.n_cav; c++) {
        eval->tick[2] |= (uint32_t)model->decision[c].latch << (24 + c);
        eval->tick[3] |= (uint32_t)(model->backstop >> c & 1) << (8 + c);
        eval->tick[4 + c / 4] |= (uint32_t)(uint8_t)eval->scores[c] << (8 * (c % 4));
        eval->tick[8 + 2 * c] = (uint32_t)eval->features[c];
        eval->tick[9 + 2 * c] = (uint32_t)(eval->features[c] >> 32);
    }
    eval->tick[3] |= eval->valid_mask;
    for (c = 0; c < 24; c++)
        eval->tick_mask[c] = 0xFFFFFFFFu;
    eval->tick_mask[0] = 0;
    eval->tick_mask[1] = 0;
    eval->tick_mask[2] = 0x00FE0000u; /* bank and the unused bits */
    eval->tick_mask[3] = 0x000000FFu;

    /* The specification does not say which score a tick record holds for a decision that
       never came, so that byte is free. */
    for (c = 0; c < model->config.n_cav; c++)
        if ((eval->withheld >> c) & 1)
            eval->tick_mask[4 + c / 4] &= ~(0xFFu << (8 * (c % 4)));
}

static int window_behind(uint16_t window, uint16_t reference)
{
    return ((uint16_t)(reference - window) & 0x1FFFu) < 0x1000u;
}

static void check_trigger(long long cycle)
{
    struct window_buffer *buffer;
    int c;

    if (!model->window_open) {
        model->release_cycle = NEVER;
        return;
    }
    for (c = 0; c < model->config.n_cav; c++)
        if (expected_in_open(c)) {
            model->release_cycle = NEVER;
            return;
        }
    if (model->release_cycle != NEVER) {
        if (cycle < model->release_cycle)
            return;
        cycle = model->release_cycle;
        model->release_cycle = NEVER;
    }
    evaluate(cycle);
    buffer = &model->buffers[model->open_window & 1];
    buffer->state = BUFFER_TRIGGERED;
    buffer->eval = model->eval_count - 1;
    model->window_open = 0;
    model->have_triggered = 1;
    model->last_triggered = model->open_window;
    model->trigger_cycle = cycle;
}

static void close_window(int cav, uint16_t window, long long cycle)
{
    struct stream *stream = &model->stream[cav];
    int32_t raw[GQ_N_FEAT];
    int saturations = 0;
    int j;

    if (model->window_open ? window != model->open_window
                           : model->have_triggered && window_behind(window, model->last_triggered)) {
        stream_fault(cav, GQ_FLT_ORDER_BIT, cycle);
        return;
    }

    stream->close_cycle = cycle;
    stream->closed_eval = -1;
    stream->zeroed = model->write_break[cav] >= stream->sample0_cycle;
    gq_window_features(stream->window, raw);
    for (j = 0; j < GQ_N_FEAT; j++) {
        int saturated = 0;
        uint32_t scale = model->norm_scl[cav][j];

        stream->pending_features[j] = (int8_t)gq_feature_map(raw[j], (int32_t)model->norm_off[cav][j],
                                                             (int16_t)(scale & 0xFFFFu), (int)(scale >> 16) & 63,
                                                             &saturated);
        saturations += saturated;
    }
    if (stream->zeroed) {
        memset(stream->pending_features, 0, sizeof(stream->pending_features));
        saturations = 0;
    }
    stream->close_saturations = saturations;
    if (saturations)
        counter_add(&model->sat_cav[cav], (uint32_t)saturations, cycle);
    stream->pending = 1;
    stream->pending_window = window;
    stream->pending_invalid = stream->current_invalid;
    stream->in_window = 0;
    stream->window_time = timer_time(cycle);

    if (!model->window_open) {
        struct window_buffer *buffer = &model->buffers[window & 1];

        model->window_open = 1;
        model->open_window = window;
        model->open_cycle = cycle;
        buffer->state = BUFFER_OPEN;
        buffer->window = window;
        buffer->eval = -1;
    }
}

/* INPUTS */

void gqm_reset(int n_cav, int n_ch, int n_layers, long long cycle)
{
    struct model *fresh = (struct model *)calloc(1, sizeof(*fresh));
    int c;
    int j;

    if (!fresh) {
        fprintf(stderr, "gq_model: out of memory\n");
        exit(2);
    }
    if (gq_net_config(&fresh->config, n_cav, n_ch, n_layers)) {
        fprintf(stderr, "gq_model: build %d/%d/%d is outside the allowed range\n", n_cav, n_ch, n_layers);
        exit(2);
    }
    fresh->history = (struct gq_history *)calloc(GQ_MAX_CAV, sizeof(*fresh->history));
    if (!fresh->history) {
        fprintf(stderr, "gq_model: out of memory\n");
        exit(2);
    }
    if (model) {
        free(model->history);
        free(model->evals);
        free(model->trips);
        free(model);
    }
    model = fresh;

    model->now = cycle;
    model->reset_cycle = cycle;
    model->last_end = NEVER;
    for (j = 0; j < (int)(sizeof(latency_rows) / sizeof(latency_rows[0])); j++)
        if (latency_rows[j].n_cav == n_cav && latency_rows[j].n_ch == n_ch && latency_rows[j].n_layers == n_layers) {
            model->latency = latency_rows[j];
            model->have_latency = 1;
        }
    model->stale_limit = 400;
    model->skew_limit = 192;
    model->deadline = 784;
    model->deadline_cycle = NEVER;
    model->trip_hi = 0x7F;
    model->trip_lo = 0x7F;
    model->persist = 4;
    model->pm_post = 64;
    model->weights_bank = -1;
    model->swap_cycle = NEVER;
    model->bank_restart = NEVER;
    model->access_cycle = NEVER;
    model->clear_cycle = NEVER;
    model->digest_cycle = NEVER;
    model->fell_cycle = NEVER;
    model->last_refill_restart = cycle;
    model->irq_status.cycle = NEVER;
    model->module_fault.cycle = NEVER;
    model->last_event_edge = NEVER;
    model->release_cycle = NEVER;
    model->trigger_cycle = NEVER;
    model->idle_cycle = cycle;
    model->last_stall = NEVER;
    model->last_beat = NEVER;
    model->untied_miss = NEVER;
    model->out_next = cycle;
    model->last_take = NEVER;
    model->last_step.cycle = NEVER;
    model->recovery_cycle = NEVER;
    for (j = 0; j < PORT_LOG; j++)
        model->seen_cycle[j] = NEVER;
    model->limit_cycle = NEVER;
    model->fifo_ovf.cycle = NEVER;
    model->cause_base = 1u << GQ_CAUSE_RESET_BIT;
    for (j = 0; j < 16; j++)
        model->counters[j].cycle = NEVER;
    for (j = 0; j < 3; j++)
        model->ecc_cycle[j] = NEVER;
    for (c = 0; c < GQ_MAX_CAV; c++) {
        model->fault_cause[c].cycle = NEVER;
        model->fault_cav[c].cycle = NEVER;
        model->sat_cav[c].cycle = NEVER;
        model->refill_restart_cycle[c] = NEVER;
        model->write_break[c] = NEVER;
        model->stream[c].sample0_cycle = NEVER;
        model->stream[c].close_cycle = NEVER;
        model->stream[c].closed_eval = -1;
        model->decision[c].latch = 1;
        model->decision[c].record = -1;
        model->decision[c].cleared_cycle = NEVER;
        model->decision[c].record_cycle = NEVER;
        for (j = 0; j < GQ_N_FEAT; j++)
            model->norm_scl[c][j] = 1;
        for (j = 0; j < 3; j++)
            model->bs[c][j] = 0x7FFFFFFFu;
    }
}

/* A NORM or CAL write up to WRITE_SPAN cycles after a window's closing sample zeroes its
   features and takes back its saturations. An evaluation that has already taken the window is
   run again for the cavity with zero features. It rewrites only slot t of the history, so it
   must be the latest evaluation, and its decision becomes free because it was taken with the
   first score. */
static void zero_closed_window(int cav, long long cycle)
{
    struct stream *stream = &model->stream[cav];
    struct evaluation *eval;
    int8_t zero[GQ_N_FEAT];
    int k;

    if (stream->zeroed || stream->close_cycle == NEVER || cycle > stream->close_cycle + WRITE_SPAN)
        return;
    stream->zeroed = 1;
    if (model->sat_cav[cav].value >= (uint32_t)stream->close_saturations)
        model->sat_cav[cav].value -= (uint32_t)stream->close_saturations;
    stream->close_saturations = 0;
    memset(stream->pending_features, 0, sizeof(stream->pending_features));
    if (stream->closed_eval < 0)
        return;

    eval = &model->evals[stream->closed_eval];
    if (eval->features[cav] == 0)
        return;
    if (stream->closed_eval != model->eval_count - 1 || eval->bank != model->active_bank) {
        note_error("NORM or CAL write zeroes a window after a later evaluation or swap");
        return;
    }
    memset(zero, 0, sizeof(zero));
    load_weights();
    eval->features[cav] = 0;
    eval->scores[cav] = (int8_t)gq_net_eval(&model->config, &model->weights, &model->history[cav], eval->index,
                                            zero, NULL);
    if (!((eval->withheld >> cav) & 1)) {
        model->score[cav] = eval->scores[cav];
        eval->decided[cav] = (int8_t)model->score[cav];
    }
    eval->flags |= GQM_FLAG_DECISION_FREE;
    k = 4 + cav / 4;
    eval->tick[k] = (eval->tick[k] & ~(0xFFu << (8 * (cav % 4)))) | (uint32_t)(uint8_t)eval->scores[cav]
                                                                         << (8 * (cav % 4));
    eval->tick[8 + 2 * cav] = 0;
    eval->tick[9 + 2 * cav] = 0;
}

static int is_protected(int addr)
{
    switch (addr) {
    case GQ_R_CAV_EN:
    case GQ_R_POLICY:
    case GQ_R_STALE_LIMIT:
    case GQ_R_SKEW_LIMIT:
    case GQ_R_DEADLINE:
    case GQ_R_DIGEST:
    case GQ_R_TRIP_HI:
    case GQ_R_TRIP_LO:
    case GQ_R_PERSIST:
        return 1;
    default:
        return addr >= GQ_R_NORM0 && addr < GQ_R_BS0 + 16 * GQ_MAX_CAV;
    }
}

/* cavity of a calibration offset, or -1 */
static int calibration_cavity(int addr, int *is_norm_or_cal, uint32_t **reg, uint32_t *mask)
{
    int cav;

    *is_norm_or_cal = 0;
    if (addr >= GQ_R_NORM0 && addr < GQ_R_NORM0 + 64 * GQ_MAX_CAV) {
        int j = (addr - GQ_R_NORM0) % 64 / 8;

        cav = (addr - GQ_R_NORM0) / 64;
        *is_norm_or_cal = 1;
        if ((addr & 4) == 0) {
            *reg = &model->norm_off[cav][j];
            *mask = 0xFFFFFFFFu;
        } else {
            *reg = &model->norm_scl[cav][j];
            *mask = 0x003FFFFFu;
        }
    } else if (addr >= GQ_R_CAL0 && addr < GQ_R_CAL0 + 16 * GQ_MAX_CAV) {
        cav = (addr - GQ_R_CAL0) / 16;
        *is_norm_or_cal = 1;
        *reg = &model->cal[cav][(addr & 15) / 4];
        *mask = (addr & 15) == 12 ? 0xFFFFu : 0xFFFFFFFFu;
    } else if (addr >= GQ_R_BS0 && addr < GQ_R_BS0 + 16 * GQ_MAX_CAV && (addr & 15) != 12) {
        cav = (addr - GQ_R_BS0) / 16;
        *reg = &model->bs[cav][(addr & 15) / 4];
        *mask = 0xFFFFFFFFu;
    } else {
        return -1;
    }
    return cav < model->config.n_cav ? cav : -1;
}

static void invalidate_windows(int cav)
{
    struct stream *stream = &model->stream[cav];

    if (stream->synced && stream->in_window)
        stream->current_invalid = 1;
    if (stream->pending)
        stream->pending_invalid = 1;
}

static void write_cav_en(uint32_t value, long long cycle)
{
    uint32_t old = model->cav_en;
    int c;

    model->cav_en = value & cav_mask_all();
    for (c = 0; c < model->config.n_cav; c++) {
        struct stream *stream = &model->stream[c];
        int was = (old >> c) & 1;
        int now = (model->cav_en >> c) & 1;

        if (!was && now) {
            stream->synced = 0;
            stream->in_window = 0;
            stream->have_previous = 0;
            if (stream->pending)
                stream->pending_invalid = 1;
            refill_restart(c, cycle);
        } else if (was && !now) {
            stream->synced = 0;
            stream->in_window = 0;
            model->backstop &= ~(1 << c);
        }
    }
    mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
    note_idle(cycle + 1);

    /* A release by the write triggers in the first cycle with the new enables. */
    if (model->window_open && model->release_cycle == NEVER)
        model->release_cycle = cycle + 1;
    check_trigger(cycle);
}

static int bank_command(uint32_t command, long long cycle)
{
    int bank = (model->bank_addr >> GQ_BANK_ADDR_BANK) & 1;
    int row = (model->bank_addr >> GQ_BANK_ADDR_ROW_LSB) & 0x1FF;
    int half = model->bank_addr & 1;
    int write = (command >> GQ_BANK_CMD_WRITE) & 1;
    int read = (command >> GQ_BANK_CMD_READ) & 1;
    int active = model->active_bank;
    int k;

    /* the bank is compared in the second cycle of the access phase */
    if (model->access_cycle != NEVER)
        active = model->access_active;
    model->access_cycle = NEVER;

    if (write == read || bank == active) {
        model->bank_status = 1;
        if (write && !read && bank == active) {
            disarm_at(GQ_CAUSE_PROT_BIT, cycle, cycle);
            walk_restart();
        }
        return 1;
    }
    model->bank_status = 0;
    if (write) {
        for (k = 0; k < 8; k++) {
            uint32_t word = model->bank_data[k];
            int byte;

            for (byte = 0; byte < 4; byte++)
                model->bank[bank][row][32 * half + 4 * k + byte] = (uint8_t)(word >> (8 * byte));
        }
        if (bank == model->weights_bank)
            model->weights_bank = -1;
        if (model->swap_pending && bank == model->swap_target) {
            walk_restart();
            model->bank_restart = cycle;
        }
    } else {
        for (k = 0; k < 8; k++) {
            const uint8_t *bytes = &model->bank[bank][row][32 * half + 4 * k];

            model->bank_data[k] = (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
                                  (uint32_t)bytes[3] << 24;
        }
    }
    return 0;
}

static void clear_mask_write(uint32_t mask, long long cycle)
{
    int c;

    if (!model->clear_open)
        return;
    model->clear_open = 0;
    if (cycle - model->clear_cycle > CLEAR_WINDOW)
        return;
    for (c = 0; c < model->config.n_cav; c++) {
        if (!((mask >> c) & 1))
            continue;
        if (network_alarm(c) || ((model->backstop >> c) & 1) || policy_dropping())
            continue;
        if (model->decision[c].latch) {
            model->decision[c].latch = 0;
            model->decision[c].cleared_cycle = cycle;
            mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
        }
    }
}

int gqm_apb_write(int addr_in, int data_in, long long cycle)
{
    int addr = addr_in & 0xFFC;
    uint32_t data = (uint32_t)data_in;
    int n_cav = 0;
    int norm_or_cal;
    uint32_t *reg;
    uint32_t mask;
    int cav;

    if (!enter(cycle))
        return 0;
    n_cav = model->config.n_cav;

    if (is_protected(addr)) {
        cav = calibration_cavity(addr, &norm_or_cal, &reg, &mask);
        if (addr >= GQ_R_NORM0 && cav < 0)
            return 1;
        disarm_at(GQ_CAUSE_PROT_BIT, cycle, cycle);
        walk_restart();

        switch (addr) {
        case GQ_R_CAV_EN:
            write_cav_en(data, cycle);
            break;
        case GQ_R_POLICY:
            model->policy = data & 1;
            break;
        case GQ_R_STALE_LIMIT:
        case GQ_R_SKEW_LIMIT:
            model->stale_limit_before = model->stale_limit;
            model->skew_limit_before = model->skew_limit;
            model->limit_cycle = cycle;
            model->limit_time = timer_time(cycle);
            if (addr == GQ_R_STALE_LIMIT)
                model->stale_limit = data & 0xFFFF;
            else
                model->skew_limit = data & 0xFFFF;
            break;
        case GQ_R_DEADLINE: {
            int slot = 0;
            long long miss;

            /* a miss in the write's own cycle sees the old value */
            while ((miss = next_miss(cycle, &slot)) != NEVER)
                fire_miss(slot, miss);
            model->deadline = data & 0xFFFF;
            model->deadline_cycle = cycle;
            break;
        }
        case GQ_R_DIGEST:
            model->digest_before = model->digest;
            model->digest_cycle = cycle;
            model->digest = data;
            break;
        case GQ_R_TRIP_HI:
            model->trip_hi = data & 0xFF;
            mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
            break;
        case GQ_R_TRIP_LO:
            model->trip_lo = data & 0xFF;
            mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
            break;
        case GQ_R_PERSIST:
            model->persist = data & 0xFF;
            mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
            break;
        default:
            *reg = data & mask;
            if (norm_or_cal) {
                refill_break(cav, cycle);
                invalidate_windows(cav);
                model->write_break[cav] = cycle;
                zero_closed_window(cav, cycle);
            }
            break;
        }
        apply_policy(cycle);
        check_trigger(cycle);
        return 0;
    }

    if (addr >= GQ_R_BANK_DATA0 && addr < GQ_R_BANK_DATA0 + 32) {
        model->bank_data[(addr - GQ_R_BANK_DATA0) / 4] = data;
        return 0;
    }
    if (addr >= GQ_R_ECC_CORR_WBANK && addr <= GQ_R_SCHED_ERR) {
        counter_clear(counter_at(addr), cycle);
        return 0;
    }
    if (addr >= GQ_R_FAULT_CAV0 && addr < GQ_R_FAULT_CAV0 + 4 * GQ_MAX_CAV) {
        cav = (addr - GQ_R_FAULT_CAV0) / 4;
        if (cav >= n_cav)
            return 1;
        counter_clear(&model->fault_cav[cav], cycle);
        return 0;
    }
    if (addr >= GQ_R_SAT_CAV0 && addr < GQ_R_SAT_CAV0 + 4 * GQ_MAX_CAV) {
        cav = (addr - GQ_R_SAT_CAV0) / 4;
        if (cav >= n_cav)
            return 1;
        counter_clear(&model->sat_cav[cav], cycle);
        return 0;
    }
    if (addr >= GQ_R_FAULT_CAUSE0 && addr < GQ_R_SCORE0 + 4 * GQ_MAX_CAV) {
        cav = (addr & 0x1F) / 4;
        if (cav >= n_cav)
            return 1;
        if (addr < GQ_R_REFILL0)
            sticky_clear(&model->fault_cause[cav], data & 7u, cycle);
        return 0;
    }

    switch (addr) {
    case GQ_R_ID:
    case GQ_R_BUILD:
    case GQ_R_STATUS:
    case GQ_R_ARM_STATUS:
    case GQ_R_CRC_RESULT:
    case GQ_R_TRIP_STATUS:
    case GQ_R_TRIP_REC0:
    case GQ_R_TRIP_REC1:
    case GQ_R_TRIP_REC2:
    case GQ_R_TRIP_REC3:
    case GQ_R_TRIP_REC4:
    case GQ_R_IRQ_RAW:
    case GQ_R_BANK_STATUS:
    case GQ_R_PM_STATUS:
        return 0;
    case GQ_R_SCRATCH:
        model->scratch = data;
        return 0;
    case GQ_R_SWAP:
        model->swap_pending = 1;
        model->swap_target = (int)(data & 1);
        walk_restart();
        return 0;
    case GQ_R_DISARM_CAUSE:
        cause_change(cycle, 0, data & 0x3Fu);
        return 0;
    case GQ_R_CLEAR_KEY:
        model->clear_open = data == CLEAR_KEY;
        model->clear_cycle = cycle;
        return 0;
    case GQ_R_CLEAR_MASK:
        clear_mask_write(data, cycle);
        return 0;
    case GQ_R_TRIP_FIFO_STAT:
        sticky_clear(&model->fifo_ovf, data & (1u << GQ_TRIP_FIFO_OVF), cycle);
        return 0;
    case GQ_R_TRIP_POP:
        if (model->fifo_count) {
            model->fifo_head = (model->fifo_head + 1) % TRIP_FIFO_DEPTH;
            model->fifo_count--;
        }
        return 0;
    case GQ_R_MAX_LATENCY:
        return 0;
    case GQ_R_IRQ_STATUS:
        sticky_clear(&model->irq_status, data & 0x7FFu, cycle);
        return 0;
    case GQ_R_IRQ_ENABLE:
        model->irq_enable = data & 0x7FFu;
        return 0;
    case GQ_R_MODULE_FAULT:
        sticky_clear(&model->module_fault, data & 1u, cycle);
        return 0;
    case GQ_R_BANK_ADDR:
        model->bank_addr = data & 0x103FFu;
        return 0;
    case GQ_R_BANK_CMD:
        return bank_command(data, cycle);
    case GQ_R_PM_CTRL:
        model->pm_ctrl = data & 1u;
        return 0;
    case GQ_R_PM_POST:
        model->pm_post = data & 0x1FFu;
        return 0;
    case GQ_R_DMA_ADDR_LO:
        model->dma_addr_lo = data & ~0x7Fu;
        return 0;
    case GQ_R_DMA_ADDR_HI:
        model->dma_addr_hi = data;
        return 0;
    case GQ_R_DMA_CTRL:
    case GQ_R_DMA_STATUS:
        return 0;
    default:
        return 1;
    }
}

int gqm_bank_write(int bank, int row, int half, const int *data)
{
    int k;

    if (!model) {
        fprintf(stderr, "gq_model: call before gqm_reset\n");
        return 1;
    }
    bank &= 1;
    if (bank == model->active_bank || row < 0 || row >= GQ_BANK_ROWS)
        return 1;
    for (k = 0; k < 8; k++) {
        uint32_t word = (uint32_t)data[k];
        int byte;

        for (byte = 0; byte < 4; byte++)
            model->bank[bank][row][32 * (half & 1) + 4 * k + byte] = (uint8_t)(word >> (8 * byte));
    }
    if (bank == model->weights_bank)
        model->weights_bank = -1;
    if (model->swap_pending && bank == model->swap_target)
        walk_restart();
    return 0;
}

/* A bank command compares its bank in the second cycle of its access phase, so a swap at the
   edge that ends the first one is seen by it. */
void gqm_bank_access(long long cycle, int command)
{
    if (!enter(cycle))
        return;
    model->access_cycle = cycle;
    model->access_command = (uint32_t)command;
    model->access_active = model->active_bank;
}

static int take_sample(long long cycle, int cav, int seq, const int16_t *iq);

int gqm_sample(long long cycle, int cav, int seq, int pi, int pq, int fi, int fq, int ri, int rq)
{
    int16_t iq[6];

    if (!enter(cycle))
        return -1;
    iq[0] = (int16_t)pi;
    iq[1] = (int16_t)pq;
    iq[2] = (int16_t)fi;
    iq[3] = (int16_t)fq;
    iq[4] = (int16_t)ri;
    iq[5] = (int16_t)rq;
    return take_sample(cycle, cav, seq, iq);
}

static int take_sample(long long cycle, int cav, int seq, const int16_t *iq)
{
    struct stream *stream;
    struct gq_calibration cal;
    struct gq_sample_values values;
    uint16_t number = (uint16_t)seq;
    int continuous;
    int hit;

    /* A cavity index out of range is a framing fault of beat 0. Only beat 1's cycle is
       given, so beat 0 is taken to be accepted in the cycle before it. */
    if (cav < 0 || cav >= model->config.n_cav) {
        fault_status(-1, FAULT_FRAME_KIND, cycle);
        disarm_at(GQ_CAUSE_STREAM_BIT, cycle, cycle);
        return -1;
    }
    if (!enabled(cav)) {
        counter_add(counter_at(GQ_R_DROPPED), 1, cycle);
        return -1;
    }
    stream = &model->stream[cav];

    /* per-sample values and backstop */
    cal.kf = model->cal[cav][0];
    cal.kr = model->cal[cav][1];
    cal.ku = model->cal[cav][2];
    cal.phi_ref = (uint16_t)model->cal[cav][3];
    continuous = stream->have_previous && number == (uint16_t)(stream->previous_seq + 1);
    gq_sample_values(&cal, iq, continuous ? &stream->previous : NULL, &values);
    stream->have_previous = 1;
    stream->previous_seq = number;
    stream->previous = values;

    hit = values.pd > (int32_t)model->bs[cav][0] || values.d > (int32_t)model->bs[cav][1] ||
          (uint32_t)values.pr > model->bs[cav][2];
    backstop_push(cav, hit ? STEP_SET : STEP_CLEAR, cycle + CONDITION_DELAY);
    if (hit)
        backstop_push(cav, STEP_TRIP, cycle + HIT_DELAY);

    /* stream checks */
    if (stream->synced) {
        uint16_t ahead = (uint16_t)(number - stream->expected);

        if (ahead >= 1 && ahead <= 32767) {
            stream_fault(cav, GQ_FLT_GAP_BIT, cycle);
            check_trigger(cycle);
            return hit;
        }
        if (ahead != 0) {
            stream_fault(cav, GQ_FLT_ORDER_BIT, cycle);
            check_trigger(cycle);
            return hit;
        }
    } else if ((number & 7) == 0) {
        end_idle(cycle);
        stream->synced = 1;
        stream->window_time = timer_time(cycle);
    } else {
        return hit;
    }

    /* A NORM or CAL write completing in the cycle of sample 0 breaks the window too. */
    if ((number & 7) == 0) {
        stream->in_window = 1;
        stream->current_invalid = model->write_break[cav] == cycle;
        stream->sample0_cycle = cycle;
    }
    stream->window[number & 7] = values;
    stream->accept_cycle = cycle;
    stream->accept_time = timer_time(cycle);
    stream->expected = (uint16_t)(number + 1);
    if ((number & 7) == 7)
        close_window(cav, (uint16_t)(number >> 3), cycle);
    check_trigger(cycle);
    return hit;
}

void gqm_frame_fault(long long cycle)
{
    if (!enter(cycle))
        return;
    fault_status(-1, FAULT_FRAME_KIND, cycle + 1);
    disarm(GQ_CAUSE_STREAM_BIT, cycle);
}

void gqm_advance(long long cycle)
{
    if (enter(cycle))
        advance_to(cycle, 1);
}

/* An idle or completion timer due in the stall cycle declares in the next cycle without a
   stall. The 4,096th consecutive stall is the bound cycle. */
void gqm_stall(long long cycle)
{
    if (!model) {
        fprintf(stderr, "gq_model: call before gqm_reset\n");
        return;
    }
    if (model->port_mode) {
        note_error("stall reported while the model keeps the input slice");
        return;
    }
    if (cycle < model->now || cycle <= model->last_stall) {
        char message[160];

        snprintf(message, sizeof(message), "stall in cycle %lld after cycle %lld", cycle,
                 cycle < model->now ? model->now : model->last_stall);
        note_error(message);
        return;
    }
    advance_to(cycle, 0);
    model->stall_run = cycle == model->last_stall + 1 ? model->stall_run + 1 : 1;
    model->stalls++;
    model->last_stall = cycle;
    if (model->stall_run == STALL_LIMIT) {
        recover(cycle);
        model->stall_run = 0;
    }
}

void gqm_tick(long long cycle, long long tm_time)
{
    if (!enter(cycle))
        return;
    model->have_tick = 1;
    model->tick_cycle = cycle;
    model->tick_time = tm_time;
    model->recent_ticks[model->recent_next] = cycle;
    model->recent_times[model->recent_next] = tm_time;
    model->recent_next = (model->recent_next + 1) % RECENT_TICKS;
    if (model->recent_count < RECENT_TICKS)
        model->recent_count++;
}

/* The swap takes effect at the edge that ends the cycle before the one given.
   Its checks see the state as it stood before that edge, a disarm event whose
   edge is the same one leaves the flag clear, and an event one cycle later lets
   the swap arm and clears the flag at the next edge. */
int gqm_swap_effect(long long cycle)
{
    long long edge = cycle - 1;
    uint32_t computed;
    int changed;
    int any_enabled;
    int refill_complete = 1;
    int no_cause;
    int checks;
    int armed_by_swap;
    int was_armed;
    int c;

    if (!enter(cycle))
        return 0;
    if (!model->swap_pending) {
        note_error("swap effect with no swap pending");
        return model->armed;
    }
    if (model->access_cycle != NEVER && edge >= model->access_cycle &&
        (model->access_command & 3u) == 1u << GQ_BANK_CMD_WRITE &&
        (int)((model->bank_addr >> GQ_BANK_ADDR_BANK) & 1) == model->swap_target) {
        char message[160];

        snprintf(message, sizeof(message),
                 "swap at the edge ending cycle %lld, in the access phase from %lld of a write to its target", edge,
                 model->access_cycle);
        note_error(message);
    }
    if (model->bank_restart != NEVER && edge >= model->bank_restart && edge <= model->bank_restart + 2) {
        char message[160];

        snprintf(message, sizeof(message),
                 "swap at the edge ending cycle %lld, %lld edges after a bank port write restarted its walk", edge,
                 edge - model->bank_restart);
        note_error(message);
    }
    computed = compute_digest(model->swap_target);
    changed = model->swap_target != model->active_bank;
    any_enabled = model->cav_en != 0;
    model->refill_free = 0;
    for (c = 0; c < model->config.n_cav; c++) {
        uint32_t count = model->refill[c];

        if (model->refill_restart_cycle[c] >= edge)
            count = model->refill_before[c];
        else if (model->refill_restart_cycle[c] == edge - 1 && model->refill_before[c] != count)
            model->refill_free = 1; /* the edge of a stream or ECC restart is not given */
        if (enabled(c) && count != (uint32_t)model->config.rf)
            refill_complete = 0;
    }
    no_cause = cause_in(cycle - 1) == 0;

    model->active_bank = model->swap_target;
    model->swap_pending = 0;
    if (model->access_cycle != NEVER && edge <= model->access_cycle)
        model->access_active = model->active_bank;
    model->crc_result = computed;
    model->crc_known = 1;
    if (changed)
        for (c = 0; c < GQ_MAX_CAV; c++)
            refill_restart(c, cycle);

    was_armed = armed_in(edge);
    checks = computed == model->digest && !changed && any_enabled && refill_complete && no_cause;
    armed_by_swap = checks && model->last_event_edge != edge;
    model->armed = checks && model->last_event_edge < edge;
    if (!model->armed)
        for (c = 0; c < GQ_MAX_CAV; c++)
            model->decision[c].count = 0;
    model->swap_outcome = (uint32_t)(computed == model->digest) | (uint32_t)refill_complete << 1 |
                          (uint32_t)no_cause << 2 | (uint32_t)!changed << 3 | (uint32_t)armed_by_swap << 4;
    model->swap_count = (model->swap_count + 1) & 0xFF;
    model->swap_cycle = cycle;
    sticky_set(&model->irq_status, 1u << 6, cycle);
    flag_change(edge, armed_by_swap);
    if (was_armed && !armed_by_swap)
        at_edge(edge, &model->irq_status, 1u << 5, NULL);
    if (armed_by_swap && model->last_event_edge > edge) {
        /* armed for one cycle by the swap, then cleared by the event */
        was_armed = 1;
        model->fell_cycle = model->last_event_edge - 1;
        flag_change(model->last_event_edge, 0);
        at_edge(model->last_event_edge, &model->irq_status, 1u << 5, NULL);
    }
    if (was_armed != model->armed)
        mark_evaluations(cycle, GQM_FLAG_DECISION_FREE);
    if (computed != model->digest)
        cause_change(edge, 1u << GQ_CAUSE_SWAP_BIT, 0);
    apply_policy(cycle);
    return model->armed;
}

/* The counter, ECC_UNCORR, the cause and the flag all change at the edge that ends the cycle
   given, which a testbench finds two cycles before irq rises. */
void gqm_uncorrectable(long long cycle, int memory, int cav_mask)
{
    static const int counters[3] = {GQ_R_ECC_UNCORR_WBANK, GQ_R_ECC_UNCORR_HIST, GQ_R_ECC_UNCORR_PM};
    int c;

    if (!enter(cycle) || memory < 0 || memory > 2)
        return;
    if (model->ecc_cycle[memory] != cycle)
        counter_add(counter_at(counters[memory]), 1, cycle);
    model->ecc_cycle[memory] = cycle;
    sticky_set(&model->irq_status, 1u << 3, cycle);
    if (memory == GQM_MEM_HIST)
        for (c = 0; c < model->config.n_cav; c++)
            if ((cav_mask >> c) & 1)
                refill_restart(c, cycle);
    disarm_at(GQ_CAUSE_ECC_BIT, cycle, cycle);
}

/* A reported miss belongs to the evaluation whose miss falls in that cycle. One that the model
   has already raised for a withheld decision is not counted again. */
void gqm_deadline_miss(long long cycle)
{
    struct evaluation *owner = NULL;
    int k;

    if (!enter(cycle))
        return;
    advance_to(cycle, 1);
    for (k = model->eval_count - 1; k >= 0 && k >= model->eval_count - 4; k--) {
        struct evaluation *eval = &model->evals[k];

        if (eval->miss_cycle == cycle && eval->withheld)
            return;
        if (!eval->miss_cycle && eval->ref_cycle < cycle && miss_due(eval) == cycle) {
            owner = eval;
            break;
        }
    }
    if (!owner)
        model->untied_miss = cycle;
    raise_miss(owner, cycle, 1);
}

/* For a build outside the Latency table, such as the self-test's, figures chosen by the caller. */
void gqm_latency(int first_decision, int held_start, int waiting_start)
{
    if (!model)
        return;
    if (model->eval_count) {
        note_error("latency figures given after a trigger");
        return;
    }
    model->latency.n_cav = model->config.n_cav;
    model->latency.n_ch = model->config.n_ch;
    model->latency.n_layers = model->config.n_layers;
    model->latency.first_decision = first_decision;
    model->latency.held_start = held_start;
    model->latency.waiting_start = waiting_start;
    model->have_latency = 1;
}

void gqm_withhold(int index, int cav)
{
    if (!model)
        return;
    if (index < model->eval_count || cav < 0 || cav >= model->config.n_cav ||
        model->withhold_count == WITHHOLD_LIMIT) {
        note_error("withheld decision of an evaluation already triggered or of no cavity");
        return;
    }
    model->withholds[model->withhold_count].index = index;
    model->withholds[model->withhold_count].cav = cav;
    model->withhold_count++;
}

/* A schedule error counts, interrupts and disarms at the edge that ends the cycle after the
   failing one. It restarts the refill count of the cavity the schedule names at that edge, and
   the evaluation in progress leaves that count at 0 when it ends. */
void gqm_schedule_error(long long cycle, int cav)
{
    int k;

    if (!enter(cycle))
        return;
    at_edge(cycle + 1, &model->irq_status, 1u << 3, counter_at(GQ_R_SCHED_ERR));
    if (cav >= 0 && cav < model->config.n_cav) {
        for (k = model->refill_next; k < model->eval_count; k++) {
            struct evaluation *eval = &model->evals[k];

            if (eval->start_cycle <= cycle && eval->end_cycle >= cycle)
                eval->broken |= (uint8_t)(1u << cav);
        }
        refill_restart(cav, cycle + 1);
    }
    disarm(GQ_CAUSE_ECC_BIT, cycle);
}

/* STREAM READY */

/* The network reads a window's features within 64 cycles of the start of its evaluation, and
   the ports do not show that start. Every decision of an evaluation follows its start, and
   all of them come by latency DEADLINE unless the evaluation raises a miss. The release is
   therefore due by latency DEADLINE + 64, and an evaluation that raised a miss has no bound. */
#define READ_BOUND 64

static int eval_missed(int index)
{
    const struct evaluation *eval = &model->evals[index];

    if (eval->flags & GQM_FLAG_MISS)
        return 1;
    if (model->untied_miss != NEVER && model->untied_miss >= miss_due(eval))
        return 2;
    return 0;
}

static int release_lost(int eval)
{
    int k;

    for (k = 0; k < model->lost_count; k++)
        if (model->lost[k] == eval)
            return 1;
    return 0;
}

/* The evaluation whose release frees the buffer read by the one given: the n-th release that
   reaches the ingest since the latest recovery frees the buffer of the n-th trigger. */
static int releaser(int eval)
{
    int position = eval - model->release_first;
    int n;

    if (position < 0)
        return eval;
    for (n = model->release_first;; n++)
        if (!release_lost(n) && position-- == 0)
            return n;
}

/* The stall rule for a beat at the slice output in the cycle. A closing beat 0 waits while the
   buffer of its parity is held by another window. The buffer is held through the trigger cycle
   of that window, because its evaluation cannot start earlier, and may be released in any later
   cycle up to the bound. */
static int stall_rule(const struct port_beat *beat, long long cycle, long long *detail)
{
    const struct window_buffer *buffer;
    uint16_t window = (uint16_t)(beat->seq >> 3);
    long long ref_cycle;
    int eval;
    int k;

    for (k = 0; k < 5; k++)
        detail[k] = -1;
    if (beat->place != PLACE_BEAT0) {
        detail[0] = GQM_BEAT_NOT_FIRST;
        return GQM_READY_TAKE;
    }
    if ((beat->seq & 7) != 7) {
        detail[0] = GQM_BEAT_NOT_CLOSING;
        return GQM_READY_TAKE;
    }
    buffer = &model->buffers[window & 1];
    if (buffer->state == BUFFER_FREE) {
        detail[0] = GQM_BEAT_BUFFER_FREE;
        return GQM_READY_TAKE;
    }
    detail[1] = buffer->window;
    if (buffer->window == window) {
        detail[0] = GQM_BEAT_SAME_WINDOW;
        return GQM_READY_TAKE;
    }

    /* The model evaluates a trigger released by a CAV_EN write one cycle after its
       reference cycle, so the pending release counts as the trigger. Releases free the
       buffers in trigger order, so after a lost release a later evaluation frees it. */
    eval = buffer->state == BUFFER_OPEN ? model->eval_count : buffer->eval;
    if (buffer->state == BUFFER_OPEN && model->release_cycle == NEVER) {
        detail[0] = GQM_BEAT_HELD;
        return GQM_READY_WAIT;
    }
    eval = releaser(eval);
    detail[2] = eval;
    if (eval < model->eval_count) {
        ref_cycle = model->evals[eval].ref_cycle;
    } else if (eval == model->eval_count && model->release_cycle != NEVER) {
        ref_cycle = model->release_cycle;
    } else {
        detail[0] = GQM_BEAT_HELD;
        return GQM_READY_WAIT;
    }
    detail[3] = ref_cycle;
    detail[4] = miss_due_from(ref_cycle) - 1 + READ_BOUND;
    if (cycle <= ref_cycle) {
        detail[0] = GQM_BEAT_HELD;
        return GQM_READY_WAIT;
    }
    if (cycle <= detail[4] || (eval < model->eval_count && eval_missed(eval))) {
        detail[0] = GQM_BEAT_READING;
        return GQM_READY_EITHER;
    }
    detail[0] = GQM_BEAT_OVERDUE;
    return GQM_READY_LATE;
}

static struct port_beat *slice_beat(int k)
{
    return &model->beats[(model->beat_first + k) % PORT_LOG];
}

/* beats the slice holds at the start of the cycle */
static int slice_count(long long cycle)
{
    int n = 0;
    int k;

    for (k = 0; k < model->beat_count; k++)
        if (slice_beat(k)->cycle < cycle)
            n++;
    return n;
}

static int transferred_in(long long cycle)
{
    int k;

    for (k = 0; k < model->beat_count; k++)
        if (slice_beat(k)->cycle == cycle)
            return 1;
    return 0;
}

/* s_axis_tready seen in the cycle, or -1 */
static int ready_seen(long long cycle)
{
    int slot = (int)(cycle % PORT_LOG);

    return model->seen_cycle[slot] == cycle ? model->seen_ready[slot] : -1;
}

/* next cycle of the slice output to process up to last, or NEVER */
static long long output_due(long long last)
{
    long long due;

    if (!model->port_mode || model->beat_count == 0) {
        if (model->out_next <= last) {
            model->out_next = last + 1;
            model->run = 0;
        }
        return NEVER;
    }
    due = slice_beat(0)->cycle + 1;
    if (due < model->out_next)
        due = model->out_next;
    return due <= last ? due : NEVER;
}

static void frame_fault_at(long long cycle)
{
    fault_status(-1, FAULT_FRAME_KIND, cycle + 1);
    disarm(GQ_CAUSE_STREAM_BIT, cycle);
}

/* The beat leaves the slice in the cycle and is accepted. */
static void take_beat(const struct port_beat *beat, long long cycle)
{
    struct window_buffer *buffer;

    switch (beat->place) {
    case PLACE_BEAT0:
        buffer = &model->buffers[(beat->seq >> 3) & 1];
        if ((beat->seq & 7) == 7 && buffer->state == BUFFER_TRIGGERED && buffer->window != (beat->seq >> 3)) {
            buffer->state = BUFFER_FREE;
            model->reads_ended++;
        }
        model->pair_bad = 0;
        if (beat->last) {
            frame_fault_at(cycle);
        } else if (beat->cav >= model->config.n_cav) {
            frame_fault_at(cycle);
            model->pair_bad = 1;
        }
        break;
    case PLACE_BEAT1:
        if (!beat->last)
            frame_fault_at(cycle);
        else if (model->pair_bad)
            ;
        else if (!beat->has_sample)
            note_error("beat 1 left the slice with no sample data given for it");
        else
            take_sample(cycle, beat->sample_cav, beat->seq, beat->iq);
        break;
    default:
        break;
    }
}

static void stall_cycle(long long cycle)
{
    model->stalls++;
    model->last_stall = cycle;
}

/* P0, the window period of layer 0 */
static int layer0_period(void)
{
    int lanes = (24 + model->config.n_lane - 1) / model->config.n_lane;
    int channels = model->config.n_ch / 8;

    return lanes > channels ? lanes : channels;
}

/* Evaluations that take their last cavity's features after the recovery cycle use zero features
   and no valid window for the cavities they take after it. The model takes them to start at
   latency 39, as on a free network. Flushed evaluations are the latest ones, so every later
   evaluation is run again on the history that the first of them left. */
static void flush_evaluations(long long recovery)
{
    int period = layer0_period();
    int first = model->eval_count;
    int k;
    int c;

    while (first > 0) {
        const struct evaluation *eval = &model->evals[first - 1];

        if (eval->ref_cycle + READ_LATENCY + (long long)(model->config.n_cav - 1) * period <= recovery)
            break;
        first--;
    }
    if (first == model->eval_count)
        return;
    load_weights();
    for (k = first; k < model->eval_count; k++) {
        struct evaluation *eval = &model->evals[k];

        eval->flushed = 1;
        for (c = 0; c < model->config.n_cav; c++) {
            int8_t features[GQ_N_FEAT];
            int j;

            if (eval->ref_cycle + READ_LATENCY + (long long)c * period > recovery) {
                eval->features[c] = 0;
                eval->valid_mask &= (uint8_t)~(1u << c);
            }
            for (j = 0; j < GQ_N_FEAT; j++)
                features[j] = (int8_t)(eval->features[c] >> (8 * j));
            eval->scores[c] = (int8_t)gq_net_eval(&model->config, &model->weights, &model->history[c], eval->index,
                                                  features, NULL);
            eval->tick[4 + c / 4] &= ~(0xFFu << (8 * (c % 4)));
            eval->tick[4 + c / 4] |= (uint32_t)(uint8_t)eval->scores[c] << (8 * (c % 4));
            eval->tick[8 + 2 * c] = (uint32_t)eval->features[c];
            eval->tick[9 + 2 * c] = (uint32_t)(eval->features[c] >> 32);
            if (!((eval->withheld >> c) & 1))
                model->score[c] = eval->scores[c];
            eval->decided[c] = (int8_t)model->score[c];
        }
        eval->tick[3] = (eval->tick[3] & ~0xFFu) | eval->valid_mask;
        eval->flags |= GQM_FLAG_DECISION_FREE;
    }
}

/* The bound cycle: every enabled cavity takes one stale fault, no window triggers, and at its
   closing edge both window buffers recover and the last triggered window is forgotten. */
static void recover(long long cycle)
{
    int any = 0;
    int c;

    for (c = 0; c < model->config.n_cav; c++) {
        struct stream *stream = &model->stream[c];

        if (!enabled(c))
            continue;
        any = 1;
        stream->synced = 0;
        stream->in_window = 0;
        stream->pending = 0;
        refill_break(c, cycle + 1);
        fault_status(c, GQ_FLT_STALE_BIT, cycle + 1);
    }
    if (any)
        disarm(GQ_CAUSE_STREAM_BIT, cycle);
    note_idle(cycle);
    flush_evaluations(cycle);
    for (c = 0; c < 2; c++)
        model->buffers[c].state = BUFFER_FREE;
    model->lost_count = 0;
    model->release_first = model->eval_count;
    model->window_open = 0;
    model->release_cycle = NEVER;
    model->have_triggered = 0;
    model->recovery_cycle = cycle;
    model->recoveries++;
}

/* One cycle of the slice output. A beat whose release is free is taken when the s_axis_tready
   seen in the next cycle shows that the slice made room, and otherwise waits, so the model takes
   the latest cycle the port allows. */
static void output_cycle(long long cycle)
{
    struct output_step *step = &model->last_step;
    int count = slice_count(cycle);
    int k;

    if (cycle != model->out_next)
        model->run = 0;
    model->out_next = cycle + 1;
    step->cycle = cycle;
    step->taken = 0;
    step->observed = 0;
    step->rule = GQM_READY_TAKE;
    step->reason = GQM_BEAT_ROOM;
    for (k = 0; k < 5; k++)
        step->detail[k] = -1;
    if (count == 0) {
        model->run = 0;
        return;
    }

    step->rule = stall_rule(slice_beat(0), cycle, step->detail);
    step->reason = (int)step->detail[0];
    if (step->rule == GQM_READY_TAKE) {
        step->taken = 1;
    } else if (step->rule != GQM_READY_WAIT) {
        /* Past the latest release the buffer must be free, so the beat leaves unless the port
           shows otherwise. */
        if (count + transferred_in(cycle) == SLICE_ENTRIES && ready_seen(cycle + 1) >= 0) {
            step->observed = 1;
            step->taken = ready_seen(cycle + 1);
        } else {
            step->taken = step->rule == GQM_READY_LATE;
        }
    }
    if (!step->taken) {
        stall_cycle(cycle);
        if (++model->run == STALL_LIMIT) {
            step->rule = GQM_READY_WAIT;
            step->reason = GQM_BEAT_BOUND;
            step->detail[0] = GQM_BEAT_BOUND;
            recover(cycle);
            model->run = 0;
        }
        return;
    }
    model->run = 0;
    k = model->exit_next;
    model->exit_port[k] = slice_beat(0)->cycle;
    model->exit_head[k] = slice_beat(0)->cycle + 1 > model->last_take + 1 ? slice_beat(0)->cycle + 1
                                                                           : model->last_take + 1;
    model->exit_take[k] = cycle;
    model->exit_next = (k + 1) % EXIT_LOG;
    model->last_take = cycle;
    take_beat(slice_beat(0), cycle);
    model->beat_first = (model->beat_first + 1) % PORT_LOG;
    model->beat_count--;
}

/* s_axis_tready in the cycle: 1 while the slice holds at most one beat. The detail names the
   beat at the slice output in the cycle before, which decided it. */
int gqm_tready(long long cycle, int valid, int seq, long long *detail)
{
    const struct output_step *step;
    int count;
    int k;

    (void)valid;
    (void)seq;
    for (k = 0; k < 5; k++)
        detail[k] = -1;
    if (!model)
        return GQM_READY_TAKE;
    detail[0] = GQM_BEAT_ROOM;
    if (!model->port_mode || cycle <= model->reset_cycle)
        return GQM_READY_TAKE;

    /* A model held behind the port has not processed the slice output of the cycles before, so
       its beats are taken to leave unless the stall rule could stop one. */
    count = slice_count(cycle);
    if (model->out_next < cycle) {
        long long t;
        int taken = 0;

        for (t = model->out_next; t < cycle && taken < model->beat_count; t++) {
            long long rule_detail[5];

            if (slice_beat(taken)->cycle >= t)
                continue;
            if (stall_rule(slice_beat(taken), t, rule_detail) != GQM_READY_TAKE) {
                for (k = 0; k < 5; k++)
                    detail[k] = rule_detail[k];
                return slice_count(cycle) - taken < SLICE_ENTRIES ? GQM_READY_TAKE : GQM_READY_EITHER;
            }
            taken++;
        }
        count -= taken;
    }
    if (count < SLICE_ENTRIES)
        return GQM_READY_TAKE;

    step = &model->last_step;
    for (k = 0; k < 5; k++)
        detail[k] = step->detail[k];
    detail[0] = step->reason;
    if (step->cycle != cycle - 1 || step->rule == GQM_READY_WAIT || !step->observed)
        return GQM_READY_WAIT;
    return step->rule;
}

/* The port in the cycle, as the testbench saw it. A beat transferred enters the slice, and the
   s_axis_tready seen decides a free release of the cycle before. Returns the reads seen to end
   since the last call. */
int gqm_beat(long long cycle, int valid, int seq, int cav, int last, int ready)
{
    struct port_beat *beat;
    int slot = (int)(cycle % PORT_LOG);
    int ended;

    if (!model)
        return 0;
    if (cycle <= model->last_beat || cycle < model->reset_cycle) {
        char message[160];

        snprintf(message, sizeof(message), "beat in cycle %lld after cycle %lld", cycle, model->last_beat);
        note_error(message);
        return 0;
    }
    model->port_mode = 1;
    model->last_beat = cycle;
    model->seen_cycle[slot] = cycle;
    model->seen_ready[slot] = ready != 0;
    ended = model->reads_ended;
    model->reads_ended = 0;
    if (!valid || !ready)
        return ended;
    if (model->beat_count == PORT_LOG) {
        note_error("input slice overflow");
        return ended;
    }

    beat = slice_beat(model->beat_count);
    memset(beat, 0, sizeof(*beat));
    beat->cycle = cycle;
    beat->seq = (uint16_t)seq;
    beat->cav = cav & 0xFF;
    beat->last = last != 0;
    beat->place = model->beat_place;
    model->beat_count++;
    switch (model->beat_place) {
    case PLACE_BEAT0:
        model->beat_place = last ? PLACE_BEAT0 : PLACE_BEAT1;
        break;
    case PLACE_BEAT1:
        model->beat_place = last ? PLACE_BEAT0 : PLACE_DROP;
        break;
    default:
        if (last)
            model->beat_place = PLACE_BEAT0;
        break;
    }
    return ended;
}

/* The data of a sample whose beat 1 was transferred at the port in the cycle. It takes effect
   when that beat leaves the slice. A cavity index out of range is seen on beat 0. */
void gqm_port_sample(long long cycle, int cav, int seq, int pi, int pq, int fi, int fq, int ri, int rq)
{
    int k;

    if (!model || cav < 0 || cav >= model->config.n_cav)
        return;
    for (k = model->beat_count - 1; k >= 0; k--) {
        struct port_beat *beat = slice_beat(k);

        if (beat->cycle != cycle)
            continue;
        if (beat->place != PLACE_BEAT1)
            break;
        beat->seq = (uint16_t)seq;
        beat->has_sample = 1;
        beat->sample_cav = cav;
        beat->iq[0] = (int16_t)pi;
        beat->iq[1] = (int16_t)pq;
        beat->iq[2] = (int16_t)fi;
        beat->iq[3] = (int16_t)fq;
        beat->iq[4] = (int16_t)ri;
        beat->iq[5] = (int16_t)rq;
        return;
    }
    note_error("sample data for no beat 1 in the slice");
}

void gqm_hold_release(int index)
{
    if (!model)
        return;
    if (model->lost_count == WITHHOLD_LIMIT || index < model->release_first) {
        note_error("suppressed release of an evaluation before the latest recovery, or too many");
        return;
    }
    model->lost[model->lost_count++] = index;
}

/* cycle in which the beat transferred at the port in the cycle left the slice, and the first
   cycle it stood at the output, or -1 while it is held or long gone */
long long gqm_slice_exit(long long port_cycle, long long *head_cycle)
{
    int k;

    *head_cycle = -1;
    if (!model)
        return -1;
    for (k = 0; k < EXIT_LOG; k++)
        if (model->exit_take[k] > 0 && model->exit_port[k] == port_cycle) {
            *head_cycle = model->exit_head[k];
            return model->exit_take[k];
        }
    return -1;
}

/* bound cycle of the run of stall cycles that holds in the latest cycle taken, if it lasts,
   or -1 */
long long gqm_bound_due(void)
{
    if (!model || !model->port_mode || model->run == 0)
        return -1;
    return model->out_next - 1 + (STALL_LIMIT - model->run);
}

long long gqm_recovery_cycle(void)
{
    return model && model->recovery_cycle != NEVER ? model->recovery_cycle : -1;
}

int gqm_eval_missed(int index)
{
    if (!model || index < 0 || index >= model->eval_count)
        return -1;
    return eval_missed(index);
}

/* RESULTS */

/* The block raises the miss of an evaluation with a withheld decision in the cycle after the
   evaluation ends, which the model does not time. Up to latency DEADLINE + 1, where the model
   raises it, every register the miss changes is free. */
static int miss_pending(long long cycle)
{
    int k;

    for (k = 0; k < model->late_count; k++) {
        const struct evaluation *eval = &model->evals[model->late[k]];

        if (cycle > eval->ref_cycle && cycle <= miss_due(eval))
            return 1;
    }
    return 0;
}

static int near_trigger(long long cycle)
{
    return model->eval_count && cycle <= model->evals[model->eval_count - 1].ref_cycle + (long long)model->deadline;
}

static uint32_t irq_raw(long long cycle)
{
    uint32_t raw = 0;
    int c;

    for (c = 0; c < model->config.n_cav; c++) {
        if (model->decision[c].latch)
            raw |= 1u;
        if (model->fault_cause[c].value)
            raw |= 2u;
    }
    if (model->module_fault.value)
        raw |= 2u;
    if (!armed_in(cycle))
        raw |= 1u << 5;
    if (model->swap_pending)
        raw |= 1u << 6;
    if (model->fifo_ovf.value)
        raw |= 1u << 10;
    return raw;
}

int gqm_apb_read(int addr_in, long long cycle, int *data_out, int *mask_out)
{
    int addr = addr_in & 0xFFC;
    uint32_t data = 0;
    uint32_t mask = 0xFFFFFFFFu;
    int norm_or_cal;
    uint32_t *reg;
    uint32_t field;
    int error = 0;
    int cav;
    int c;

    *data_out = 0;
    *mask_out = 0;
    if (!enter(cycle))
        return 0;

    if (addr >= GQ_R_NORM0) {
        cav = calibration_cavity(addr, &norm_or_cal, &reg, &field);
        if (cav < 0)
            error = 1;
        else
            data = *reg;
    } else if (addr >= GQ_R_BANK_DATA0 && addr < GQ_R_BANK_DATA0 + 32) {
        data = model->bank_data[(addr - GQ_R_BANK_DATA0) / 4];
    } else if (addr >= GQ_R_ECC_CORR_WBANK && addr <= GQ_R_SCHED_ERR) {
        data = counter_at(addr)->value;
        if (addr == GQ_R_ECC_CORR_WBANK || addr == GQ_R_ECC_CORR_HIST || addr == GQ_R_ECC_CORR_PM ||
            addr == GQ_R_MISSED_CAPTURE || (addr == GQ_R_EVAL_COUNT && near_trigger(cycle)))
            mask = 0;
    } else if (addr >= GQ_R_FAULT_CAV0 && addr < GQ_R_SCORE0 + 4 * GQ_MAX_CAV) {
        cav = (addr & 0x1F) / 4;
        if (cav >= model->config.n_cav)
            error = 1;
        else if (addr < GQ_R_SAT_CAV0)
            data = model->fault_cav[cav].value;
        else if (addr < GQ_R_FAULT_CAUSE0) {
            data = model->sat_cav[cav].value;
            if (model->stream[cav].close_saturations && cycle <= model->stream[cav].close_cycle + WRITE_SPAN)
                mask = 0;
        }
        else if (addr < GQ_R_REFILL0)
            data = model->fault_cause[cav].value;
        else if (addr < GQ_R_SCORE0) {
            data = model->refill[cav];
            if (cycle <= model->last_refill_restart + (long long)model->deadline)
                mask = 0;
        } else {
            data = (uint32_t)model->score[cav] & 0xFFu;
            if (near_trigger(cycle))
                mask = 0;
        }
    } else {
        switch (addr) {
        case GQ_R_ID:
            data = 0x47514453u;
            break;
        case GQ_R_BUILD:
            data = (uint32_t)model->config.n_cav | (uint32_t)model->config.n_ch << 8 |
                   (uint32_t)model->config.n_layers << 16 | 1u << 24;
            break;
        case GQ_R_SCRATCH:
            data = model->scratch;
            break;
        case GQ_R_STATUS:
            data = (uint32_t)armed_in(cycle) << 1 | (uint32_t)(cycle >= model->reset_cycle + init_cycles() + 1);
            mask = ~0xCu;
            break;
        case GQ_R_CAV_EN:
            data = model->cav_en;
            break;
        case GQ_R_POLICY:
            data = model->policy;
            break;
        case GQ_R_STALE_LIMIT:
            data = model->stale_limit;
            break;
        case GQ_R_SKEW_LIMIT:
            data = model->skew_limit;
            break;
        case GQ_R_DEADLINE:
            data = model->deadline;
            break;
        case GQ_R_DIGEST:
            data = model->digest;
            break;
        case GQ_R_SWAP:
        case GQ_R_CLEAR_KEY:
        case GQ_R_CLEAR_MASK:
        case GQ_R_TRIP_POP:
        case GQ_R_BANK_CMD:
        case GQ_R_DMA_CTRL:
            break;
        case GQ_R_ARM_STATUS:
            data = (uint32_t)armed_in(cycle) | (uint32_t)model->active_bank << 1 |
                   (uint32_t)model->swap_pending << 2 | (uint32_t)(model->swap_pending && model->swap_target) << 5 |
                   model->swap_outcome << 8 | (uint32_t)model->swap_count << 16;
            mask = ~(0x18u | (model->swap_pending ? 0u : 0x20u) | (model->refill_free ? 1u << 9 : 0u));
            /* the walk a bank port write restarted is still running two cycles later */
            if (model->swap_pending && cycle > model->bank_restart && cycle <= model->bank_restart + 2)
                mask |= 1u << GQ_ARM_READY;
            break;
        case GQ_R_CRC_RESULT:
            data = model->crc_result;
            mask = model->crc_known ? 0xFFFFFFFFu : 0;
            break;
        case GQ_R_DISARM_CAUSE:
            data = cause_in(cycle);
            break;
        case GQ_R_TRIP_HI:
            data = model->trip_hi;
            break;
        case GQ_R_TRIP_LO:
            data = model->trip_lo;
            break;
        case GQ_R_PERSIST:
            data = model->persist;
            break;
        case GQ_R_TRIP_STATUS:
            for (c = 0; c < model->config.n_cav; c++)
                data |= (uint32_t)model->decision[c].latch << c;
            break;
        case GQ_R_TRIP_FIFO_STAT:
            data = (uint32_t)model->fifo_count | model->fifo_ovf.value;
            break;
        case GQ_R_TRIP_REC0:
        case GQ_R_TRIP_REC1:
        case GQ_R_TRIP_REC2:
        case GQ_R_TRIP_REC3:
        case GQ_R_TRIP_REC4:
            if (model->fifo_count) {
                const struct trip_record *record = &model->trips[model->fifo_index[model->fifo_head]];
                int word = (addr - GQ_R_TRIP_REC0) / 4;

                data = record->rec[word];
                if (record->bound && (word == 4 || ((word == 2 || word == 3) &&
                                                     tick_between(record->cycle, record->cycle + record->bound))))
                    mask = 0;
            }
            break;
        case GQ_R_MAX_LATENCY:
            mask = 0;
            break;
        case GQ_R_IRQ_STATUS:
            data = model->irq_status.value;
            mask = ~0x384u;
            break;
        case GQ_R_IRQ_ENABLE:
            data = model->irq_enable;
            break;
        case GQ_R_IRQ_RAW:
            data = irq_raw(cycle);
            mask = ~0x380u;
            break;
        case GQ_R_MODULE_FAULT:
            data = model->module_fault.value;
            break;
        case GQ_R_BANK_ADDR:
            data = model->bank_addr;
            break;
        case GQ_R_BANK_STATUS:
            data = model->bank_status;
            break;
        case GQ_R_PM_CTRL:
            data = model->pm_ctrl;
            break;
        case GQ_R_PM_POST:
            data = model->pm_post;
            break;
        case GQ_R_PM_STATUS:
        case GQ_R_DMA_STATUS:
            mask = 0;
            break;
        case GQ_R_DMA_ADDR_LO:
            data = model->dma_addr_lo;
            break;
        case GQ_R_DMA_ADDR_HI:
            data = model->dma_addr_hi;
            break;
        default:
            error = 1;
            break;
        }
    }

    if (miss_pending(cycle)) {
        switch (addr) {
        case GQ_R_DEADLINE_MISS:
            mask = 0;
            break;
        case GQ_R_DISARM_CAUSE:
            mask &= ~(1u << GQ_CAUSE_DEADLINE_BIT);
            break;
        case GQ_R_IRQ_STATUS:
            mask &= ~0x30u;
            break;
        case GQ_R_IRQ_RAW:
            mask &= ~0x20u;
            break;
        case GQ_R_STATUS:
            mask &= ~0x2u;
            break;
        case GQ_R_ARM_STATUS:
            mask &= ~0x1u;
            break;
        default:
            break;
        }
    }

    if (error) {
        data = 0;
        mask = 0xFFFFFFFFu;
    }
    *data_out = (int)data;
    *mask_out = (int)mask;
    return error;
}

int gqm_eval_count(void)
{
    return model ? model->eval_count : 0;
}

int gqm_eval_decided(int index, int *scores)
{
    const struct evaluation *eval;
    int c;

    if (!model || index < 0 || index >= model->eval_count)
        return -1;
    eval = &model->evals[index];
    for (c = 0; c < GQ_MAX_CAV; c++)
        scores[c] = eval->decided[c];
    return eval->withheld;
}

int gqm_eval_get(int index, long long *ref_cycle, int *valid_mask, long long *features, int *scores, int *flags)
{
    const struct evaluation *eval;
    int c;

    if (!model || index < 0 || index >= model->eval_count)
        return -1;
    eval = &model->evals[index];
    *ref_cycle = eval->ref_cycle;
    *valid_mask = eval->valid_mask;
    for (c = 0; c < GQ_MAX_CAV; c++) {
        features[c] = (long long)eval->features[c];
        scores[c] = eval->scores[c];
    }
    *flags = (int)eval->flags;
    return 0;
}

long long gqm_eval_end(int index)
{
    if (!model || index < 0 || index >= model->eval_count)
        return -1;
    return model->evals[index].end_cycle;
}

int gqm_trip_count(void)
{
    return model ? model->trip_count : 0;
}

int gqm_trip_get(int index, int *rec, long long *cycle)
{
    const struct trip_record *record;
    int k;

    if (!model || index < 0 || index >= model->trip_count)
        return -1;
    record = &model->trips[index];
    for (k = 0; k < 5; k++)
        rec[k] = (int)record->rec[k];
    *cycle = record->cycle;
    return record->state;
}

int gqm_trip_fifo(int slot)
{
    if (!model || slot < 0 || slot >= model->fifo_count)
        return -1;
    return model->fifo_index[(model->fifo_head + slot) % TRIP_FIFO_DEPTH];
}

int gqm_tick_record(int index, int *words, int *mask)
{
    const struct evaluation *eval;
    int k;

    if (!model || index < 0 || index >= model->eval_count)
        return -1;
    eval = &model->evals[index];
    for (k = 0; k < 24; k++) {
        words[k] = (int)eval->tick[k];
        mask[k] = (int)eval->tick_mask[k];
    }
    return 0;
}

int gqm_armed(void)
{
    return model ? model->armed : 0;
}

/* The flag log keeps every change from eight cycles before the model's cycle on. */
int gqm_armed_at(long long cycle)
{
    if (!model || cycle < model->now - 8)
        return -1;
    return armed_in(cycle);
}

int gqm_disarm_cause(void)
{
    return model ? (int)cause_final() : 0;
}

int gqm_trip_status(void)
{
    int status = 0;
    int c;

    if (!model)
        return 0;
    for (c = 0; c < model->config.n_cav; c++)
        status |= model->decision[c].latch << c;
    return status;
}

int gqm_backstop_status(void)
{
    return model ? model->backstop : 0;
}

int gqm_refill(int cav)
{
    return model && cav >= 0 && cav < model->config.n_cav ? (int)model->refill[cav] : 0;
}

int gqm_digest(int bank)
{
    return model ? (int)compute_digest(bank & 1) : 0;
}

int gqm_image_rows(void)
{
    return model ? model->config.image_rows : 0;
}

const char *gqm_error(void)
{
    return model ? model->error : "no reset";
}
