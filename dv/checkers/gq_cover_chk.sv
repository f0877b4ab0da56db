module gq_cover_chk #(
    parameter int N_CAV = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_axis_tvalid,
    input logic               s_axis_tready,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic               rg_prot_wr,
    input logic               rg_swap_req,
    input logic               rg_clear_vld,
    input logic               mask_wr,
    input logic               arm_armed,
    input logic               arm_active_bank,
    input logic               arm_bank_change,
    input logic               arm_swap_take,
    input logic               arm_disarm,
    input logic [       31:0] arm_status,
    input logic               ev_uncorr,
    input logic               ev_stream,
    input logic [  N_CAV-1:0] ing_flt_gap,
    input logic [  N_CAV-1:0] ing_flt_order,
    input logic [  N_CAV-1:0] ing_flt_stale,
    input logic               ing_flt_frame,
    input logic               ing_drop,
    input logic               ing_trig,
    input logic               trig_now,
    input logic               skew_fire,
    input logic               net_eval_done,
    input logic               net_deadline_miss,
    input logic               net_ws_corr,
    input logic               net_ws_uncorr,
    input logic               net_hs_corr,
    input logic               net_hs_uncorr,
    input logic [        1:0] deep_uncorr,
    input logic               pm_corr,
    input logic               pm_uncorr,
    input logic [  N_CAV-1:0] vt_trip,
    input logic [3*N_CAV-1:0] vt_cause,
    input logic [  N_CAV-1:0] tf_trip_rise,
    input logic               tf_full,
    input logic               tf_overflow,
    input logic               pm_freeze_event,
    input logic               pm_missed,
    input logic               dma_busy,
    input logic               dma_done_event,
    input logic               dma_err_event
);

  localparam int DigestBit = 8;

  // TRIP CAUSE AT THE RISING EDGE
  logic [N_CAV-1:0] rise_net;
  logic [N_CAV-1:0] rise_backstop;
  logic [N_CAV-1:0] rise_policy;

  always_comb begin
    for (int c = 0; c < N_CAV; c++) begin
      rise_net[c]      = tf_trip_rise[c] && vt_cause[3*c];
      rise_backstop[c] = tf_trip_rise[c] && vt_cause[3*c+1];
      rise_policy[c]   = tf_trip_rise[c] && vt_cause[3*c+2];
    end
  end

  // EVALUATION IN FLIGHT
  // A trigger that meets the end of the previous evaluation keeps the flag set.
  logic in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 1'b0;
    else if (ing_trig) in_flight <= 1'b1;
    else if (net_eval_done) in_flight <= 1'b0;
  end

  // SWAPS
  logic arm_swap_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_swap_done <= 1'b0;
    else arm_swap_done <= arm_swap_take;
  end

  c_swap_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) arm_swap_done && !arm_active_bank);

  c_swap_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) arm_swap_done && arm_active_bank);

  c_swap_arms :
  cover property (@(posedge clk) disable iff (!rst_n) arm_swap_done && arm_armed);

  c_swap_digest_fail :
  cover property (@(posedge clk) disable iff (!rst_n) arm_swap_done && !arm_status[DigestBit]);

  c_swap_bank_change :
  cover property (@(posedge clk) disable iff (!rst_n) arm_bank_change);

  c_swap_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rg_swap_req && in_flight);

  // DISARM WHILE ARMED
  c_disarm_prot :
  cover property (@(posedge clk) disable iff (!rst_n) arm_armed && rg_prot_wr);

  c_disarm_ecc :
  cover property (@(posedge clk) disable iff (!rst_n) arm_armed && ev_uncorr);

  c_disarm_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) arm_armed && net_deadline_miss);

  c_disarm_stream :
  cover property (@(posedge clk) disable iff (!rst_n) arm_armed && ev_stream);

  c_disarm_any :
  cover property (@(posedge clk) disable iff (!rst_n) arm_disarm);

  // Reset is sampled here by the clock, so the point counts cycles of a reset
  // that came while the controller was sending.
  c_reset_traffic :
  cover property (@(posedge clk) !rst_n && s_axis_tvalid);

  // STREAM
  c_fault_gap :
  cover property (@(posedge clk) disable iff (!rst_n) |ing_flt_gap);

  c_fault_order :
  cover property (@(posedge clk) disable iff (!rst_n) |ing_flt_order);

  c_fault_stale :
  cover property (@(posedge clk) disable iff (!rst_n) |ing_flt_stale);

  c_fault_frame :
  cover property (@(posedge clk) disable iff (!rst_n) ing_flt_frame);

  c_disabled_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ing_drop);

  c_skew_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) trig_now && skew_fire);

  c_tready_low :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

  // TRIPS AND CLEAR
  c_trip_net :
  cover property (@(posedge clk) disable iff (!rst_n) |rise_net);

  c_trip_backstop :
  cover property (@(posedge clk) disable iff (!rst_n) |rise_backstop);

  c_trip_policy :
  cover property (@(posedge clk) disable iff (!rst_n) |rise_policy);

  c_clear_done :
  cover property (@(posedge clk) disable iff (!rst_n) |($past(vt_trip) & ~vt_trip));

  c_clear_refused :
  cover property (@(posedge clk) disable iff (!rst_n) mask_wr && !rg_clear_vld);

  c_trip_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) tf_full);

  c_trip_fifo_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) tf_overflow);

  c_trip_during_drain :
  cover property (@(posedge clk) disable iff (!rst_n) |tf_trip_rise && dma_busy);

  // POST-MORTEM AND DRAIN
  c_pm_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) pm_freeze_event);

  c_pm_missed :
  cover property (@(posedge clk) disable iff (!rst_n) pm_missed);

  c_dma_done :
  cover property (@(posedge clk) disable iff (!rst_n) dma_done_event);

  c_dma_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_err_event);

  c_dma_wready_low :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  // MEMORY ERRORS
  c_ecc_corr_wbank :
  cover property (@(posedge clk) disable iff (!rst_n) net_ws_corr);

  c_ecc_uncorr_wbank :
  cover property (@(posedge clk) disable iff (!rst_n) net_ws_uncorr);

  c_ecc_corr_hist :
  cover property (@(posedge clk) disable iff (!rst_n) net_hs_corr);

  c_ecc_uncorr_hist :
  cover property (@(posedge clk) disable iff (!rst_n) net_hs_uncorr);

  c_ecc_uncorr_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) |deep_uncorr);

  c_ecc_corr_pm :
  cover property (@(posedge clk) disable iff (!rst_n) pm_corr);

  c_ecc_uncorr_pm :
  cover property (@(posedge clk) disable iff (!rst_n) pm_uncorr);

  // SCHEDULE
  c_deadline_miss :
  cover property (@(posedge clk) disable iff (!rst_n) net_deadline_miss);

endmodule

bind gq_top gq_cover_chk #(
    .N_CAV(N_CAV)
) u_cover_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .rg_prot_wr       (rg_prot_wr),
    .rg_swap_req      (rg_swap_req),
    .rg_clear_vld     (rg_clear_vld),
    .mask_wr          (u_regs.rg_mask_wr),
    .arm_armed        (arm_armed),
    .arm_active_bank  (arm_active_bank),
    .arm_bank_change  (arm_bank_change),
    .arm_swap_take    (arm_swap_take),
    .arm_disarm       (arm_disarm),
    .arm_status       (arm_status),
    .ev_uncorr        (net_ws_uncorr | net_hs_uncorr | pm_uncorr),
    .ev_stream        ((|ing_flt_gap) | (|ing_flt_order) | (|ing_flt_stale) | ing_flt_frame),
    .ing_flt_gap      (ing_flt_gap),
    .ing_flt_order    (ing_flt_order),
    .ing_flt_stale    (ing_flt_stale),
    .ing_flt_frame    (ing_flt_frame),
    .ing_drop         (ing_drop),
    .ing_trig         (ing_trig),
    .trig_now         (u_ingest.trig_now),
    .skew_fire        (u_ingest.skew_fire),
    .net_eval_done    (net_eval_done),
    .net_deadline_miss(net_deadline_miss),
    .net_ws_corr      (net_ws_corr),
    .net_ws_uncorr    (net_ws_uncorr),
    .net_hs_corr      (net_hs_corr),
    .net_hs_uncorr    (net_hs_uncorr),
    .deep_uncorr      (u_net.u_hist.hs_rg_uncorr[2*N_LAYERS-1-:2]),
    .pm_corr          (pm_corr),
    .pm_uncorr        (pm_uncorr),
    .vt_trip          (vt_trip),
    .vt_cause         (vt_cause),
    .tf_trip_rise     (tf_trip_rise),
    .tf_full          (tf_count == 5'd16),
    .tf_overflow      (tf_overflow),
    .pm_freeze_event  (pm_freeze_event),
    .pm_missed        (|pm_missed),
    .dma_busy         (dma_busy),
    .dma_done_event   (dma_done_event),
    .dma_err_event    (dma_err_event)
);
