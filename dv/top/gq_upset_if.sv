// The classes and the upset agent drive these signals from both sides, where lint cannot
// follow them.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface gq_upset_if;
  // REQUEST
  int             op;  // 0 flip, 1 peek
  int             kind;
  int             unit;
  int             index;
  int             address;
  int             bit0;
  int             bit1;  // second bit of a double error, or -1
  int             copies;  // copies 0 to 2 of a voted register, one bit each
  int             requests;
  int             hits;
  logic   [511:0] word;  // the word or register copies after the request

  // SHAPES
  int             bank_depth;
  int             bank_width;
  int             pm_depth;
  int             pm_width;
  int             hist_width                                                         [  8];
  int             hist_first;  // first layer held in a RAM
  int             hist_ports                                                         [  8];
  int             hist_depth                                                         [  8] [2];
  int             hist_base                                                          [  8] [2];
  int             tmr_count;
  int             tmr_width                                                          [320];
  int             tmr_walk;  // first of the walk and bank-change units
  int             tmr_sequencer;  // first of the sequencer's units
  int             tmr_ingest;  // first of the ingest's units, the last ones
  int             tmr_deadline;  // unit of the sequencer's deadline timers
  int             tmr_release;  // unit of the window-buffer release
  bit             decide_hooks;  // decision copies can be upset
  int             withheld_count;  // decision strobes suppressed so far
  longint         withheld_cycle;  // cycle of the latest one
  int             decisions                                                          [  8];
  bit             tag_hooks;  // pipeline tag and valid flops can be upset
  int             tag_flips;  // flips done
  longint         tag_cycle;  // cycle of the latest one
  int             ring0_bits;  // layer-0 ring bits held in flops, 0 when it is a RAM
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
