// ARITHMETIC
import "DPI-C" function int dpi_requant(
  longint acc,
  int bias,
  int mult,
  int shift,
  int relu
);
import "DPI-C" function longint dpi_rhe(
  longint x,
  int shift
);
import "DPI-C" function int dpi_sat(
  longint x,
  int bits
);
import "DPI-C" function void dpi_cordic(
  int i,
  int q,
  output int amp,
  output int ang
);
import "DPI-C" function int dpi_feature_map(
  longint raw,
  int off,
  int scl,
  int shf,
  output int saturated
);
import "DPI-C" function int dpi_crc32_update(
  int crc,
  int data
);

// PER-SAMPLE VALUES AND WINDOW FEATURES
// values: A, phi, E, Pf, Pr, dE, Pd, D
import "DPI-C" function void dpi_sample_values(
  input int iq[6],
  int kf,
  int kr,
  int ku,
  int phi_ref,
  int have_previous,
  int previous_a,
  int previous_e,
  output int values[8]
);
// raw: the eight raw features, feature j at raw[j]
import "DPI-C" function void dpi_window_features(
  input  int a  [8],
  input  int phi[8],
  input  int pf [8],
  input  int pr [8],
  input  int pd [8],
  input  int d  [8],
  output int raw[8]
);

// BLOCK MODEL INPUTS
import "DPI-C" function void gqm_reset(
  int n_cav,
  int n_ch,
  int n_layers,
  longint cycle
);
import "DPI-C" function int gqm_apb_write(
  int addr,
  int data,
  longint cycle
);
import "DPI-C" function int gqm_bank_write(
  int bank,
  int row,
  int half,
  input int data[8]
);
import "DPI-C" function void gqm_bank_access(
  longint cycle,
  int command
);
import "DPI-C" function int gqm_sample(
  longint cycle,
  int cav,
  int seq,
  int pi,
  int pq,
  int fi,
  int fq,
  int ri,
  int rq
);
import "DPI-C" function void gqm_frame_fault(longint cycle);
import "DPI-C" function void gqm_advance(longint cycle);
import "DPI-C" function void gqm_stall(longint cycle);
import "DPI-C" function void gqm_tick(
  longint cycle,
  longint tm_time
);
import "DPI-C" function int gqm_swap_effect(longint cycle);
import "DPI-C" function void gqm_uncorrectable(
  longint cycle,
  int memory,
  int cav_mask
);
import "DPI-C" function void gqm_deadline_miss(longint cycle);
import "DPI-C" function void gqm_latency(
  int first_decision,
  int held_start,
  int waiting_start
);
import "DPI-C" function void gqm_withhold(
  int index,
  int cav
);
import "DPI-C" function void gqm_schedule_error(
  longint cycle,
  int cav
);
import "DPI-C" function int gqm_beat(
  longint cycle,
  int valid,
  int seq,
  int cav,
  int last,
  int ready
);
import "DPI-C" function void gqm_port_sample(
  longint cycle,
  int cav,
  int seq,
  int pi,
  int pq,
  int fi,
  int fq,
  int ri,
  int rq
);
import "DPI-C" function void gqm_hold_release(int index);

// BLOCK MODEL RESULTS
import "DPI-C" function int gqm_apb_read(
  int addr,
  longint cycle,
  output int data,
  output int mask
);
import "DPI-C" function int gqm_eval_count();
import "DPI-C" function int gqm_eval_decided(
  int index,
  output int scores[8]
);
import "DPI-C" function int gqm_eval_get(
  int index,
  output longint ref_cycle,
  output int valid_mask,
  output longint features[8],
  output int scores[8],
  output int flags
);
import "DPI-C" function int gqm_eval_missed(int index);
import "DPI-C" function longint gqm_eval_end(int index);
// detail: why, holding window, its evaluation, reference cycle, latest release
import "DPI-C" function int gqm_tready(
  longint cycle,
  int valid,
  int seq,
  output longint detail[5]
);
import "DPI-C" function int gqm_trip_count();
import "DPI-C" function int gqm_trip_get(
  int index,
  output int rec[5],
  output longint cycle
);
import "DPI-C" function int gqm_trip_fifo(int slot);
import "DPI-C" function int gqm_tick_record(
  int index,
  output int words[24],
  output int mask[24]
);
import "DPI-C" function int gqm_armed();
import "DPI-C" function int gqm_armed_at(longint cycle);
import "DPI-C" function int gqm_disarm_cause();
import "DPI-C" function int gqm_trip_status();
import "DPI-C" function int gqm_backstop_status();
import "DPI-C" function int gqm_refill(int cav);
import "DPI-C" function int gqm_digest(int bank);
import "DPI-C" function int gqm_image_rows();
import "DPI-C" function longint gqm_slice_exit(
  longint port_cycle,
  output longint head_cycle
);
import "DPI-C" function longint gqm_bound_due();
import "DPI-C" function longint gqm_recovery_cycle();
import "DPI-C" function string gqm_error();

// S_AXIS_TREADY, AS GQM_TREADY RETURNS IT
// Only the top-level ready monitor reads these, and unit testbenches include
// this file too.
/* verilator lint_off UNUSEDPARAM */
localparam int GQM_READY_WAIT = 0;
localparam int GQM_READY_TAKE = 1;
localparam int GQM_READY_EITHER = 2;
localparam int GQM_READY_LATE = 3;
localparam int GQM_BEAT_NONE = 0;
localparam int GQM_BEAT_NOT_FIRST = 1;
localparam int GQM_BEAT_NOT_CLOSING = 2;
localparam int GQM_BEAT_BUFFER_FREE = 3;
localparam int GQM_BEAT_SAME_WINDOW = 4;
localparam int GQM_BEAT_HELD = 5;
localparam int GQM_BEAT_READING = 6;
localparam int GQM_BEAT_OVERDUE = 7;
localparam int GQM_BEAT_ROOM = 8;
localparam int GQM_BEAT_BOUND = 9;
/* verilator lint_on UNUSEDPARAM */
