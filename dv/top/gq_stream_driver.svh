class gq_stream_driver;
  virtual gq_tb_if vif;
  gq_scoreboard sb;
  gq_record rec;
  int n_cav;

  // SCHEDULE
  // Sample instant k starts at anchor + floor(k * 166.5) plus the cavity slot and the shift
  // of its window.
  bit spread;  // cavities evenly over the sample period, else back to back
  int gap_percent;  // chance of idle cycles before a beat
  int gap_max;
  longint anchor;
  int next_k;
  int stop_k;
  bit running;
  bit hold;  // another process owns the port
  bit pause;  // no new beat while set
  longint last_sample;  // latest beat 1 accepted, any cavity
  int seq_base;
  int window_shift[int];
  int cavity_order[$];
  int burst_from;  // instants from burst_from to burst_to - 1 go out at full rate
  int burst_to;

  // INJECTIONS, KEYED BY 8 * k + cavity
  bit skip_at[int];
  bit repeat_at[int];
  bit lone_beat0_at[int];  // a beat 0 with TLAST set before the sample
  bit open_beat1_at[int];  // the sample's beat 1 without TLAST, then a closing beat
  bit bad_index_at[int];  // a packet with a cavity index beyond the build
  int stall_at[int];  // idle cycles before instant k, keyed by k
  int jump_at[int];  // sequence numbers skipped before instant k, keyed by k
  int delay_at[int];  // extra cycles before one sample
  int seq_at[int];  // sequence number of every beat 0 of one sample, its misframed beats too
  bit stop_after_beat0_at[int];  // pause set once the sample's beat 0 is transferred
  int lag[8];  // samples a cavity's source runs behind the others
  longint accepted_at[int];  // beat 1 acceptance of watched samples
  longint presented_at[int];  // first beat 0 of watched samples, presented
  longint taken_at[int];  // and accepted
  int dead_from[8];
  int dead_to[8];

  // STATISTICS
  int samples_sent;
  int frame_faults;
  longint frame_fault_at;  // latest lone beat 0 accepted
  longint last_accept[8];
  int last_seq[8];
  bit valid_high;
  int ready_waits;  // cycles a beat waited for s_axis_tready
  int ready_waits_other;  // of those, cycles on a beat other than a closing beat 0
  int key_now;  // 8 * k + cavity of the beats being sent
  longint stopped_at;  // transfer of the beat 0 that set pause

  function new(virtual gq_tb_if vif, gq_scoreboard sb, int n_cav);
    this.vif = vif;
    this.sb = sb;
    this.n_cav = n_cav;
    for (int c = 0; c < n_cav; c++) begin
      cavity_order.push_back(c);
      dead_from[c] = -1;
      dead_to[c]   = -1;
    end
    burst_from = -1;
    burst_to   = -1;
  endfunction

  function void set_record(gq_record rec);
    this.rec = rec;
  endfunction

  function int slot(int c);
    return spread ? (c * 333) / (2 * n_cav) : 0;
  endfunction

  function longint target(int k, int c);
    int window = (seq_base + k) >>> 3;
    longint when = anchor + (longint'(k) * 333) / 2 + slot(c);
    if (window_shift.exists(window)) when += window_shift[window];
    return when;
  endfunction

  function int sequence_of(int k);
    return (seq_base + k) & 'hFFFF;
  endfunction

  // Instant next_k starts at the given cycle.
  function void start(longint at_cycle, int until_k = 1 << 30);
    anchor  = at_cycle - (longint'(next_k) * 333) / 2;
    stop_k  = until_k;
    running = 1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  function int window_of(int k);
    return (seq_base + k) >>> 3;
  endfunction

  // BEATS
  task drop_valid();
    if (!valid_high) return;
    @(posedge vif.clk);
    vif.s_axis_tvalid <= 0;
    valid_high = 0;
  endtask

  // First marks a beat that the block takes as beat 0.
  task send_beat(logic [63:0] data, bit last, output longint accepted, output bit aborted,
                 input bit first);
    longint presented = -1;
    aborted = 0;
    while (pause && vif.active()) begin
      drop_valid();
      @(negedge vif.clk);
    end
    if (gap_percent > 0 && $urandom_range(99, 0) < gap_percent) begin
      drop_valid();
      repeat ($urandom_range(gap_max, 1)) @(posedge vif.clk);
    end
    @(posedge vif.clk);
    vif.s_axis_tvalid <= 1;
    vif.s_axis_tdata  <= data;
    vif.s_axis_tlast  <= last;
    valid_high = 1;
    forever begin
      @(negedge vif.clk);
      if (!vif.active()) begin
        aborted = 1;
        @(posedge vif.clk);
        vif.s_axis_tvalid <= 0;
        valid_high = 0;
        return;
      end
      if (presented < 0) presented = vif.cycle;
      if (vif.s_axis_tready === 1'b1) break;
      ready_waits++;
      if (!first || data[50:48] != 3'd7) ready_waits_other++;
      @(posedge vif.clk);
    end
    accepted = vif.cycle;
    if (first && presented_at.exists(key_now) && presented_at[key_now] < 0) begin
      presented_at[key_now] = presented;
      taken_at[key_now] = accepted;
    end
  endtask

  function logic [63:0] beat0(int seq, int index, int k, int c);
    int s = k % rec.samples;
    int rc = c % rec.cavities;
    return {
      16'(seq), 8'(index), 8'($urandom()), 16'(rec.value(s, rc, 0)), 16'(rec.value(s, rc, 1))
    };
  endfunction

  function logic [63:0] beat1(int k, int c);
    int s = k % rec.samples;
    int rc = c % rec.cavities;
    return {
      16'(rec.value(s, rc, 2)),
      16'(rec.value(s, rc, 3)),
      16'(rec.value(s, rc, 4)),
      16'(rec.value(s, rc, 5))
    };
  endfunction

  function int sequence_for(int k, int c);
    if (seq_at.exists(8 * k + c)) return seq_at[8*k+c] & 'hFFFF;
    return sequence_of(k - lag[c]);
  endfunction

  // A correctly framed packet, reported to the model when its beat 1 is accepted.
  task send_sample(int k, int c, int index, output bit aborted);
    longint accepted;
    int seq = sequence_for(k, c);
    int iq[6];
    int s = k % rec.samples;
    send_beat(beat0(seq, index, k, c), 0, accepted, aborted, 1);
    if (aborted) return;
    if (stop_after_beat0_at.exists(8 * k + c)) begin
      stop_after_beat0_at.delete(8 * k + c);
      stopped_at = accepted;
      pause = 1;
    end
    send_beat(beat1(k, c), 1, accepted, aborted, 0);
    if (aborted) return;
    for (int j = 0; j < 6; j++) iq[j] = 32'(signed'(16'(rec.value(s, c % rec.cavities, j))));
    sb.post_sample(accepted, index, seq, iq);
    samples_sent++;
    last_sample = accepted;
    if (accepted_at.exists(8 * k + c)) accepted_at[8*k+c] = accepted;
    if (index < n_cav) begin
      last_accept[index] = accepted;
      last_seq[index] = seq;
    end
  endtask

  task send_cavity(int k, int c, output bit aborted);
    int key = 8 * k + c;
    longint accepted;
    aborted = 0;
    key_now = key;
    if (lone_beat0_at.exists(key)) begin
      send_beat(beat0(sequence_for(k, c), c, k, c), 1, accepted, aborted, 1);
      if (aborted) return;
      sb.post_frame_fault(accepted);
      frame_faults++;
      frame_fault_at = accepted;
    end
    if (bad_index_at.exists(key)) begin
      send_sample(k, c, 8 + $urandom_range(247, 0), aborted);
      if (aborted) return;
    end
    if (open_beat1_at.exists(key)) begin
      send_beat(beat0(sequence_for(k, c), c, k, c), 0, accepted, aborted, 1);
      if (aborted) return;
      send_beat(beat1(k, c), 0, accepted, aborted, 0);
      if (aborted) return;
      sb.post_frame_fault(accepted);
      frame_faults++;
      send_beat({$urandom(), $urandom()}, 1, accepted, aborted, 0);
      if (aborted) return;
    end
    send_sample(k, c, c, aborted);
    if (aborted || !repeat_at.exists(key)) return;
    send_sample(k, c, c, aborted);
  endtask

  // MAIN LOOP
  task run();
    forever begin
      bit aborted = 0;
      int k;
      if (!running || hold || next_k >= stop_k || rec == null || !vif.active()) begin
        drop_valid();
        @(negedge vif.clk);
        continue;
      end
      k = next_k;
      if (k == burst_to) anchor = vif.cycle + 20 - (longint'(k) * 333) / 2;
      if (jump_at.exists(k)) begin
        seq_base += jump_at[k];
        jump_at.delete(k);
      end
      if (stall_at.exists(k)) begin
        drop_valid();
        repeat (stall_at[k]) @(negedge vif.clk);
      end
      foreach (cavity_order[n]) begin
        int c = cavity_order[n];
        bit in_burst = k >= burst_from && k < burst_to;
        longint when = in_burst ? vif.cycle : target(k, c);
        if (delay_at.exists(8 * k + c)) when += delay_at[8*k+c];
        if (skip_at.exists(8 * k + c)) continue;
        if (k >= dead_from[c] && k < dead_to[c]) continue;
        if (vif.cycle + 1 < when) begin
          drop_valid();
          while (vif.cycle + 1 < when && vif.active()) @(negedge vif.clk);
        end
        if (!vif.active()) begin
          aborted = 1;
          break;
        end
        // Samples that a reset made late by a whole period are left out.
        if (!in_burst && vif.cycle > when + 166) continue;
        send_cavity(k, c, aborted);
        if (aborted) break;
      end
      next_k = k + 1;
      if (aborted) drop_valid();
    end
  endtask

  // A single packet outside the schedule, for the first cycle after reset.
  task send_packet_now(int k, int c, output longint beat0_cycle);
    longint accepted;
    bit aborted;
    int seq = sequence_of(k);
    int iq[6];
    send_beat(beat0(seq, c, k, c), 0, beat0_cycle, aborted, 1);
    if (aborted) return;
    send_beat(beat1(k, c), 1, accepted, aborted, 0);
    drop_valid();
    if (aborted) return;
    for (int j = 0; j < 6; j++)
      iq[j] = 32'(signed'(16'(rec.value(k % rec.samples, c % rec.cavities, j))));
    sb.post_sample(accepted, c, seq, iq);
  endtask
endclass
