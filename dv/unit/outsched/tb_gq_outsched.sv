/* verilator lint_off BLKSEQ */  // the reference keeps its state in blocking variables
/* verilator lint_off WIDTHEXPAND */  // the watchdog compares in longint
/* verilator lint_off UNUSEDSIGNAL */  // the schedule outputs stay idle here
module tb_gq_outsched;

  localparam int N_CAV = 8;
  localparam int N_CH = 32;
  localparam int N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TAG_W = GQ_LAYER_W + CAV_W;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 100000;

  // CLOCK, RESET AND WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // OUTPUT SCHEDULE
  // No window is issued, so the schedule expects no requantizer output, and
  // every failing cycle comes from the head strobe and cavity against the
  // scheduled decision.
  logic             sq_end;
  logic             sq_dec_vld;
  logic [CAV_W-1:0] sq_dec_cav;
  logic             hd_vld;
  logic [CAV_W-1:0] hd_cav;
  logic             os_vld;
  logic [TAG_W-1:0] os_tag;
  logic [      1:0] os_grp;
  logic             os_last;
  logic             os_fail;
  logic             os_err;
  logic [N_CAV-1:0] os_restart;

  gq_outsched #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sq_win      (1'b0),
      .sq_win_layer({GQ_LAYER_W{1'b0}}),
      .sq_win_cav  ({CAV_W{1'b0}}),
      .sq_end      (sq_end),
      .sq_dec_vld  (sq_dec_vld),
      .sq_dec_cav  (sq_dec_cav),
      .rq_vld      (1'b0),
      .rq_tag      ({TAG_W{1'b0}}),
      .rq_grp      (2'b00),
      .rq_last     (1'b0),
      .hd_vld      (hd_vld),
      .hd_cav      (hd_cav),
      .os_vld      (os_vld),
      .os_tag      (os_tag),
      .os_grp      (os_grp),
      .os_last     (os_last),
      .os_fail     (os_fail),
      .os_err      (os_err),
      .os_restart  (os_restart)
  );

  // REFERENCE
  // A failing cycle disarms in the next cycle. It counts when the cycle
  // before it passed and no cycle has failed since the end of the last
  // evaluation, so a run that spans an end counts at most once. The named
  // cavity restarts in the next cycle and again at the end of the evaluation
  // in progress.
  bit             ref_failed;
  bit             ref_bad_prev;
  bit             exp_fail;
  bit             exp_err;
  bit [N_CAV-1:0] exp_named;
  bit [N_CAV-1:0] ref_pending;
  int             errors;
  int             counted;
  int             failing;
  int             counted_at_end;

  function automatic bit failing_now();
    return hd_vld != sq_dec_vld || (sq_dec_vld && hd_cav != sq_dec_cav);
  endfunction

  function automatic bit [N_CAV-1:0] named_now();
    return failing_now() && sq_dec_vld ? N_CAV'(1) << sq_dec_cav : '0;
  endfunction

  always @(posedge clk) begin
    bit             bad;
    bit             count;
    bit [N_CAV-1:0] restart_min;
    if (rst_n) begin
      if (os_fail !== exp_fail || os_err !== exp_err) begin
        errors++;
        $error("cycle %0d: fail %b err %b, expected %b %b", cycle, os_fail, os_err, exp_fail,
               exp_err);
      end
      restart_min = exp_named | (sq_end ? ref_pending : '0);
      if ((os_restart & restart_min) != restart_min ||
          (os_restart & ~(restart_min | exp_named | ref_pending)) != '0) begin
        errors++;
        $error("cycle %0d: restart %b, expected %b", cycle, os_restart, restart_min);
      end

      bad   = failing_now();
      count = bad && !ref_failed && !ref_bad_prev;
      failing += int'(bad);
      counted += int'(count);
      counted_at_end += int'(count && sq_end);
      exp_fail = bad;
      exp_err = count;
      ref_pending = sq_end ? '0 : ref_pending | exp_named;
      exp_named = named_now();
      ref_failed = (ref_failed || bad) && !sq_end;
      ref_bad_prev = bad;
    end
  end

  // STIMULUS
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      {sq_end, sq_dec_vld, hd_vld} = '0;
    end
  endtask

  task automatic step(bit fail, bit dec, bit evaluation_end);
    @(negedge clk);
    sq_end = evaluation_end;
    sq_dec_vld = dec;
    sq_dec_cav = CAV_W'($urandom_range(N_CAV - 1));
    hd_vld = fail ? !dec || $urandom_range(1) == 1 : dec;
    hd_cav = sq_dec_cav;
    if (fail && dec && hd_vld) hd_cav = sq_dec_cav + 1'b1;
  endtask

  // A failure in the cycle that ends an evaluation and another one in the
  // next evaluation count twice. A second run that spans the next end counts
  // nowhere, and a failure after the end that follows counts again.
  task automatic run_directed();
    int counted_start;
    counted_start = counted;
    idle(4);
    step(1, 1, 1);
    idle(6);
    step(1, 0, 0);
    idle(6);
    step(1, 1, 0);
    step(1, 1, 1);
    step(1, 1, 0);
    idle(6);
    step(1, 0, 0);
    idle(6);
    step(0, 0, 1);
    idle(6);
    step(1, 0, 0);
    idle(4);
    if (counted - counted_start != 3)
      $fatal(1, "directed: %0d counted, expected 3", counted - counted_start);
  endtask

  task automatic run_random(int cycles);
    bit in_run;
    in_run = 0;
    repeat (cycles) begin
      if ($urandom_range(15) == 0) in_run = !in_run;
      step(in_run && $urandom_range(3) != 0, $urandom_range(7) == 0, $urandom_range(23) == 0);
    end
    idle(4);
  endtask

  initial begin
    rst_n = 0;
    {sq_end, sq_dec_vld, hd_vld} = '0;
    sq_dec_cav = '0;
    hd_cav = '0;
    ref_failed = 0;
    ref_bad_prev = 0;
    exp_fail = 0;
    exp_err = 0;
    exp_named = '0;
    ref_pending = '0;
    errors = 0;
    counted = 0;
    failing = 0;
    counted_at_end = 0;
    void'($urandom(11));

    repeat (4) @(negedge clk);
    rst_n = 1;
    run_directed();
    run_random(RANDOM_CYCLES);
    $display("outsched: %0d failing cycles, %0d counted, %0d of them in an end cycle", failing,
             counted, counted_at_end);
    if (counted_at_end == 0) $fatal(1, "no counted failure fell in an end cycle");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS outsched");
    $finish;
  end

endmodule
