class gq_ready_monitor;
  virtual gq_tb_if vif;
  gq_scoreboard    sb;

  // COUNTS
  longint          checked;  // cycles out of reset held against the model
  int              held;  // cycles s_axis_tready was 0 as the model requires
  int              reading_waits;  // cycles it was 0 while the holding window was read
  int              releases;  // reads seen to end when the slice made room
  int              mismatches;

  // WAITS PAST THE LATEST RELEASE
  // Keyed by the reading evaluation. Whether it raised a deadline miss may reach the model
  // only after the wait, so these are judged at the end of the test or at the next reset.
  longint          overdue_cycle[int];
  string           overdue_beat[int];
  longint          overdue_bound[int];
  int              overdue_excused;

  localparam int ERROR_LIMIT = 10;

  function new(virtual gq_tb_if vif, gq_scoreboard sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  // Called by the scoreboard in every cycle before it feeds the model the events of the cycle
  // before, because the model needs the port of this cycle to tell when the beat at the slice
  // output left it in the cycle before.
  function void observe();
    longint now = vif.cycle;
    logic [63:0] data = vif.s_axis_tdata;
    if (!vif.active() || !sb.model_live || now < sb.epoch_cycle) return;
    releases += gqm_beat(now, int'(vif.s_axis_tvalid === 1'b1), int'(data[63:48]), int'(data[47:40]),
                         int'(vif.s_axis_tlast === 1'b1), int'(vif.s_axis_tready === 1'b1));
  endfunction

  // Called after the model has taken the events of the cycles before.
  function void sample();
    longint now = vif.cycle;
    logic ready = vif.s_axis_tready;
    bit valid = vif.s_axis_tvalid === 1'b1;
    bit last = vif.s_axis_tlast === 1'b1;
    logic [63:0] data = vif.s_axis_tdata;
    int seq = int'(data[63:48]);
    longint detail[5];
    int expected;

    if (!vif.active() || !sb.model_live || now < sb.epoch_cycle) begin
      judge_overdue();
      return;
    end
    checked++;
    expected = gqm_tready(now, int'(valid), seq, detail);
    if (ready !== 1'b0 && ready !== 1'b1) begin
      mismatch(expected, ready, valid, last, data, detail);
    end else begin
      case (expected)
        GQM_READY_WAIT:
        if (ready) mismatch(expected, ready, valid, last, data, detail);
        else held++;
        GQM_READY_TAKE: if (!ready) mismatch(expected, ready, valid, last, data, detail);
        GQM_READY_EITHER: if (!ready) reading_waits++;
        GQM_READY_LATE:
        if (!ready && !overdue_cycle.exists(int'(detail[2]))) begin
          overdue_cycle[int'(detail[2])] = now;
          overdue_beat[int'(detail[2])]  = describe(valid, last, data);
          overdue_bound[int'(detail[2])] = detail[4];
        end
        default: mismatch(expected, ready, valid, last, data, detail);
      endcase
    end
  endfunction

  function string describe(bit valid, bit last, logic [63:0] data);
    if (!valid) return "no beat";
    return $sformatf(
        "beat seq 0x%04h (window %0d, sample %0d) cavity %0d TLAST %0d",
        data[63:48],
        data[63:51],
        data[50:48],
        data[47:40],
        last
    );
  endfunction

  // The reason names the beat at the slice output in the cycle before.
  function string reason(longint detail[5]);
    case (int'(detail[0]))
      GQM_BEAT_NONE, GQM_BEAT_ROOM: return "the slice holds at most one beat";
      GQM_BEAT_BOUND: return "the slice output waited in the bound cycle of the stall";
      GQM_BEAT_NOT_FIRST: return "the slice output is taken as beat 1 or dropped, which never waits";
      GQM_BEAT_NOT_CLOSING: return "the slice output is a beat 0 with seq[2:0] other than 7";
      GQM_BEAT_BUFFER_FREE: return "no window holds the buffer of the slice output's parity";
      GQM_BEAT_SAME_WINDOW: return "the slice output's own window holds the buffer of its parity";
      GQM_BEAT_HELD: begin
        if (detail[3] < 0)
          return $sformatf(
              "window %0d holds the buffer of the slice output's parity and has not triggered",
              detail[1]
          );
        return $sformatf(
            "window %0d holds the buffer of the slice output's parity up to its trigger in cycle %0d",
            detail[1],
            detail[3]
        );
      end
      GQM_BEAT_READING:
      return $sformatf(
          "window %0d holds the buffer of the slice output's parity and is being read", detail[1]
      );
      GQM_BEAT_OVERDUE:
      return $sformatf("window %0d must have been read by cycle %0d", detail[1], detail[4]);
      default: return $sformatf("model detail %p", detail);
    endcase
  endfunction

  function void mismatch(int expected, logic ready, bit valid, bit last, logic [63:0] data,
                         longint detail[5]);
    string beat = describe(valid, last, data);
    string why = reason(detail);
    mismatches++;
    if (mismatches <= ERROR_LIMIT)
      gq_log::error($sformatf(
                    "s_axis_tready %b in cycle %0d, expected %0d: %s, %s",
                    ready,
                    vif.cycle,
                    expected,
                    beat,
                    why
                    ));
  endfunction

  function void judge_overdue();
    foreach (overdue_cycle[index]) begin
      if (gqm_eval_missed(index) > 0) begin
        overdue_excused++;
        gq_log::info($sformatf(
                     "%s waited in cycle %0d past cycle %0d, the latest read of evaluation %0d without a miss, and that evaluation may have raised one"
                         ,
                     overdue_beat[index],
                     overdue_cycle[index],
                     overdue_bound[index],
                     index
                     ));
      end else begin
        mismatches++;
        gq_log::error($sformatf(
                      "s_axis_tready 0 in cycle %0d, expected 1: %s waited past cycle %0d, by which evaluation %0d, which raised no deadline miss, must have read its window"
                          ,
                      overdue_cycle[index],
                      overdue_beat[index],
                      overdue_bound[index],
                      index
                      ));
      end
    end
    overdue_cycle.delete();
    overdue_beat.delete();
    overdue_bound.delete();
  endfunction

  function void report();
    judge_overdue();
    if (mismatches > ERROR_LIMIT)
      gq_log::error($sformatf("%0d s_axis_tready mismatches in all", mismatches));
    gq_log::info($sformatf(
                 "READY %0d cycles checked, %0d low by the rule, %0d low while a read was free to end, %0d reads seen to end, %0d late waits excused by a miss, %0d mismatches"
                     ,
                 checked,
                 held,
                 reading_waits,
                 releases,
                 overdue_excused,
                 mismatches
                 ));
  endfunction
endclass
