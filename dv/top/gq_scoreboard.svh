typedef class gq_apb_master;
typedef class gq_permit_monitor;
typedef class gq_ready_monitor;

class gq_scoreboard;
  virtual gq_tb_if vif;
  gq_apb_master apb;
  gq_permit_monitor monitor;
  gq_ready_monitor ready;
  int n_cav;
  int n_ch;
  int n_layers;
  int rf;

  // MODEL EPOCH
  bit model_live;
  longint epoch_cycle;
  int resets;
  gq_event pending[$];
  int arrivals;
  string model_error_seen;
  int model_lag;  // cycles the model is held behind the block
  longint flushed_upto = -1;

  // SHADOWS OF WRITTEN REGISTERS
  int cav_en;
  int deadline;
  int irq_enable;
  bit swap_pending;
  int swap_target;
  longint irq_taken = -1;  // rise of irq that a test gave to the model as another event
  int swaps_seen;
  bit last_swap_armed;
  longint last_swap_cycle;

  // EVALUATIONS
  int evals_seen;
  longint last_ref_cycle;
  int evals_checked;
  int score_compares;
  int score_errors;
  int check_index[$];
  longint check_due[$];
  bit score_checks;
  int score_skip;  // cavities whose scores are unknown after a double-bit error
  bit read_free[int];  // registers a test checks itself
  longint tick_cycles[$];
  longint tick_times[$];

  // TRIPS AND EXPECTED PERMITS
  int trips_seen;
  int trips_pushed;  // records whose push or loss has been logged
  int fifo_trips[$];  // model trips held in the trip FIFO, oldest first
  int trips_by_cause[3];
  bit every_decision_late;  // DEADLINE below the schedule, one miss an evaluation
  int misses_posted;
  int samples_seen;
  int frames_seen;
  bit exp_up[8];
  longint exp_cycle[8];
  int exp_bound[8];
  int exp_cause[8];
  longint record_cycle[8];
  longint up_seen[8];  // latest cycle the model had the permit up
  longint down_seen[8];  // latest cycle the model had an enabled latch set
  int record_cause[8];

  // STALE FAULT CYCLES
  bit watch_stale;  // log every cycle in which the model's FAULT_STALE rises
  int stale_count;
  bit stale_primed;
  longint stale_cycles[$];

  // STREAM STALLS
  int stall_cycles;  // cycles with a beat waiting on s_axis_tready
  int stall_run;
  int longest_stall;

  // ARMED FLAG OF THE BLOCK
  longint armed_from;  // first cycle compared, -1 while the check is off
  longint block_cycle[$];
  bit block_armed[$];
  int armed_compares;
  int armed_mismatches;
  int armed_missed;
  int uncorr_reads;

  // SETTLING OF EVENT-DRIVEN REGISTERS
  int watched[$];
  int snapshot[int];
  longint settle_until[int];
  longint last_snapshot;
  int reads_checked;
  int reads_unsettled;
  bit strict_read[longint];  // reads completing in these cycles get no settle time
  int writes_checked;

  localparam int SAMPLE_SETTLE = 128;
  localparam int SCHEDULE_ERROR = 3;  // after the three memory classes
  localparam int NET_TARGET = 800;
  localparam int BACKSTOP_TARGET = 48;
  localparam int HIT_DELAY = 25;  // trip cycle of a backstop hit after its sample's acceptance
  localparam int CONFIG_BOUND = 16;  // pins after a clear, an enable change or a policy trip

  function new(virtual gq_tb_if vif, int n_cav, int n_ch, int n_layers);
    this.vif = vif;
    this.n_cav = n_cav;
    this.n_ch = n_ch;
    this.n_layers = n_layers;
    rf = (1 << (n_layers + 1)) - 1;
    score_checks = 1;
    armed_from = -1;
  endfunction

  // RESET
  function void reset_model(longint first_cycle);
    pending.delete();
    gqm_reset(n_cav, n_ch, n_layers, first_cycle);
    model_live  = 1;
    epoch_cycle = first_cycle;
    resets++;
    cav_en = 0;
    deadline = 784;
    irq_enable = 0;
    swap_pending = 0;
    evals_seen = 0;
    last_ref_cycle = first_cycle;
    trips_seen = 0;
    trips_pushed = 0;
    fifo_trips.delete();
    check_index.delete();
    check_due.delete();
    tick_cycles.delete();
    tick_times.delete();
    for (int c = 0; c < 8; c++) begin
      exp_up[c] = 0;
      exp_cycle[c] = first_cycle;
      exp_bound[c] = CONFIG_BOUND;
      exp_cause[c] = 0;
      record_cycle[c] = -1;
      up_seen[c] = -1;
      down_seen[c] = -1;
      record_cause[c] = 0;
    end
    build_watch_list();
    snapshot.delete();
    settle_until.delete();
    foreach (watched[k]) begin
      int value, mask;
      void'(gqm_apb_read(watched[k], first_cycle, value, mask));
      snapshot[watched[k]] = value;
    end
    last_snapshot = first_cycle;
  endfunction

  // Stop feeding the model while the block is in reset.
  function void enter_reset();
    model_live = 0;
    stall_run  = 0;
    pending.delete();
    check_index.delete();
    check_due.delete();
    resets++;
  endfunction

  function void build_watch_list();
    watched = {
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::DISARM_CAUSE,
      gq_regs::TRIP_STATUS,
      gq_regs::TRIP_FIFO_STAT,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW,
      gq_regs::MODULE_FAULT,
      gq_regs::TRIP_COUNT,
      gq_regs::FAULT_GAP,
      gq_regs::FAULT_ORDER,
      gq_regs::FAULT_STALE,
      gq_regs::FAULT_FRAME,
      gq_regs::DROPPED
    };
    for (int n = 0; n < 5; n++) watched.push_back(gq_regs::trip_rec(n));
    for (int c = 0; c < n_cav; c++) begin
      watched.push_back(gq_regs::fault_cav(c));
      watched.push_back(gq_regs::sat_cav(c));
      watched.push_back(gq_regs::fault_cause(c));
    end
  endfunction

  // EVENT INPUT
  function void post(gq_event ev);
    if (!model_live || ev.cycle < epoch_cycle) return;
    ev.order = arrivals++;
    pending.push_back(ev);
  endfunction

  function void post_read(int addr, int data, bit pslverr, longint cycle);
    gq_event ev = new(EV_READ, cycle);
    ev.addr = addr;
    ev.data = data;
    ev.pslverr = pslverr;
    post(ev);
  endfunction

  function void post_write(int addr, int data, bit [3:0] strb, bit pslverr, longint cycle);
    gq_event ev = new(EV_WRITE, cycle);
    ev.addr = addr;
    ev.data = data;
    ev.strb = strb;
    ev.pslverr = pslverr;
    post(ev);
  endfunction

  // The first access cycle of a BANK_CMD write, in which the command is known.
  function void post_bank_access(longint cycle, int command);
    gq_event ev = new(EV_BANK, cycle);
    ev.data = command;
    post(ev);
  endfunction

  function void post_sample(longint cycle, int cav, int seq, int iq[6]);
    gq_event ev = new(EV_SAMPLE, cycle);
    ev.cav = cav;
    ev.seq = seq;
    ev.iq  = iq;
    post(ev);
  endfunction

  function void post_frame_fault(longint cycle);
    gq_event ev = new(EV_FRAME, cycle);
    post(ev);
  endfunction

  // An uncorrectable error the testbench planted and saw flagged, with the cavities whose ring
  // data the word holds.
  function void post_uncorrectable(longint cycle, int memory, int cav_mask);
    gq_event ev = new(EV_ERROR, cycle);
    ev.addr = memory;
    ev.cav  = cav_mask;
    post(ev);
  endfunction

  // A schedule error the testbench caused and saw flagged, with the cavity the schedule named
  // or -1. It takes the place of an uncorrectable error among the events of its cycle.
  function void post_schedule_error(longint cycle, int cav);
    gq_event ev = new(EV_ERROR, cycle);
    ev.addr = SCHEDULE_ERROR;
    ev.cav  = cav;
    post(ev);
  endfunction

  function void post_tick(longint cycle, longint tm_time);
    gq_event ev = new(EV_TICK, cycle);
    ev.tm_time = tm_time;
    post(ev);
  endfunction

  function void post_swap(longint cycle);
    gq_event ev = new(EV_SWAP, cycle);
    post(ev);
  endfunction

  function void post_deadline_miss(longint cycle, int count);
    gq_event ev = new(EV_MISS, cycle);
    ev.data = count;
    post(ev);
    misses_posted += count;
  endfunction

  // FLUSH
  // Runs at every falling edge and takes the events of the cycles before it, so that the
  // events of one cycle are complete whatever the order of the agents. A test that sees an
  // event only some cycles after it sets model_lag, so that the model has not passed that
  // cycle yet. It keeps the stream free of stalls meanwhile, because a stall moves the model
  // to the current cycle.
  task run();
    forever begin
      longint upto;
      @(negedge vif.clk);
      upto = vif.cycle - 1 - model_lag;
      if (upto > flushed_upto) begin
        flush(upto);
        flushed_upto = upto;
      end
      note_stall(vif.cycle);
      if (ready != null) ready.sample();
      if (monitor != null) monitor.sample();
    end
  endtask

  // The port of a cycle goes to the model just after the edge that starts it, ahead of any
  // falling-edge process that asks the model about that cycle.
  task run_port();
    forever begin
      @(posedge vif.clk);
      #1;
      if (ready != null) ready.observe();
    end
  endtask

  function void flush(longint upto);
    gq_event batch[$];
    gq_event keep[$];
    bit new_eval;

    if (!model_live || upto < epoch_cycle) return;
    foreach (pending[k]) begin
      if (pending[k].cycle <= upto) batch.push_back(pending[k]);
      else keep.push_back(pending[k]);
    end
    pending = keep;
    for (int i = 1; i < batch.size(); i++) begin
      gq_event ev = batch[i];
      int j = i - 1;
      while (j >= 0 && ev.precedes(
          batch[j]
      )) begin
        batch[j+1] = batch[j];
        j--;
      end
      batch[j+1] = ev;
    end
    foreach (batch[k]) process(batch[k]);

    gqm_advance(upto);
    compare_armed(upto - 1);
    if (watch_stale) begin
      int value, mask;
      void'(gqm_apb_read(gq_regs::FAULT_STALE, upto, value, mask));
      // The count changes at the edge that ends the cycle after the declaration.
      if (stale_primed && value != stale_count) stale_cycles.push_back(upto - 2);
      stale_count  = value;
      stale_primed = 1;
    end
    new_eval = collect_evaluations();
    collect_trips();
    refresh_fifo();
    update_permits(upto);
    if (batch.size() > 0 || new_eval || upto - last_snapshot >= 32) take_snapshot(upto, new_eval);
    if (model_error_seen == "") begin
      string message = gqm_error();
      if (message != "") begin
        model_error_seen = message;
        gq_log::error($sformatf("model reports a misuse: %s", message));
      end
    end
  endfunction

  // Cycles with a beat waiting at the port, for the statistics only. The model finds the stall
  // cycles of the timers itself at the slice output.
  function void note_stall(longint cycle);
    if (!model_live || cycle < epoch_cycle || !vif.active() || vif.s_axis_tvalid !== 1'b1 ||
        vif.s_axis_tready !== 1'b0) begin
      stall_run = 0;
      return;
    end
    stall_cycles++;
    stall_run++;
    if (stall_run > longest_stall) longest_stall = stall_run;
  endfunction

  // ARMED FLAG
  // From the first planted uncorrectable error to the end of the test, the block's voted armed
  // flag is compared with the model's in every cycle, and every read of an ECC_UNCORR counter
  // is compared exactly. The flag of a cycle is compared at the falling edge two cycles later,
  // because the events that irq shows reach the model only then.
  function void note_block_armed(longint cycle, bit flag);
    if (armed_from < 0) begin
      armed_from = cycle;
      gq_log::info($sformatf("armed flag compared with the block from cycle %0d on", cycle));
    end
    block_cycle.push_back(cycle);
    block_armed.push_back(flag);
  endfunction

  function void compare_armed(longint cycle);
    int expected;
    bit flag;
    if (armed_from < 0 || cycle < armed_from || cycle < epoch_cycle) return;
    while (block_cycle.size() > 0 && block_cycle[0] < cycle) begin
      void'(block_cycle.pop_front());
      void'(block_armed.pop_front());
    end
    if (block_cycle.size() > 0 && block_cycle[0] == cycle) begin
      void'(block_cycle.pop_front());
      flag = block_armed.pop_front();
      expected = gqm_armed_at(cycle);
    end else expected = -1;
    if (expected < 0) begin
      armed_missed++;
      if (armed_missed <= 5)
        gq_log::error($sformatf("armed flag of cycle %0d not compared with the block", cycle));
      return;
    end
    armed_compares++;
    if (expected != int'(flag)) begin
      armed_mismatches++;
      if (armed_mismatches <= 10)
        gq_log::error(
            $sformatf(
            "cycle %0d: the block's armed flag is %0d, the model's %0d", cycle, flag, expected));
    end
  endfunction

  function bit uncorr_register(int addr);
    return addr == gq_regs::offset("ECC_UNCORR_WBANK") ||
        addr == gq_regs::offset("ECC_UNCORR_HIST") || addr == gq_regs::offset("ECC_UNCORR_PM");
  endfunction

  function void process(gq_event ev);
    case (ev.kind)
      EV_READ:  check_read(ev);
      EV_WRITE: apply_write(ev);
      EV_BANK:  gqm_bank_access(ev.cycle, ev.data);
      // Samples go to the model by the cycle of their beat 1 at the port, and the model passes
      // them through its own input slice. It sees framing faults from the beats at the port.
      EV_SAMPLE: begin
        gqm_port_sample(ev.cycle, ev.cav, ev.seq, ev.iq[0], ev.iq[1], ev.iq[2], ev.iq[3], ev.iq[4],
                        ev.iq[5]);
        samples_seen++;
      end
      EV_FRAME: frames_seen++;
      EV_ERROR: begin
        if (ev.addr == SCHEDULE_ERROR) gqm_schedule_error(ev.cycle, ev.cav);
        else gqm_uncorrectable(ev.cycle, ev.addr, ev.cav);
      end
      EV_MISS:  repeat (ev.data) gqm_deadline_miss(ev.cycle);
      EV_TICK: begin
        gqm_tick(ev.cycle, ev.tm_time);
        tick_cycles.push_back(ev.cycle);
        tick_times.push_back(ev.tm_time);
      end
      EV_SWAP: begin
        if (!swap_pending) begin
          gq_log::error("irq rose for a swap, but no swap was requested");
        end else begin
          last_swap_armed = gqm_swap_effect(ev.cycle) != 0;
          last_swap_cycle = ev.cycle;
          swap_pending = 0;
          swaps_seen++;
          gq_log::info($sformatf(
                       "swap to bank %0d took effect at cycle %0d, model armed %0d",
                       swap_target,
                       ev.cycle,
                       last_swap_armed
                       ));
        end
      end
      default:  ;
    endcase
  endfunction

  function void check_read(gq_event ev);
    int expected, mask, error;
    int addr = ev.addr & 'hFFC;

    error = gqm_apb_read(ev.addr, ev.cycle, expected, mask);
    refresh_fifo();
    if (armed_from >= 0 && uncorr_register(addr)) uncorr_reads++;
    else if (read_free.exists(addr)) mask = 0;
    reads_checked++;
    if (ev.pslverr != (error != 0)) begin
      gq_log::error($sformatf("read of 0x%03x: pslverr %0d, expected %0d", addr, ev.pslverr, error
                    ));
    end else if (((ev.data ^ expected) & mask) != 0) begin
      if (record_freedom(addr, ev.data, expected)) begin
        gq_log::debug($sformatf("read of 0x%03x within the block's timing freedom", addr));
      end else if (settle_until.exists(
              addr
          ) && ev.cycle <= settle_until[addr] && !strict_read.exists(
              ev.cycle
          )) begin
        reads_unsettled++;
        gq_log::note($sformatf(
                     "read of 0x%03x while it settles: 0x%08x, model 0x%08x mask 0x%08x",
                     addr,
                     ev.data,
                     expected,
                     mask
                     ));
      end else begin
        gq_log::error($sformatf(
                      "read of 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x",
                      addr,
                      ev.data,
                      expected,
                      mask
                      ));
      end
    end
  endfunction

  function void apply_write(gq_event ev);
    int addr = ev.addr & 'hFFC;
    int error;

    writes_checked++;
    if (ev.strb != 4'hF) begin
      if (!ev.pslverr)
        gq_log::error($sformatf(
                      "write to 0x%03x with pstrb 0x%h completed without pslverr", addr, ev.strb));
      return;
    end
    error = gqm_apb_write(ev.addr, ev.data, ev.cycle);
    refresh_fifo();
    gq_log::debug($sformatf("write 0x%08x to 0x%03x in cycle %0d", ev.data, addr, ev.cycle));
    if (ev.pslverr != (error != 0))
      gq_log::error(
          $sformatf(
          "write of 0x%08x to 0x%03x: pslverr %0d, expected %0d", ev.data, addr, ev.pslverr, error
          ));
    if (error != 0) return;
    if (addr == gq_regs::CAV_EN) cav_en = ev.data & ((1 << n_cav) - 1);
    else if (addr == gq_regs::DEADLINE) deadline = ev.data & 'hFFFF;
    else if (addr == gq_regs::IRQ_ENABLE) irq_enable = ev.data & 'h7FF;
    else if (addr == gq_regs::SWAP) begin
      swap_pending = 1;
      swap_target  = ev.data & 1;
    end
  endfunction

  // MODEL RESULTS
  function bit collect_evaluations();
    int count = gqm_eval_count();
    bit found = 0;
    while (evals_seen < count) begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      void'(gqm_eval_get(evals_seen, ref_cycle, valid, features, scores, flags));
      last_ref_cycle = ref_cycle;
      check_index.push_back(evals_seen);
      check_due.push_back(ref_cycle + deadline + 16);
      if (every_decision_late) post_deadline_miss(ref_cycle + deadline + 1, 1);
      gq_log::debug(
          $sformatf(
          "evaluation %0d at %0d valid 0x%02x flags 0x%x", evals_seen, ref_cycle, valid, flags));
      evals_seen++;
      found = 1;
    end
    return found;
  endfunction

  // A record is known from its trip cycle on, and enters the FIFO or is lost a cycle later.
  function void collect_trips();
    int count = gqm_trip_count();
    while (trips_seen < count) begin
      int rec[5];
      longint cycle;
      void'(gqm_trip_get(trips_seen, rec, cycle));
      record_cycle[rec[0]&7] = cycle;
      record_cause[rec[0]&7] = (rec[0] >> 4) & 7;
      for (int b = 0; b < 3; b++) if (rec[0][4+b]) trips_by_cause[b]++;
      gq_log::info($sformatf(
                   "model trip %0d: cavity %0d cause %0b at cycle %0d",
                   trips_seen,
                   rec[0] & 7,
                   (rec[0] >> 4) & 7,
                   cycle
                   ));
      trips_seen++;
    end
    while (trips_pushed < trips_seen) begin
      int rec[5];
      longint cycle;
      int state = gqm_trip_get(trips_pushed, rec, cycle);
      if (state == 2) break;
      if (state == 1) gq_log::info($sformatf("model trip %0d lost to a full FIFO", trips_pushed));
      trips_pushed++;
    end
  endfunction

  function void refresh_fifo();
    fifo_trips.delete();
    for (int slot = 0; slot < 16; slot++) begin
      int index = gqm_trip_fifo(slot);
      if (index < 0) break;
      fifo_trips.push_back(index);
    end
  endfunction

  function int bound_of(int cause);
    if (cause[1]) return BACKSTOP_TARGET;
    if (cause[0]) return NET_TARGET;
    return CONFIG_BOUND;
  endfunction

  function void update_permits(longint upto);
    int status = gqm_trip_status();
    for (int c = 0; c < n_cav; c++) begin
      bit up = cav_en[c] && !status[c];
      if (up) up_seen[c] = upto;
      if (cav_en[c] && status[c]) down_seen[c] = upto;
      if (up == exp_up[c]) continue;
      exp_up[c] = up;
      if (!up && cav_en[c] && record_cycle[c] >= exp_cycle[c]) begin
        exp_cycle[c] = record_cycle[c] - (record_cause[c][1] ? HIT_DELAY : 0);
        exp_cause[c] = record_cause[c];
      end else begin
        exp_cycle[c] = upto;
        exp_cause[c] = 0;
      end
      exp_bound[c] = bound_of(exp_cause[c]);
    end
  endfunction

  function void take_snapshot(longint upto, bit new_eval);
    foreach (watched[k]) begin
      int value, mask;
      void'(gqm_apb_read(watched[k], upto, value, mask));
      if (value != snapshot[watched[k]]) begin
        snapshot[watched[k]] = value;
        settle_until[watched[k]] = upto + (new_eval ? deadline + 16 : SAMPLE_SETTLE);
      end
    end
    last_snapshot = upto;
  endfunction

  // The latest cycle at which any watched register changed in the model may still differ
  // from the block.
  function longint settled_after();
    longint latest = 0;
    foreach (settle_until[addr]) if (settle_until[addr] > latest) latest = settle_until[addr];
    return latest;
  endfunction

  // SCORES
  // SCORE[c] and EVAL_COUNT are read once the deadline of each evaluation has passed.
  task run_score_checks();
    forever begin
      @(negedge vif.clk);
      if (!score_checks || check_index.size() == 0 || vif.cycle < check_due[0]) continue;
      check_scores();
    end
  endtask

  task check_scores();
    int index = check_index.pop_front();
    longint due = check_due.pop_front();
    int epoch = resets;
    longint ref_cycle, next_ref;
    longint features[8];
    int scores[8];
    int decided[8];
    int valid, flags, value;
    longint done;
    bit error;
    bit bad = 0;

    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
    void'(gqm_eval_decided(index, decided));
    if (next_reference(index, next_ref) && next_ref <= vif.cycle + 8) begin
      score_errors++;
      gq_log::error($sformatf(
                    "scores of evaluation %0d could not be read before the next trigger", index));
      return;
    end
    apb.read(gq_regs::EVAL_COUNT, value, error, done);
    for (int c = 0; c < n_cav; c++) begin
      apb.read(gq_regs::score(c), value, error, done);
      if (resets != epoch) return;
      if (score_skip[c]) continue;
      score_compares++;
      if (value[31:8] != 0 || value[7:0] != decided[c][7:0]) begin
        bad = 1;
        score_errors++;
        gq_log::error($sformatf(
                      "evaluation %0d cavity %0d: SCORE 0x%02x, model %0d (valid 0x%02x, features %016x)"
                          ,
                      index,
                      c,
                      value,
                      decided[c],
                      valid,
                      features[c]
                      ));
      end
    end
    if (next_reference(index, next_ref) && next_ref <= done) begin
      score_errors++;
      gq_log::error($sformatf("scores of evaluation %0d were read after the next trigger", index));
      return;
    end
    evals_checked++;
    if (!bad)
      gq_log::debug(
          $sformatf(
          "evaluation %0d scores match (ref %0d, due %0d): %p", index, ref_cycle, due, scores));
  endtask

  function bit next_reference(int index, output longint next_ref);
    longint features[8];
    int scores[8];
    int valid, flags;
    next_ref = 0;
    if (gqm_eval_count() <= index + 1) return 0;
    void'(gqm_eval_get(index + 1, next_ref, valid, features, scores, flags));
    return 1;
  endfunction

  // The oldest trip record may differ from the model where the block's timing is free.
  function bit record_freedom(int addr, int seen, int expected);
    if (fifo_trips.size() == 0) return 0;
    if (addr == gq_regs::trip_rec(0))
      return ((seen ^ expected) & ~32'h00FF_0000) == 0 && record_score_allowed(
          fifo_trips[0], seen >> 16
      );
    if (record_tick_time(fifo_trips[0]) < 0) return 0;
    if (addr == gq_regs::trip_rec(2)) return seen == int'(record_tick_time(fifo_trips[0]));
    if (addr == gq_regs::trip_rec(3)) return seen == int'(record_tick_time(fifo_trips[0]) >> 32);
    return 0;
  endfunction

  // The model takes a network decision at the trigger reference cycle, and the edge of some
  // disarm events is not placed, so the block may set such a latch later. A backstop hit is
  // exact.
  function int record_bound(int cause);
    if (cause[0]) return NET_TARGET;
    if (cause[2]) return CONFIG_BOUND;
    return 0;
  endfunction

  // The model forgets ticks after 64 of them, so the testbench keeps its own list. A tick
  // between a trip's event and the latest cycle the block may set the latch gives the
  // timestamp that the record may carry instead, or -1 when there is none.
  function longint record_tick_time(int trip);
    int rec[5];
    longint cycle;
    longint last;
    void'(gqm_trip_get(trip, rec, cycle));
    last = cycle + record_bound((rec[0] >> 4) & 7);
    foreach (tick_cycles[k]) begin
      if (tick_cycles[k] > cycle && tick_cycles[k] <= last) return tick_times[k];
    end
    return -1;
  endfunction

  // The model takes every decision at the trigger reference cycle, while the block takes it up
  // to DEADLINE cycles later, or later still for an evaluation that raised a miss. Up to three
  // evaluations can be undecided at a trip, one running and two waiting, so the record may carry
  // the cavity's score from any evaluation back to the latest one that had surely decided.
  function bit record_score_allowed(int trip, int score);
    int rec[5];
    int decided[8];
    longint cycle, ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    int index;
    void'(gqm_trip_get(trip, rec, cycle));
    for (index = evals_seen - 1; index >= 0; index--) begin
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      if (ref_cycle <= cycle) break;
    end
    for (int e = index; e >= 0; e--) begin
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      if (e <= index - 3 || (cycle > ref_cycle + deadline && gqm_eval_missed(e) == 0)) return 0;
      if (e == 0) return (score & 'hFF) == 0;
      void'(gqm_eval_decided(e - 1, decided));
      if ((score & 'hFF) == (decided[rec[0]&7] & 'hFF)) return 1;
    end
    return 0;
  endfunction


  function void report();
    if (ready != null) ready.report();
    gq_log::info($sformatf(
                 "SCORES %0d evaluations checked, %0d scores compared, %0d mismatches, %0d evaluations in the model"
                     ,
                 evals_checked,
                 score_compares,
                 score_errors,
                 evals_seen
                 ));
    gq_log::info($sformatf(
                 "MODEL %0d samples, %0d framing faults made, %0d trips (net %0d, backstop %0d, policy %0d), %0d swaps"
                     ,
                 samples_seen,
                 frames_seen,
                 trips_seen,
                 trips_by_cause[0],
                 trips_by_cause[1],
                 trips_by_cause[2],
                 swaps_seen
                 ));
    gq_log::info($sformatf(
                 "STALLS %0d cycles with a beat waiting on s_axis_tready, the longest %0d cycles",
                 stall_cycles,
                 longest_stall
                 ));
    gq_log::info($sformatf(
                 "REGISTERS %0d reads checked, %0d read while settling, %0d writes",
                 reads_checked,
                 reads_unsettled,
                 writes_checked
                 ));
    if (armed_from >= 0)
      gq_log::info($sformatf(
                   "ARMED %0d cycles from cycle %0d compared with the block, %0d mismatches, %0d not compared, %0d ECC_UNCORR reads compared"
                       ,
                   armed_compares,
                   armed_from,
                   armed_mismatches,
                   armed_missed,
                   uncorr_reads
                   ));
  endfunction
endclass
