// Fixed latencies of the network engine units.

localparam GQ_LD_LATENCY = 3;  // ld_start to first row
localparam GQ_MC_LATENCY = 4;  // mac_last to mc_vld
localparam GQ_RQ_LATENCY = 5;  // acc_vld to first group
localparam GQ_HD_LATENCY = 7;  // rq_last to hd_vld

// HISTORY RINGS AND SCHEDULE
localparam GQ_HS_MAC_DELAY = 3;  // window start to first MAC cycle
localparam GQ_HS_PORT_WORDS = 1024;  // largest ring behind one port
localparam GQ_PRELOAD_WAIT = 2;  // no load in a boundary cycle or the next
localparam GQ_TRIGGER_AGE = GQ_TRIG_DELAY + 1;  // age of a trigger in its first queue cycle
