module gq_seq_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6,
    parameter int CW       = (N_CAV > 1) ? $clog2(N_CAV) : 1,
    parameter int TW       = 4 + CW
) (
    input logic          clk,
    input logic          rst_n,
    input logic          trig,
    input logic [  15:0] cfg_deadline,
    input logic          max_lat_clr,
    input logic          sq_win,
    input logic [   3:0] sq_win_layer,
    input logic [CW-1:0] sq_win_cav,
    input logic          ws_ld_busy,
    input logic          sq_ld_start,
    input logic          sq_wt_flip,
    input logic          row_vld,
    input logic [   3:0] row_layer,
    input logic [   6:0] row_idx,
    input logic          mac_vld,
    input logic          mac_first,
    input logic          mac_last,
    input logic [TW-1:0] mac_tag,
    input logic          mc_vld,
    input logic [TW-1:0] mc_tag,
    input logic          rq_vld,
    input logic [TW-1:0] rq_tag,
    input logic          rq_last,
    input logic          dec_vld,
    input logic [CW-1:0] dec_cav,
    input logic          eval_done,
    input logic [  15:0] eval_latency,
    input logic          boundary,
    input logic          deadline_miss,
    input logic [  15:0] max_latency
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The permit pins drop at most 2 + GQ_PERMIT_HALF cycles after the
  // decision strobe, and the pin target is 800 cycles from the reference.
  localparam int PIN_TARGET = 800;
  localparam int DEC_BOUND = PIN_TARGET - 2 - GQ_PERMIT_HALF;

  function automatic int weight_rows(input logic [3:0] layer);
    return layer == 0 ? WROWS_L0 : WROWS_LN;
  endfunction

  function automatic int pass_slices(input logic [3:0] layer);
    return layer == 0 ? SLICES_L0 : SLICES_LN;
  endfunction

  // MAC PASSES
  // A pass is a run of MAC cycles from mac_first to mac_last with one tag.
  logic          in_pass;
  logic [TW-1:0] pass_tag;
  int            pass_cycles;

  a_mac_first_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mac_first || mac_last) |-> mac_vld);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass     <= 1'b0;
      pass_tag    <= '0;
      pass_cycles <= 0;
    end else if (mac_vld) begin
      if (!in_pass) begin
        a_pass_opens :
        assert (mac_first)
        else $error("MAC cycle outside a pass");
      end else begin
        a_pass_no_reopen :
        assert (!mac_first && mac_tag == pass_tag)
        else $error("pass reopened or changed tag before mac_last");
      end
      if (mac_last) begin
        a_pass_length :
        assert ((in_pass ? pass_cycles + 1 : 1) == pass_slices(mac_tag[TW-1:CW]))
        else $error("pass of layer %0d has the wrong number of slices", mac_tag[TW-1:CW]);
      end
      in_pass     <= !mac_last;
      pass_tag    <= mac_tag;
      pass_cycles <= in_pass ? pass_cycles + 1 : 1;
    end else begin
      a_pass_contiguous :
      assert (!in_pass)
      else $error("gap inside a MAC pass");
    end
  end

  // WEIGHT HALVES
  // The model follows which layer each half of the register set holds. A
  // flip must bring in a completely loaded half, rows never arrive in the
  // cycle of a flip, and every pass runs on its own layer's half.
  logic [3:0] arr_layer;
  logic       arr_ok;
  logic [3:0] ld_layer;
  int         ld_rows;
  logic       weight_row;
  logic       const_row;

  assign weight_row = row_vld && int'(row_layer) < N_LAYERS && int'(row_idx) < weight_rows(
      row_layer
  );
  assign const_row = row_vld && int'(row_layer) < N_LAYERS && !weight_row;

  a_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sq_ld_start |-> !ws_ld_busy);

  a_no_row_at_flip :
  assert property (@(posedge clk) disable iff (!rst_n) sq_wt_flip |-> !weight_row);

  a_load_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> !sq_ld_start ##1 !sq_ld_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_layer <= '0;
      arr_ok    <= 1'b0;
      ld_layer  <= '0;
      ld_rows   <= 0;
    end else begin
      if (mac_vld && mac_first) begin
        a_pass_on_own_half :
        assert (arr_ok && arr_layer == mac_tag[TW-1:CW])
        else $error("pass of layer %0d runs on the half of layer %0d", mac_tag[TW-1:CW], arr_layer);
      end

      if (sq_wt_flip) begin
        a_flip_complete :
        assert (ld_rows == weight_rows(ld_layer))
        else $error("flip brings in layer %0d with %0d of its rows", ld_layer, ld_rows);
        arr_layer <= ld_layer;
        arr_ok    <= ld_rows == weight_rows(ld_layer);
        ld_layer  <= arr_layer;
        ld_rows   <= 0;
      end else if (weight_row) begin
        if (row_idx == 0) begin
          ld_layer <= row_layer;
          ld_rows  <= 1;
        end else begin
          a_rows_in_order :
          assert (row_layer == ld_layer && int'(row_idx) == ld_rows)
          else $error("weight row out of order");
          ld_rows <= ld_rows + 1;
        end
      end
    end
  end

  // CONSTANT HALVES
  // A vector holds its half from acc_vld until its last requantized group,
  // and no constant row of that parity may land in between.
  int         inflight    [2];
  logic [3:0] const_layer [2];
  int         const_rows  [2];
  int         const_index;

  assign const_index = int'(row_idx) - weight_rows(row_layer);

  // TESTBENCH EVENTS
  // A testbench that flips a control flop of a MAC pass calls tb_upset after
  // the flip. The pass may then be dropped or take the other half's
  // constants, so the constant checks pause until the end of the evaluation
  // in progress. A testbench that forces a decision strobe away calls
  // tb_withhold in that cycle, and one that upsets the trigger queue so that
  // its only waiting trigger is lost calls tb_trigger_lost in that cycle.
  int upsets = 0;
  int upsets_closed;
  int withholds = 0;
  int withholds_seen;
  int withheld_cav = 0;
  int losses = 0;
  int losses_seen;

  task automatic tb_upset();
    upsets++;
  endtask

  task automatic tb_withhold(int cav);
    withheld_cav = cav;
    withholds++;
  endtask

  task automatic tb_trigger_lost();
    losses++;
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight    <= '{0, 0};
      const_layer <= '{4'd0, 4'd0};
      const_rows  <= '{0, 0};
      upsets_closed <= upsets;
    end else begin
      automatic logic upset_open = upsets != upsets_closed;
      automatic logic mc_parity = mc_tag[CW];
      automatic logic rq_parity = rq_tag[CW];
      automatic logic row_parity = row_layer[0];
      automatic int next_inflight[2] = inflight;

      if (const_row) begin
        a_const_half_free :
        assert (upset_open || (inflight[row_parity] == 0 && !(mc_vld && mc_parity == row_parity)))
        else $error("constant row of layer %0d lands while its half is in use", row_layer);
        if (const_index == 0) begin
          const_layer[row_parity] <= row_layer;
          const_rows[row_parity]  <= 1;
        end else begin
          const_rows[row_parity] <= const_rows[row_parity] + 1;
        end
      end

      if (mc_vld) begin
        a_const_loaded :
        assert (upset_open ||
                (const_layer[mc_parity] == mc_tag[TW-1:CW] && const_rows[mc_parity] == CROWS))
        else $error("layer %0d reaches the requantizer before its constants", mc_tag[TW-1:CW]);
        next_inflight[mc_parity] = next_inflight[mc_parity] + 1;
      end
      if (rq_vld && rq_last) next_inflight[rq_parity] = next_inflight[rq_parity] - 1;

      // Every vector of an evaluation has left the requantizer when it ends,
      // so the count starts again from zero there.
      if (eval_done) begin
        a_vectors_drained :
        assert (upset_open || (next_inflight[0] == 0 && next_inflight[1] == 0))
        else
          $error(
              "%0d and %0d vectors in flight at the end of the evaluation",
              next_inflight[0],
              next_inflight[1]
          );
        inflight      <= '{0, 0};
        upsets_closed <= upsets;
      end else begin
        inflight <= next_inflight;
      end
    end
  end

  // DECISIONS AND DEADLINE
  // The checker keeps its own reference cycles from the trigger pulses.
  longint             cycle;
  longint             refs             [    $];
  longint             eval_ref;
  logic               eval_held;
  logic               in_eval;
  int                 next_cav;
  logic               last_dec_q;
  logic               eval_done_q;
  logic               miss_expect_q;
  logic   [     15:0] max_model;
  logic   [     15:0] eval_max;
  int                 boundaries_alone;
  int                 static_lat       [N_CAV];
  longint             wait_refs        [    $];  // triggers not yet started
  bit                 wait_late        [    $];
  logic               run_open;
  longint             run_ref;
  logic   [N_CAV-1:0] run_dec;
  logic               run_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      refs.delete();
      wait_refs.delete();
      wait_late.delete();
      run_open         <= 1'b0;
      run_ref          <= 0;
      run_dec          <= '0;
      run_late         <= 1'b0;
      eval_ref         <= 0;
      eval_held        <= 1'b0;
      in_eval          <= 1'b0;
      next_cav         <= 0;
      last_dec_q       <= 1'b0;
      eval_done_q      <= 1'b0;
      miss_expect_q    <= 1'b0;
      max_model        <= '0;
      eval_max         <= '0;
      boundaries_alone <= 0;
      withholds_seen   <= withholds;
      losses_seen      <= losses;
      for (int c = 0; c < N_CAV; c++) static_lat[c] <= -1;
    end else begin
      automatic longint latency = cycle - eval_ref;
      automatic logic [15:0] latency16 = latency[15:0];
      automatic logic withheld = withholds != withholds_seen;
      automatic logic lost = losses != losses_seen;

      withholds_seen <= withholds;
      losses_seen    <= losses;

      cycle <= cycle + 1;

      if (trig) begin
        a_trigger_kept :
        assert (refs.size() < 2)
        else $error("trigger arrived with two already waiting");
        refs.push_back(cycle - GQ_TRIG_DELAY);
      end

      if (lost) begin
        a_lost_trigger_waits :
        assert (refs.size() == 1 && !(sq_win && sq_win_layer == 0 && sq_win_cav == 0))
        else $error("trigger lost with %0d waiting or as its evaluation starts", refs.size());
        if (refs.size() > 0) void'(refs.pop_front());
      end

      if (sq_win && sq_win_layer == 0 && sq_win_cav == 0) begin
        if (refs.size() > 0) begin
          eval_ref  <= refs[0];
          eval_held <= cycle - refs[0] > GQ_FE_LATENCY;
          void'(refs.pop_front());
        end
        in_eval  <= 1'b1;
        next_cav <= 0;
        eval_max <= '0;
      end

      if (dec_vld) begin
        a_decision_order :
        assert (int'(dec_cav) == next_cav)
        else $error("decision for cavity %0d, expected %0d", dec_cav, next_cav);
        if (!eval_held) begin
          a_decision_bound :
          assert (latency <= longint'(DEC_BOUND))
          else $error("decision latency %0d over %0d", latency, DEC_BOUND);
          if (static_lat[dec_cav] < 0) static_lat[dec_cav] <= int'(latency);
          else begin
            a_static_schedule :
            assert (static_lat[dec_cav] == int'(latency))
            else
              $error(
                  "cavity %0d decided at %0d, earlier at %0d", dec_cav, latency, static_lat[dec_cav]
              );
          end
        end
        next_cav <= next_cav + 1;
        if (latency16 > eval_max) eval_max <= latency16;
      end

      // A withheld strobe keeps its place in cavity order and decides nothing.
      if (withheld) begin
        a_withheld_strobe :
        assert (!dec_vld && in_eval && withheld_cav == next_cav)
        else
          $error(
              "decision of cavity %0d withheld where cavity %0d is next", withheld_cav, next_cav
          );
        next_cav <= next_cav + 1;
      end

      // One miss for each evaluation, in the cycle after the one in which its
      // latency reaches DEADLINE, or in which it ends, with a cavity undecided,
      // or in which its trigger is lost from the queue.
      begin
        automatic logic miss_now = 1'b0;
        automatic longint refs_next[$] = wait_refs;
        automatic bit late_next[$] = wait_late;
        automatic logic [N_CAV-1:0] dec_now = run_dec;
        automatic logic late_now = run_late;
        if (dec_vld && run_open) dec_now[dec_cav] = 1'b1;
        if (lost && refs_next.size() > 0) begin
          if (!late_next[0]) miss_now = 1'b1;
          void'(refs_next.pop_front());
          void'(late_next.pop_front());
        end
        foreach (refs_next[i]) begin
          if (!late_next[i] && cycle - refs_next[i] >= longint'(cfg_deadline)) begin
            miss_now = 1'b1;
            late_next[i] = 1'b1;
          end
        end
        if (run_open && !late_now && dec_now != '1 &&
            (cycle - run_ref >= longint'(cfg_deadline) || eval_done)) begin
          miss_now = 1'b1;
          late_now = 1'b1;
        end
        if (sq_win && sq_win_layer == 0 && sq_win_cav == 0 && refs_next.size() > 0) begin
          run_open <= 1'b1;
          run_ref  <= refs_next[0];
          run_dec  <= '0;
          run_late <= late_next[0];
          void'(refs_next.pop_front());
          void'(late_next.pop_front());
        end else begin
          run_open <= run_open && !eval_done;
          run_dec  <= dec_now;
          run_late <= late_now;
        end
        if (trig) begin
          refs_next.push_back(cycle - GQ_TRIG_DELAY);
          late_next.push_back(1'b0);
        end
        wait_refs     <= refs_next;
        wait_late     <= late_next;
        miss_expect_q <= miss_now;
      end
      last_dec_q <= (dec_vld && int'(dec_cav) == N_CAV - 1) ||
          (withheld && withheld_cav == N_CAV - 1);
      if (max_lat_clr) max_model <= dec_vld ? latency16 : '0;
      else if (dec_vld && latency16 > max_model) max_model <= latency16;

      a_deadline_miss :
      assert (deadline_miss == miss_expect_q)
      else $error("deadline miss flag %0d, expected %0d", deadline_miss, miss_expect_q);

      a_max_latency :
      assert (max_latency == max_model)
      else $error("MAX_LATENCY %0d, expected %0d", max_latency, max_model);

      eval_done_q <= eval_done;
      if (eval_done) begin
        a_done_after_last :
        assert (last_dec_q && next_cav == N_CAV && in_eval)
        else $error("evaluation done without every decision");
        a_eval_latency :
        assert (eval_latency == eval_max)
        else $error("evaluation latency %0d, expected %0d", eval_latency, eval_max);
        in_eval <= 1'b0;
      end else begin
        a_done_only_after_last :
        assert (!last_dec_q)
        else $error("no evaluation done after the last decision");
      end

      if (boundary) begin
        if (!eval_done_q) boundaries_alone <= boundaries_alone + 1;
        a_one_init_boundary :
        assert (eval_done_q || boundaries_alone == 0)
        else $error("boundary without an evaluation");
      end else begin
        a_boundary_follows :
        assert (!eval_done_q)
        else $error("no boundary after the evaluation");
      end
    end
  end

endmodule

bind gq_net gq_seq_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS)
) u_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .trig         (trig),
    .cfg_deadline (cfg_deadline),
    .max_lat_clr  (max_lat_clr),
    .sq_win       (sq_win),
    .sq_win_layer (sq_win_layer),
    .sq_win_cav   (sq_win_cav),
    .ws_ld_busy   (ws_ld_busy),
    .sq_ld_start  (sq_ld_start),
    .sq_wt_flip   (sq_wt_flip),
    .row_vld      (ws_row_vld),
    .row_layer    (ws_row_layer),
    .row_idx      (ws_row_idx),
    .mac_vld      (hs_mac_vld),
    .mac_first    (hs_mac_first),
    .mac_last     (hs_mac_last),
    .mac_tag      (hs_mac_tag),
    .mc_vld       (mc_vld),
    .mc_tag       (mc_tag),
    .rq_vld       (rq_vld),
    .rq_tag       (rq_tag),
    .rq_last      (rq_last),
    .dec_vld      (net_dec_vld),
    .dec_cav      (net_dec_cav),
    .eval_done    (net_eval_done),
    .eval_latency (net_eval_latency),
    .boundary     (net_boundary),
    .deadline_miss(net_deadline_miss),
    .max_latency  (net_max_latency)
);
