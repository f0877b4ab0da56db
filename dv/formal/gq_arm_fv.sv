module gq_arm_fv (
    input logic        clk,
    input logic        swap_req,
    input logic        swap_bank,
    input logic        prot_wr,
    input logic        bank_wr,
    input logic        bank_wr_bank,
    input logic        bank_wr_busy,
    input logic [31:0] digest,
    input logic [ 5:0] cause_clr,
    input logic [ 1:0] cav_en,
    input logic [ 1:0] refill_full,
    input logic        boundary,
    input logic        walk_finish,
    input logic [31:0] wk_crc,
    input logic        ev_uncorr,
    input logic        ev_deadline,
    input logic        ev_stream
);

  localparam int N_CAV = 2;

  // RESET
  logic rst_n;
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic        arm_armed;
  logic        arm_active_bank;
  logic        arm_bank_change;
  logic        arm_wk_start;
  logic        arm_wk_bank;
  logic [ 5:0] arm_cause;
  logic [31:0] arm_status;
  logic [31:0] arm_crc_result;
  logic        arm_swap_done;
  logic        arm_swap_take;
  logic        arm_disarm;
  logic        wk_done;

  gq_arm #(
      .N_CAV(N_CAV)
  ) u_arm (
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
      .cfg_cav_en     (cav_en),
      .refill_full    (refill_full),
      .boundary       (boundary),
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
      .arm_status     (arm_status),
      .arm_crc_result (arm_crc_result),
      .arm_swap_take  (arm_swap_take),
      .arm_disarm     (arm_disarm)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_swap_done <= 1'b0;
    else arm_swap_done <= arm_swap_take;
  end

  // WALKER
  // A walk answers once, at any time after its start, with any digest. A new
  // start abandons the walk in progress.
  logic walk_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_busy <= 1'b0;
    else if (arm_wk_start) walk_busy <= 1'b1;
    else if (wk_done) walk_busy <= 1'b0;
  end

  assign wk_done = walk_busy && walk_finish && !arm_wk_start;

  // ENVIRONMENT
  // DIGEST is a protected register, so it only changes after a protected write.
  logic [31:0] digest_prev;
  logic        prot_prev;

  always_ff @(posedge clk) begin
    digest_prev <= digest;
    prot_prev   <= prot_wr;
  end

  always_comb begin
    if (started) assume (digest == digest_prev || prot_prev);
  end

  // A bank write completes in the last cycle of its command.
  always_comb begin
    assume (!bank_wr || bank_wr_busy);
  end

  // TRACKING
  // walk_ok: the latest walk of the current request finished with a digest
  // equal to DIGEST and nothing restarted it since.
  logic target;
  logic walk_live;
  logic walk_ok;
  logic walk_ok_prev;
  logic clean;
  logic clean_now;
  logic restart_event;

  assign restart_event = swap_req || prot_wr || (bank_wr && bank_wr_bank == target);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target       <= 1'b0;
      walk_live    <= 1'b0;
      walk_ok      <= 1'b0;
      walk_ok_prev <= 1'b0;
      clean        <= 1'b0;
    end else begin
      if (swap_req) target <= swap_bank;
      if (restart_event) walk_live <= 1'b0;
      else if (arm_wk_start) walk_live <= 1'b1;
      else if (wk_done) walk_live <= 1'b0;
      if (restart_event) walk_ok <= 1'b0;
      else if (walk_live && wk_done) walk_ok <= wk_crc == digest;
      walk_ok_prev <= walk_ok;
      clean <= clean_now && !prot_wr;
    end
  end

  // target_written: the target bank took a write after the latest walk start.
  logic target_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_written <= 1'b0;
    else if (bank_wr && bank_wr_bank == target) target_written <= 1'b1;
    else if (arm_wk_start) target_written <= 1'b0;
  end

  // A swap taken in the previous cycle may arm only from a clean walk and with
  // no protected write in its own cycle, and nothing but a swap may arm.
  assign clean_now = arm_swap_done ? walk_ok_prev && !prot_prev : clean;

  // STRENGTHENING
  // These tie the monitor's status fields to the tracking above so that
  // induction closes. They are proved like the property itself.
  logic pending;
  logic walking;
  logic ready;

  assign pending = arm_status[2];
  assign walking = arm_status[3];
  assign ready   = arm_status[4];

  always_comb begin
    if (rst_n) begin
      assert (!arm_armed || clean_now);
      assert (!arm_wk_start || arm_wk_bank == target);
      assert (!pending || arm_status[5] == target);
      assert (!walking || pending);
      assert (!ready || pending);
      assert (!(walking && ready));
      assert (!(ready && arm_crc_result == digest) || walk_ok);
      assert (!walk_live || walking && !arm_wk_start);
      assert (!(walking && !arm_wk_start) || walk_live);
      assert (!arm_swap_take || !target_written && !(bank_wr && bank_wr_bank == target));
      assert (!(ready && target_written));
      assert (!(pending && target_written) || arm_wk_start);
    end
  end

  // COVER
  // Each antecedent of the properties must be reachable, or a proof of them
  // says nothing.
  logic armed_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_prev <= 1'b0;
    else armed_prev <= arm_armed;
  end

  always_comb begin
    if (rst_n) begin
      cover (arm_swap_done && arm_armed && !armed_prev);
      cover (arm_armed && arm_status[23:16] == 8'd2);
      cover (arm_armed && prot_wr);
      cover (arm_armed && ev_uncorr && !prot_wr);
      cover (arm_armed && ev_deadline && !prot_wr);
      cover (arm_armed && ev_stream && !prot_wr);
      cover (arm_armed && pending && bank_wr && bank_wr_bank == target);
      cover (arm_disarm);
      cover (arm_swap_done && armed_prev && !arm_armed && !prot_prev);
      cover (arm_swap_done && !arm_armed && arm_status[8]);
      cover (arm_bank_change);
      cover (pending && ready && boundary && bank_wr_busy && bank_wr_bank == target);
    end
  end

endmodule
