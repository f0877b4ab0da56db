module tb_gq_port;

  parameter int N_CAV = 8;
  parameter int N_CH = 32;
  parameter int N_LAYERS = 6;
  parameter string UPSET = "";  // voted weight store flags upset: pend, answer
  parameter string TEST_NAME = "regs_port";  // name on the PASS line

  /* verilator lint_off UNUSEDPARAM */  // shared widths, the testbench uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Outputs of the register file that this bench does not follow
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int INIT_LIMIT = 2000;
  localparam int ACCESS_LIMIT = INIT_LIMIT + 40;  // behind the init pass
  localparam int A_BANK_ADDR = 'h080, A_BANK_CMD = 'h084, A_BANK_DATA0 = 'h0A0;
  localparam int NF = N_CAV * 8;

  // DUT SIGNALS
  logic                 clk;
  /* verilator lint_off SYNCASYNCNET */  // the reference samples the reset synchronously
  logic                 rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         11:0] paddr;
  logic [         31:0] pwdata;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 active_bank;
  logic                 ld_busy;
  logic                 bank_req;
  logic                 bank_we;
  logic                 bank_sel;
  logic [          8:0] bank_row;
  logic                 bank_half;
  logic [        255:0] bank_wdata;
  logic                 bank_ack;
  logic                 bank_err;
  logic [        255:0] bank_rdata;
  logic                 bank_wr;
  logic                 bank_wr_bank;
  logic                 prot_wr;
  logic                 init_done;
  logic [CRC_REG_W-1:0] wk_reg_idx;
  logic [         31:0] wk_reg_data;

  logic                 irq;
  logic [    N_CAV-1:0] rg_cav_en;
  logic                 rg_policy;
  logic [         15:0] rg_stale_limit;
  logic [         15:0] rg_skew_limit;
  logic [         15:0] rg_deadline;
  logic [         31:0] rg_digest;
  logic [          7:0] rg_trip_hi;
  logic [          7:0] rg_trip_lo;
  logic [          7:0] rg_persist;
  logic [    NF*32-1:0] rg_norm_off;
  logic [    NF*16-1:0] rg_norm_scl;
  logic [     NF*6-1:0] rg_norm_shf;
  logic [ N_CAV*32-1:0] rg_cal_kf;
  logic [ N_CAV*32-1:0] rg_cal_kr;
  logic [ N_CAV*32-1:0] rg_cal_ku;
  logic [ N_CAV*16-1:0] rg_phi_ref;
  logic [ N_CAV*32-1:0] rg_bs_pd;
  logic [ N_CAV*32-1:0] rg_bs_d;
  logic [ N_CAV*32-1:0] rg_bs_pr;
  logic [    N_CAV-1:0] rg_touch;
  logic                 rg_swap_req;
  logic                 rg_swap_bank;
  logic [          5:0] rg_cause_clr;
  logic                 rg_clear_vld;
  logic [    N_CAV-1:0] rg_clear_mask;
  logic                 rg_trip_pop;
  logic                 rg_max_lat_clr;
  logic                 rg_bank_wr_busy;
  logic                 rg_pm_capture;
  logic                 rg_pm_unfreeze;
  logic [          8:0] rg_pm_post;
  logic [         63:0] rg_dma_addr;
  logic                 rg_dma_start;
  logic                 ws_row_vld;
  logic [          3:0] ws_row_layer;
  logic [          6:0] ws_row_idx;
  logic [        511:0] ws_row_data;
  logic                 ws_wk_done;
  logic [         31:0] ws_wk_crc;
  logic                 ws_corr;
  logic                 ws_uncorr;

  gq_regs #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (4'hF),
      .pprot          (3'd0),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .rg_cav_en      (rg_cav_en),
      .rg_policy      (rg_policy),
      .rg_stale_limit (rg_stale_limit),
      .rg_skew_limit  (rg_skew_limit),
      .rg_deadline    (rg_deadline),
      .rg_digest      (rg_digest),
      .rg_trip_hi     (rg_trip_hi),
      .rg_trip_lo     (rg_trip_lo),
      .rg_persist     (rg_persist),
      .rg_norm_off    (rg_norm_off),
      .rg_norm_scl    (rg_norm_scl),
      .rg_norm_shf    (rg_norm_shf),
      .rg_cal_kf      (rg_cal_kf),
      .rg_cal_kr      (rg_cal_kr),
      .rg_cal_ku      (rg_cal_ku),
      .rg_phi_ref     (rg_phi_ref),
      .rg_bs_pd       (rg_bs_pd),
      .rg_bs_d        (rg_bs_d),
      .rg_bs_pr       (rg_bs_pr),
      .rg_touch       (rg_touch),
      .rg_prot_wr     (prot_wr),
      .rg_swap_req    (rg_swap_req),
      .rg_swap_bank   (rg_swap_bank),
      .rg_cause_clr   (rg_cause_clr),
      .rg_clear_vld   (rg_clear_vld),
      .rg_clear_mask  (rg_clear_mask),
      .rg_trip_pop    (rg_trip_pop),
      .rg_max_lat_clr (rg_max_lat_clr),
      .rg_bank_req    (bank_req),
      .rg_bank_we     (bank_we),
      .rg_bank_sel    (bank_sel),
      .rg_bank_row    (bank_row),
      .rg_bank_half   (bank_half),
      .rg_bank_wdata  (bank_wdata),
      .rg_bank_wr     (bank_wr),
      .rg_bank_wr_bank(bank_wr_bank),
      .rg_bank_wr_busy(rg_bank_wr_busy),
      .bank_ack       (bank_ack),
      .bank_err       (bank_err),
      .bank_rdata     (bank_rdata),
      .wk_reg_idx     (wk_reg_idx),
      .rg_wk_reg_data (wk_reg_data),
      .rg_pm_capture  (rg_pm_capture),
      .rg_pm_unfreeze (rg_pm_unfreeze),
      .rg_pm_post     (rg_pm_post),
      .rg_dma_addr    (rg_dma_addr),
      .rg_dma_start   (rg_dma_start),
      .init_done      (init_done),
      .pm_init_done   (1'b1),
      .armed          (1'b0),
      .arm_status     (32'd0),
      .arm_crc_result (32'd0),
      .arm_cause      (6'd0),
      .arm_swap_take  (1'b0),
      .arm_disarm     (1'b0),
      .flt_gap        ('0),
      .flt_order      ('0),
      .flt_stale      ('0),
      .flt_frame      (1'b0),
      .drop           (1'b0),
      .sat_vld        (1'b0),
      .sat_cav        ('0),
      .sat_cnt        ('0),
      .trip_state     ('0),
      .trip_rise      ('0),
      .trip_fifo_count('0),
      .trip_fifo_ovf  (1'b0),
      .trip_rec       ('0),
      .last_score     ('0),
      .refill_cnt     ('0),
      .eval_done      (1'b0),
      .deadline_miss  (1'b0),
      .max_latency    ('0),
      .ws_corr        (ws_corr),
      .ws_uncorr      (ws_uncorr),
      .hs_corr        (1'b0),
      .hs_uncorr      (1'b0),
      .sched_err      (1'b0),
      .pm_corr        (1'b0),
      .pm_uncorr      (1'b0),
      .pm_missed      ('0),
      .pm_status      (32'd0),
      .pm_freeze_event(1'b0),
      .dma_status     (32'd0),
      .dma_done_event (1'b0),
      .dma_err_event  (1'b0)
  );

  gq_wstore #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_ws (
      .clk          (clk),
      .rst_n        (rst_n),
      .active_bank  (active_bank),
      .bank_req     (bank_req),
      .bank_we      (bank_we),
      .bank_sel     (bank_sel),
      .bank_row     (bank_row),
      .bank_half    (bank_half),
      .bank_wdata   (bank_wdata),
      .ws_bank_ack  (bank_ack),
      .ws_bank_err  (bank_err),
      .ws_bank_rdata(bank_rdata),
      .ld_start     (1'b0),
      .ld_layer     (4'd0),
      .ws_ld_busy   (ld_busy),
      .ws_row_vld   (ws_row_vld),
      .ws_row_layer (ws_row_layer),
      .ws_row_idx   (ws_row_idx),
      .ws_row_data  (ws_row_data),
      .wk_start     (1'b0),
      .wk_bank      (1'b0),
      .ws_wk_done   (ws_wk_done),
      .ws_wk_crc    (ws_wk_crc),
      .ws_wk_reg_idx(wk_reg_idx),
      .wk_reg_data  (wk_reg_data),
      .ws_corr      (ws_corr),
      .ws_uncorr    (ws_uncorr),
      .ws_init_done (init_done)
  );

  // CLOCK AND WATCHDOG
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // REFERENCE
  // Bank words as the host wrote them, keyed {bank, row, half}. The bank port
  // reaches only the inactive bank, and a write must be answered without an
  // error, raise exactly one bank write pulse for its bank in the cycle that
  // completes it, and be the only way a word changes. A refused write raises
  // the protected write pulse instead. Nothing else raises either pulse.
  logic [255:0] ref_word      [int];
  logic [255:0] ref_data;
  int           ref_key;
  bit           cmd_write;
  int           writes_seen;
  int           refusals_seen;

  always @(posedge clk) begin
    bit done;
    bit write_done;
    bit refused;
    if (rst_n) begin
      done = psel && penable && pready && pwrite && {paddr[11:2], 2'b00} == 12'(A_BANK_CMD);
      write_done = done && cmd_write && int'(bank_sel) != int'(active_bank);
      refused = done && cmd_write && int'(bank_sel) == int'(active_bank);
      if (bank_wr !== write_done || (write_done && bank_wr_bank !== bank_sel))
        $fatal(1, "cycle %0d: bank write pulse %b, expected %b", cycle, bank_wr, write_done);
      if (prot_wr !== refused)
        $fatal(1, "cycle %0d: protected write pulse %b, expected %b", cycle, prot_wr, refused);
      writes_seen   <= writes_seen + int'(write_done);
      refusals_seen <= refusals_seen + int'(refused);
    end
  end

  // APB MASTER
  int waits;

  task automatic apb(bit write, int addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
      waits++;
      if (waits > ACCESS_LIMIT) $fatal(1, "access to %h never completes", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = $urandom();
  endtask

  task automatic write_reg(int addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    if (err) $fatal(1, "write to %h gave an error", addr);
  endtask

  task automatic set_word(int bank, int row, int half, logic [255:0] data);
    write_reg(A_BANK_ADDR, 32'(bank) << 16 | 32'(row) << 1 | 32'(half));
    for (int k = 0; k < 8; k++) write_reg(A_BANK_DATA0 + 4 * k, data[32*k+:32]);
    ref_key  = bank << 10 | row << 1 | half;
    ref_data = data;
  endtask

  // A command to the fields set last, with its own check of the answer
  task automatic command(bit write);
    logic [31:0] rdata;
    bit err;
    bit expect_err;
    cmd_write  = write;
    expect_err = (ref_key >> 10) == int'(active_bank);
    apb(1'b1, A_BANK_CMD, write ? 32'h1 : 32'h2, rdata, err);
    if (err !== expect_err)
      $fatal(1, "BANK_CMD %0d to word %h: error %b, expected %b", write, ref_key, err, expect_err);
    if (write && !expect_err) ref_word[ref_key] = ref_data;
    if (!write && !expect_err) check_data(ref_key);
  endtask

  // BANK_DATA after a read command
  task automatic check_data(int key);
    logic [31:0] rdata;
    logic [255:0] expected;
    bit err;
    expected = ref_word.exists(key) ? ref_word[key] : '0;
    for (int k = 0; k < 8; k++) begin
      apb(1'b0, A_BANK_DATA0 + 4 * k, 0, rdata, err);
      if (rdata !== expected[32*k+:32])
        $fatal(1, "word %h read back %0d: %h, expected %h", key, k, rdata, expected[32*k+:32]);
    end
  endtask

  // Every word written, read back over the port
  task automatic read_all();
    int keys[$];
    foreach (ref_word[key]) keys.push_back(key);
    foreach (keys[i]) begin
      set_word(keys[i] >> 10, (keys[i] >> 1) & 511, keys[i] & 1, {8{$urandom()}});
      command(1'b0);
    end
  endtask

  // FLIPS
  // Copy a, b or c of the voted request flag or of one answer flag.
  task automatic flip_pend(int copy);
    case (copy)
      0: u_ws.u_hs_pend.u_copy_a.tb_upset(0);
      1: u_ws.u_hs_pend.u_copy_b.tb_upset(0);
      default: u_ws.u_hs_pend.u_copy_c.tb_upset(0);
    endcase
  endtask

  // bit 3 acknowledge, 2 error, 1 read stage 1, 0 read stage 2
  task automatic flip_answer(int flag);
    case (flag)
      3: u_ws.u_hs_answer.u_copy_a.tb_upset(3);
      2: u_ws.u_hs_answer.u_copy_b.tb_upset(2);
      1: u_ws.u_hs_answer.u_copy_c.tb_upset(1);
      default: u_ws.u_hs_answer.u_copy_a.tb_upset(0);
    endcase
  endtask

  // A command whose flag is flipped at the falling edge where the condition
  // first holds after the command's setup, then checked as any other.
  int flips;

  task automatic command_flip(bit write, int flag);
    fork
      command(write);
      begin
        if (flag != 4) @(negedge clk iff penable === 1'b1);
        case (flag)
          4: begin
            @(posedge clk iff bank_req === 1'b1);
            @(negedge clk);
            if (init_done !== 1'b0) $fatal(1, "the command was not held by the init pass");
            flip_pend(flips % 3);
          end
          3: begin
            while (bank_ack !== 1'b1) @(negedge clk);
            flip_answer(3);
          end
          2: begin
            while (bank_ack !== 1'b1) @(negedge clk);
            flip_answer(2);
          end
          1: begin
            while (u_ws.ws_hs_rd_s1 !== 1'b1) @(negedge clk);
            flip_answer(1);
          end
          default: begin
            while (u_ws.ws_hs_rd_s2 !== 1'b1) @(negedge clk);
            flip_answer(0);
          end
        endcase
        flips++;
      end
    join
  endtask

  // The request flag set with no command, after BANK_DATA has changed, so a
  // bank write from it would change the word. The last setup carries bit 0
  // set, which is the write direction of a command.
  task automatic stray_request(int row);
    logic [255:0] data;
    set_word(0, row, 0, {8{$urandom()}});
    command(1'b1);
    data = {8{$urandom()}};
    data[224] = 1'b1;
    set_word(0, row, 0, data);
    @(negedge clk);
    flip_pend(flips % 3);
    flips++;
    repeat (20) @(negedge clk);
  endtask

  // STIMULUS
  int writes;
  int refusals;
  longint reset_cycle;

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ref_word.delete();
  endtask

  task automatic wait_init();
    while (init_done !== 1'b1) begin
      @(negedge clk);
      if (cycle > longint'(INIT_LIMIT) + reset_cycle) $fatal(1, "init pass still running");
    end
  endtask

  initial begin
    void'($urandom(32'h5047_7001));
    rst_n = 1'b0;
    {psel, penable, pwrite} = '0;
    paddr = '0;
    pwdata = '0;
    active_bank = 1'b1;
    flips = 0;
    writes = 0;
    refusals = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;

    // a command held by the init pass, then clean commands and one refusal
    set_word(0, 1, 1, {8{$urandom()}});
    if (UPSET == "pend") command_flip(1'b1, 4);
    else command(1'b1);
    writes++;
    wait_init();
    for (int n = 0; n < 8; n++) begin
      set_word(0, n + 2, n % 2, {8{$urandom()}});
      command(1'b1);
      command(1'b0);
      writes++;
    end
    set_word(1, 3, 0, {8{$urandom()}});
    command(1'b1);
    refusals++;

    if (UPSET == "pend") begin
      for (int n = 0; n < 6; n++) begin
        if (n % 3 == 0) begin
          read_all();
          reset_block();
          reset_cycle = cycle;
          set_word(0, 40 + n, n % 2, {8{$urandom()}});
          command_flip(n % 2 == 0, 4);
          if (n % 2 == 0) writes++;
          wait_init();
        end
        stray_request(60 + n);
        writes++;
      end
    end else if (UPSET == "answer") begin
      for (int n = 0; n < 12; n++) begin
        set_word(0, 80 + n, n % 2, {8{$urandom()}});
        case (n % 4)
          0: command_flip(1'b1, 3);
          1: command_flip(1'b1, 2);
          2: command_flip(1'b0, 1);
          default: command_flip(1'b0, 0);
        endcase
        if (n % 4 < 2) writes++;
        if (n % 4 == 0) begin
          // a flip at the answer of a read too
          set_word(0, 100 + n, 0, {8{$urandom()}});
          command(1'b1);
          writes++;
          command_flip(1'b0, 3);
        end
      end
    end else if (UPSET != "") begin
      $fatal(1, "no upset case %s", UPSET);
    end

    read_all();
    if (writes_seen != writes || refusals_seen != refusals)
      $fatal(
          1,
          "%0d bank write and %0d protected write pulses, expected %0d and %0d",
          writes_seen,
          refusals_seen,
          writes,
          refusals
      );
    if (UPSET != "" && flips == 0) $fatal(1, "no flip was made");
    $display("%0d commands checked with %0d flips", writes_seen, flips);
    $display("PASS %s", TEST_NAME);
    $finish;
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
