module gq_arm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        swap_req,
    input logic        swap_bank,
    input logic        prot_wr,
    input logic        bank_wr,
    input logic        bank_wr_bank,
    input logic        bank_wr_busy,
    input logic [31:0] digest,
    input logic [ 5:0] cause_clr,
    input logic        wk_done,
    input logic [31:0] wk_crc,
    input logic        ev_uncorr,
    input logic        ev_deadline,
    input logic        ev_stream,
    input logic        arm_armed,
    input logic        arm_active_bank,
    input logic        arm_bank_change,
    input logic        arm_wk_start,
    input logic        arm_wk_bank,
    input logic [ 5:0] arm_cause,
    input logic        arm_last_armed,
    input logic        arm_swap_take,
    input logic        arm_disarm
);

  // CLEAN SWAP TRACKING
  // walk_ok is set by a walk answer equal to DIGEST that came after the walk
  // start of the current request, and cleared by anything that restarts it.
  logic target;
  logic walk_live;
  logic walk_ok;
  logic walk_ok_prev;
  logic prot_prev;
  logic clean;
  logic clean_now;
  logic restart_event;
  logic arm_swap_done;  // the swap took effect at the last edge

  assign restart_event = swap_req || prot_wr || (bank_wr && bank_wr_bank == target);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target        <= 1'b0;
      walk_live     <= 1'b0;
      walk_ok       <= 1'b0;
      walk_ok_prev  <= 1'b0;
      prot_prev     <= 1'b0;
      clean         <= 1'b0;
      arm_swap_done <= 1'b0;
    end else begin
      if (swap_req) target <= swap_bank;
      if (restart_event) walk_live <= 1'b0;
      else if (arm_wk_start) walk_live <= 1'b1;
      else if (wk_done) walk_live <= 1'b0;
      if (restart_event) walk_ok <= 1'b0;
      else if (walk_live && wk_done && !arm_wk_start) walk_ok <= wk_crc == digest;
      walk_ok_prev  <= walk_ok;
      prot_prev     <= prot_wr;
      clean         <= clean_now && !prot_wr;
      arm_swap_done <= arm_swap_take;
    end
  end

  assign clean_now = arm_swap_done ? walk_ok_prev && !prot_prev : clean;

  // ARMED FLAG
  a_armed_clean :
  assert property (@(posedge clk) disable iff (!rst_n) arm_armed |-> clean_now);

  a_armed_rises_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(arm_armed) |-> arm_swap_done);

  a_event_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) prot_wr || ev_uncorr || ev_deadline ||
                   ev_stream |=> !arm_armed);

  // A disarm event at the edge a swap takes effect leaves the swap unarmed.
  a_event_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) prot_wr || ev_uncorr || ev_deadline ||
                   ev_stream |=> !(arm_swap_done && arm_last_armed));

  // The pulse comes in the cycle whose closing edge clears the flag.
  a_disarm_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(arm_disarm) == $fell(arm_armed));

  // BANK
  a_bank_moves_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !arm_swap_done |-> $stable(arm_active_bank));

  a_bank_change_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) arm_bank_change == (arm_active_bank != $past(
      arm_active_bank
  )));

  // WALK START
  a_walk_start_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) arm_wk_start |-> $past(restart_event));

  a_walk_on_swap :
  assert property (
      @(posedge clk) disable iff (!rst_n) swap_req |=> arm_wk_start && arm_wk_bank == $past(
      swap_bank
  ));

  // CAUSES
  logic [5:0] event_bits;

  assign event_bits = {1'b0, ev_stream, ev_deadline, ev_uncorr, prot_wr, 1'b0};

  a_cause_set :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (arm_cause & $past(
      event_bits
  )) == $past(
      event_bits
  ));

  a_cause_clear :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (arm_cause & $past(
      cause_clr & ~event_bits
  ) & 6'b01_1111) == 6'd0);

  // DIGEST AND BANK CONTENTS
  // A swap must not take a walk that a write to its bank has overtaken, and a
  // write must never land in the bank that the network reads.
  logic target_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_written <= 1'b0;
    else if (bank_wr && bank_wr_bank == target) target_written <= 1'b1;
    else if (arm_wk_start) target_written <= 1'b0;
  end

  a_digest_covers_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arm_swap_take |-> !target_written && !(bank_wr && bank_wr_bank == target));

  a_write_completes_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr |-> bank_wr_busy);

  a_write_to_inactive_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr |-> bank_wr_bank != arm_active_bank);

  a_swap_cause_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(arm_cause[5]) |-> arm_swap_done);

endmodule

bind gq_arm gq_arm_chk u_arm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .swap_req       (swap_req),
    .swap_bank      (swap_bank),
    .prot_wr        (prot_wr),
    .bank_wr        (bank_wr),
    .bank_wr_bank   (bank_wr_bank),
    .bank_wr_busy   (bank_wr_busy),
    .digest         (digest),
    .cause_clr      (cause_clr),
    .wk_done        (wk_done),
    .wk_crc         (wk_crc),
    .ev_uncorr      (ev_uncorr),
    .ev_deadline    (ev_deadline),
    .ev_stream      (ev_stream),
    .arm_armed      (arm_armed),
    .arm_active_bank(arm_active_bank),
    .arm_bank_change(arm_bank_change),
    .arm_wk_start   (arm_wk_start),
    .arm_wk_bank    (arm_wk_bank),
    .arm_cause      (arm_cause),
    .arm_last_armed (arm_status[GQ_ARM_LAST_ARMED]),
    .arm_swap_take  (arm_swap_take),
    .arm_disarm     (arm_disarm)
);
