#ifndef GQ_MODEL_H
#define GQ_MODEL_H

#include <stdint.h>

/* Every call here is also a DPI-C import in gq_model.svh, so the types are
   those of the DPI mapping (int, long long, pointers for arrays). Verilator
   compiles the model as C++, hence the C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* INPUTS */
void gqm_reset(int n_cav, int n_ch, int n_layers, long long cycle);
int gqm_apb_write(int addr, int data, long long cycle);
int gqm_bank_write(int bank, int row, int half, const int *data);
void gqm_bank_access(long long cycle, int command);
int gqm_sample(long long cycle, int cav, int seq, int pi, int pq, int fi, int fq, int ri, int rq);
void gqm_frame_fault(long long cycle);
void gqm_advance(long long cycle);
void gqm_stall(long long cycle);
void gqm_tick(long long cycle, long long tm_time);
int gqm_swap_effect(long long cycle);
void gqm_uncorrectable(long long cycle, int memory, int cav_mask);
void gqm_deadline_miss(long long cycle);
void gqm_latency(int first_decision, int held_start, int waiting_start);
void gqm_withhold(int index, int cav);
void gqm_schedule_error(long long cycle, int cav);
int gqm_beat(long long cycle, int valid, int seq, int cav, int last, int ready);
void gqm_port_sample(long long cycle, int cav, int seq, int pi, int pq, int fi, int fq, int ri, int rq);
void gqm_hold_release(int index);

/* RESULTS */
int gqm_apb_read(int addr, long long cycle, int *data, int *mask);
int gqm_eval_count(void);
int gqm_eval_decided(int index, int *scores);
int gqm_eval_get(int index, long long *ref_cycle, int *valid_mask, long long *features, int *scores,
                 int *flags);
int gqm_eval_missed(int index);
long long gqm_eval_end(int index);
int gqm_tready(long long cycle, int valid, int seq, long long *detail);
int gqm_trip_count(void);
int gqm_trip_get(int index, int *rec, long long *cycle);
int gqm_trip_fifo(int slot);
int gqm_tick_record(int index, int *words, int *mask);
int gqm_armed(void);
int gqm_armed_at(long long cycle);
int gqm_disarm_cause(void);
int gqm_trip_status(void);
int gqm_backstop_status(void);
int gqm_refill(int cav);
int gqm_digest(int bank);
int gqm_image_rows(void);
long long gqm_slice_exit(long long port_cycle, long long *head_cycle);
long long gqm_bound_due(void);
long long gqm_recovery_cycle(void);
const char *gqm_error(void);

/* EVALUATION FLAGS */
#define GQM_FLAG_DECISION_FREE 0x1
#define GQM_FLAG_REFILL_FREE 0x2
#define GQM_FLAG_MISS 0x4
#define GQM_FLAG_ALARM_LSB 8
#define GQM_FLAG_WITHHELD_LSB 16

/* S_AXIS_TREADY, AS GQM_TREADY RETURNS IT */
#define GQM_READY_WAIT 0
#define GQM_READY_TAKE 1
#define GQM_READY_EITHER 2 /* the release may have come */
#define GQM_READY_LATE 3   /* take unless the reading evaluation raised a miss */

/* WHY, IN DETAIL[0], FOR THE BEAT AT THE SLICE OUTPUT */
#define GQM_BEAT_NONE 0        /* no beat on the port */
#define GQM_BEAT_NOT_FIRST 1   /* taken as beat 1, or dropped after a beat 1 without TLAST */
#define GQM_BEAT_NOT_CLOSING 2 /* seq[2:0] is not 7 */
#define GQM_BEAT_BUFFER_FREE 3
#define GQM_BEAT_SAME_WINDOW 4
#define GQM_BEAT_HELD 5    /* held by another window up to its trigger cycle */
#define GQM_BEAT_READING 6 /* held by another window that has triggered */
#define GQM_BEAT_OVERDUE 7 /* past the latest release */
#define GQM_BEAT_ROOM 8    /* the slice holds at most one beat */
#define GQM_BEAT_BOUND 9   /* the beat waited in the bound cycle of a stall */

/* MEMORY CLASSES */
#define GQM_MEM_WBANK 0
#define GQM_MEM_HIST 1
#define GQM_MEM_PM 2

#ifdef __cplusplus
}
#endif

#endif
