module tb_gq_wstore #(
    parameter int    N_CAV      = 8,
    parameter int    N_CH       = 32,
    parameter int    N_LAYERS   = 6,
    parameter int    WALK_LIMIT = 2664,     // walk time of the tick and restart cases
    parameter bit    SKEW_SWEEP = 1'b0,     // close triggers at every SKEW_LIMIT, not only at 192
    parameter string UPSET      = "",       // flop upset case run alone (see test_upset)
    parameter string TEST_NAME  = "wstore"  // name on the PASS line
);

  // Helpers take int arguments and use the low bits.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int TICK = 1332;
  localparam int LD_LATENCY = 3;
  localparam int INIT_LIMIT = 1024;
  localparam int ACK_LIMIT = 40;
  localparam int ROWS = 512;
  localparam int CODE_BITS = 266;

  // IMAGE LAYOUT
  // Taken from the bank image rules of the specification, independently of
  // the RTL include files.
  localparam int LANES = 256 / N_CH;
  localparam int SLICES_0 = (3 * 8 + LANES - 1) / LANES;
  localparam int SLICES_N = (3 * N_CH + LANES - 1) / LANES;
  localparam int CONST_ROWS = 2 * ((4 * N_CH + 63) / 64) + 1;
  localparam int BLOCK_0 = 4 * SLICES_0 + CONST_ROWS;
  localparam int BLOCK_N = 4 * SLICES_N + CONST_ROWS;
  localparam int IMAGE = BLOCK_0 + (N_LAYERS - 1) * BLOCK_N + 1;
  localparam int NREG = 23 * N_CAV + 3;

  // SEQUENCER SCHEDULE
  // Load cycles of one evaluation, counted from the cycle in which it starts
  // (latency 39 when it does not wait). They follow the sequencer's layer
  // timing, and the last decision and the waiting start are checked against
  // the Latency table of the specification in test_close_triggers.
  localparam int GROUPS = N_CH / 8;
  localparam int PERIOD_0 = (SLICES_0 > GROUPS) ? SLICES_0 : GROUPS;
  localparam int PERIOD_N = (SLICES_N > GROUPS) ? SLICES_N : GROUPS;
  localparam int REQUANT_SPAN = 4 + 5 + GROUPS;
  localparam int LAYER0_READ = (N_CAV - 1) * PERIOD_0 + SLICES_0 + 1;
  localparam int LAYER0_MAC = 3 + SLICES_0 - 1 + REQUANT_SPAN;
  localparam int LAYER0_CYCLES = (LAYER0_READ > LAYER0_MAC) ? LAYER0_READ : LAYER0_MAC;
  localparam int LOAD_SHIFT_RAW = REQUANT_SPAN - 2 - LD_LATENCY - 4 * SLICES_N;
  localparam int LOAD_SHIFT = (LOAD_SHIFT_RAW > 0) ? LOAD_SHIFT_RAW : 0;
  localparam int LAYER_READ = (N_CAV - 1) * PERIOD_N + SLICES_N + 1;
  localparam int LAYER_MAC = 3 + SLICES_N - 1 + REQUANT_SPAN;
  localparam int LAYER_LOAD = LOAD_SHIFT + LD_LATENCY + BLOCK_N + 1;
  localparam int LAYER_CYCLES_RAW = (LAYER_READ > LAYER_MAC) ? LAYER_READ : LAYER_MAC;
  localparam int LAYER_CYCLES = (LAYER_CYCLES_RAW > LAYER_LOAD) ? LAYER_CYCLES_RAW : LAYER_LOAD;
  localparam int LAST_DECISION = 1 + LAYER0_CYCLES + (N_LAYERS - 2) * LAYER_CYCLES + 3 +
      (N_CAV - 1) * PERIOD_N + SLICES_N - 1 + REQUANT_SPAN - 1 + 7;
  localparam int PRELOAD_0 = LAST_DECISION + 4;
  localparam int PRELOAD_1 = PRELOAD_0 + LD_LATENCY + BLOCK_0 + 1;
  localparam int PRELOAD_HEAD = PRELOAD_1 + LD_LATENCY + BLOCK_N;
  localparam int NEXT_START = PRELOAD_HEAD + 5;

  function automatic int hidden_load(int layer);
    return 1 + LAYER0_CYCLES + (layer - 2) * LAYER_CYCLES + 3 + LOAD_SHIFT;
  endfunction

  function automatic int block_base(int layer);
    if (layer == 0) return 0;
    if (layer == N_LAYERS) return IMAGE - 1;
    return BLOCK_0 + (layer - 1) * BLOCK_N;
  endfunction

  function automatic int block_rows(int layer);
    if (layer == 0) return BLOCK_0;
    if (layer == N_LAYERS) return 1;
    return BLOCK_N;
  endfunction

  // DUT
  logic         clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers also use it in disable iff
  logic         rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic         active_bank;
  logic         bank_req;
  logic         bank_we;
  logic         bank_sel;
  logic [  8:0] bank_row;
  logic         bank_half;
  logic [255:0] bank_wdata;
  logic         ws_bank_ack;
  logic         ws_bank_err;
  logic [255:0] ws_bank_rdata;
  logic         ld_start;
  logic [  3:0] ld_layer;
  logic         ws_ld_busy;
  logic         ws_row_vld;
  logic [  3:0] ws_row_layer;
  logic [  6:0] ws_row_idx;
  logic [511:0] ws_row_data;
  logic         wk_start;
  logic         wk_bank;
  logic         ws_wk_done;
  logic [ 31:0] ws_wk_crc;
  logic [  8:0] ws_wk_reg_idx;
  logic [ 31:0] wk_reg_data;
  logic         ws_corr;
  logic         ws_uncorr;
  logic         ws_init_done;

  gq_wstore #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .active_bank  (active_bank),
      .bank_req     (bank_req),
      .bank_we      (bank_we),
      .bank_sel     (bank_sel),
      .bank_row     (bank_row),
      .bank_half    (bank_half),
      .bank_wdata   (bank_wdata),
      .ws_bank_ack  (ws_bank_ack),
      .ws_bank_err  (ws_bank_err),
      .ws_bank_rdata(ws_bank_rdata),
      .ld_start     (ld_start),
      .ld_layer     (ld_layer),
      .ws_ld_busy   (ws_ld_busy),
      .ws_row_vld   (ws_row_vld),
      .ws_row_layer (ws_row_layer),
      .ws_row_idx   (ws_row_idx),
      .ws_row_data  (ws_row_data),
      .wk_start     (wk_start),
      .wk_bank      (wk_bank),
      .ws_wk_done   (ws_wk_done),
      .ws_wk_crc    (ws_wk_crc),
      .ws_wk_reg_idx(ws_wk_reg_idx),
      .wk_reg_data  (wk_reg_data),
      .ws_corr      (ws_corr),
      .ws_uncorr    (ws_uncorr),
      .ws_init_done (ws_init_done)
  );

  // CLOCK AND WATCHDOG
  int cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // REFERENCE STATE
  bit           live;  // out of reset, for the monitors
  logic [255:0] image                                   [   2] [ROWS][2];
  logic [ 31:0] regs                                    [NREG];
  bit           tally_rows;  // count wrong rows
  int           bad_rows;
  int           bad_row;
  logic [511:0] bad_data;
  int           corr_events;
  int           uncorr_events;
  int           done_events;
  int           done_cycle;
  int           rows_checked;

  always @(posedge clk)
    wk_reg_data <= (int'(ws_wk_reg_idx) < NREG) ? regs[int'(ws_wk_reg_idx)] : '0;

  initial
    forever begin
      @(negedge clk);
      if (live && ws_corr) corr_events++;
      if (live && ws_uncorr) uncorr_events++;
      if (live && ws_wk_done) begin
        done_events++;
        done_cycle = cycle;
      end
    end

  // REFERENCE CRC
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
    crc = crc ^ {24'd0, value};
    for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic logic [31:0] digest(bit bank);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int row = 0; row < IMAGE; row++)
    for (int word = 0; word < 2; word++)
    for (int b = 0; b < 32; b++) crc = crc_byte(crc, image[bank][row][word][8*b+:8]);
    for (int r = 0; r < NREG; r++) for (int b = 0; b < 4; b++) crc = crc_byte(crc, regs[r][8*b+:8]);
    return ~crc;
  endfunction

  task automatic crc_self_test();
    string        text = "123456789";
    logic  [31:0] crc = 32'hFFFF_FFFF;
    foreach (text[i]) crc = crc_byte(crc, text[i]);
    if (~crc !== 32'hCBF4_3926) $fatal(1, "reference CRC gives %08h", ~crc);
  endtask

  // MEMORY ACCESS
  function automatic logic [CODE_BITS-1:0] peek(bit bank, logic [8:0] row, bit half);
    case ({
      bank, half
    })
      2'b00:   return dut.g_bank[0].u_bank.g_half[0].u_ram.g_array.mem[row];
      2'b01:   return dut.g_bank[0].u_bank.g_half[1].u_ram.g_array.mem[row];
      2'b10:   return dut.g_bank[1].u_bank.g_half[0].u_ram.g_array.mem[row];
      default: return dut.g_bank[1].u_bank.g_half[1].u_ram.g_array.mem[row];
    endcase
  endfunction

  task automatic flip(bit bank, logic [8:0] row, bit half, int bitpos);
    case ({
      bank, half
    })
      2'b00:   dut.g_bank[0].u_bank.g_half[0].u_ram.tb_flip(row, bitpos);
      2'b01:   dut.g_bank[0].u_bank.g_half[1].u_ram.tb_flip(row, bitpos);
      2'b10:   dut.g_bank[1].u_bank.g_half[0].u_ram.tb_flip(row, bitpos);
      default: dut.g_bank[1].u_bank.g_half[1].u_ram.tb_flip(row, bitpos);
    endcase
  endtask

  function automatic int scrub_ptr(bit bank);
    return bank ? int'(dut.g_bank[1].u_bank.ws_sc_ptr_q) : int'(dut.g_bank[0].u_bank.ws_sc_ptr_q);
  endfunction

  function automatic logic scrub_read_of(bit bank, logic [8:0] row);
    if (!bank) return dut.g_bank[0].u_bank.ws_sc_s1 && dut.g_bank[0].u_bank.ws_sc_row_s1 == row;
    return dut.g_bank[1].u_bank.ws_sc_s1 && dut.g_bank[1].u_bank.ws_sc_row_s1 == row;
  endfunction

  function automatic logic scrub_grant(bit bank);
    return bank ? dut.g_bank[1].u_bank.ws_sc_rd_gnt : dut.g_bank[0].u_bank.ws_sc_rd_gnt;
  endfunction

  function automatic logic scrub_grant_of(bit bank, logic [8:0] row);
    return scrub_grant(bank) && scrub_ptr(bank) == int'(row);
  endfunction

  // HOST PORT
  semaphore host_lock = new(1);

  task automatic host_cmd(input logic we, input bit bank, input logic [8:0] row, input bit half,
                          input logic [255:0] wdata, output logic [255:0] rdata, output logic err);
    int waited = 0;
    host_lock.get(1);
    @(negedge clk);
    bank_req   <= 1'b1;
    bank_we    <= we;
    bank_sel   <= bank;
    bank_row   <= row;
    bank_half  <= half;
    bank_wdata <= wdata;
    @(negedge clk);
    bank_req <= 1'b0;
    while (!ws_bank_ack) begin
      @(negedge clk);
      if (ws_init_done) waited++;
      if (waited > ACK_LIMIT) $fatal(1, "bank command not acknowledged in %0d cycles", ACK_LIMIT);
    end
    rdata = ws_bank_rdata;
    err   = ws_bank_err;
    @(negedge clk);
    host_lock.put(1);
  endtask

  task automatic host_write(bit bank, int row, bit half, logic [255:0] data);
    logic [255:0] unused;
    logic         err;
    host_cmd(1'b1, bank, row, half, data, unused, err);
    if (err) $fatal(1, "write to bank %0d row %0d refused", bank, row);
    image[bank][row][half] = data;
  endtask

  task automatic host_check(bit bank, int row, bit half);
    logic [255:0] data;
    logic         err;
    host_cmd(1'b0, bank, row, half, '0, data, err);
    if (err) $fatal(1, "read of bank %0d row %0d refused", bank, row);
    if (data !== image[bank][row][half])
      $fatal(
          1,
          "bank %0d row %0d word %0d reads %h, expected %h",
          bank,
          row,
          half,
          data,
          image[bank][row][half]
      );
  endtask

  function automatic logic [255:0] random_word();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  task automatic fill_bank(bit bank);
    for (int row = 0; row < ROWS; row++)
      for (int half = 0; half < 2; half++) host_write(bank, row, half, random_word());
  endtask

  // LOAD MONITOR
  typedef struct {
    int cycle;
    int layer;
    int idx;
    int bank;
  } row_event_t;

  row_event_t expected_rows  [$];
  int         load_corr_row;
  int         load_corr_seen;

  row_event_t ev;
  int         ev_row;

  initial
    forever begin
      @(negedge clk);
      if (live) begin
        if (expected_rows.size() != 0 && expected_rows[0].cycle == cycle) begin
          ev = expected_rows.pop_front();
          ev_row = block_base(ev.layer) + ev.idx;
          if (!ws_row_vld)
            $fatal(1, "layer %0d row %0d missing at cycle %0d", ev.layer, ev.idx, cycle);
          if (int'(ws_row_layer) != ev.layer || int'(ws_row_idx) != ev.idx)
            $fatal(
                1, "row tag %0d/%0d, expected %0d/%0d", ws_row_layer, ws_row_idx, ev.layer, ev.idx
            );
          if (ws_row_data !== {image[ev.bank][ev_row][1], image[ev.bank][ev_row][0]}) begin
            if (!tally_rows) $fatal(1, "layer %0d row %0d data mismatch", ev.layer, ev.idx);
            if (bad_rows == 0) begin
              bad_row  = ev_row;
              bad_data = ws_row_data;
            end
            bad_rows++;
          end
          if (ev_row == load_corr_row && ws_corr) load_corr_seen++;
          rows_checked++;
        end else if (ws_row_vld) begin
          $fatal(1, "unexpected load row at cycle %0d", cycle);
        end
      end
    end

  task automatic issue_load(int layer);
    ld_start <= 1'b1;
    ld_layer <= layer[3:0];
    for (int i = 0; i < block_rows(layer); i++)
      expected_rows.push_back('{cycle + LD_LATENCY + i, layer, i, int'(active_bank)});
    @(negedge clk);
    ld_start <= 1'b0;
  endtask

  task automatic load_layer(int layer);
    @(negedge clk);
    while (ws_ld_busy) @(negedge clk);
    issue_load(layer);
  endtask

  task automatic load_all_layers();
    for (int layer = 0; layer <= N_LAYERS; layer++) load_layer(layer);
    while (ws_ld_busy || expected_rows.size() != 0) @(negedge clk);
  endtask

  // WALK
  task automatic walk_start(bit bank);
    @(negedge clk);
    wk_start <= 1'b1;
    wk_bank  <= bank;
    @(negedge clk);
    wk_start <= 1'b0;
  endtask

  task automatic walk_finish(bit bank, int limit, output int cycles);
    int start = cycle;
    int first = done_events;
    while (done_events == first) begin
      @(negedge clk);
      if (cycle - start > limit) $fatal(1, "walk of bank %0d not done in %0d cycles", bank, limit);
    end
    cycles = cycle - start;
    if (ws_wk_crc !== digest(bank))
      $fatal(1, "walk of bank %0d gives %08h, expected %08h", bank, ws_wk_crc, digest(bank));
  endtask

  // SCRUB PASS MONITOR
  int pass_start  [2];
  int pass_longest[2];
  bit pass_watch;

  initial
    forever begin
      @(negedge clk);
      for (int bank = 0; bank < 2; bank++) begin
        if (pass_watch && scrub_grant_of(bank[0], 0)) begin
          if (pass_start[bank] >= 0 && cycle - pass_start[bank] > pass_longest[bank])
            pass_longest[bank] = cycle - pass_start[bank];
          pass_start[bank] = cycle;
        end
      end
    end

  // TESTS
  task automatic test_init();
    int start;
    int init_cycles;
    logic [255:0] data;
    logic err;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    live  = 1'b1;
    start = cycle;

    // a command in the first cycle waits for the pass
    fork
      begin
        while (!ws_init_done) @(negedge clk);
        init_cycles = cycle - start;
      end
      host_cmd(1'b0, 1, 7, 0, '0, data, err);
    join
    if (init_cycles > INIT_LIMIT) $fatal(1, "init pass took %0d cycles", init_cycles);
    if (err || data !== '0) $fatal(1, "read after init gives %h err %0d", data, err);

    for (int bank = 0; bank < 2; bank++)
      for (int row = 0; row < ROWS; row++)
        for (int half = 0; half < 2; half++)
          if (peek(bank, row, half) !== '0)
            $fatal(1, "bank %0d row %0d word %0d not cleared by the init pass", bank, row, half);

    repeat (2 * ROWS) @(negedge clk);
    if (corr_events != 0 || uncorr_events != 0) $fatal(1, "ECC events after the init pass");
    $display("init pass done in %0d cycles", init_cycles);
  endtask

  task automatic test_host();
    logic [255:0] unused;
    logic err;
    logic [CODE_BITS-1:0] stored;

    // write and read back the inactive bank
    fill_bank(1);
    for (int i = 0; i < 200; i++) host_check(1, $urandom_range(ROWS - 1), $urandom_range(1));

    // refusal on the active bank
    stored = peek(0, 9, 1);
    host_cmd(1'b1, 0, 9, 1, random_word(), unused, err);
    if (!err) $fatal(1, "write to the active bank not refused");
    host_cmd(1'b0, 0, 9, 1, '0, unused, err);
    if (!err) $fatal(1, "read of the active bank not refused");
    if (peek(0, 9, 1) !== stored) $fatal(1, "refused write changed the active bank");

    // the other bank becomes active and is refused in turn
    @(negedge clk);
    active_bank <= 1'b1;
    @(negedge clk);
    host_cmd(1'b1, 1, 3, 0, random_word(), unused, err);
    if (!err) $fatal(1, "write to bank 1 while active not refused");
    fill_bank(0);
    for (int i = 0; i < 200; i++) host_check(0, $urandom_range(ROWS - 1), $urandom_range(1));
    $display("host port checked");
  endtask

  task automatic host_traffic(bit bank, int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(1) == 1)
        host_write(bank, $urandom_range(ROWS - 1), $urandom_range(1), random_word());
      else host_check(bank, $urandom_range(ROWS - 1), $urandom_range(1));
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic test_tick();
    int walk_cycles;
    foreach (regs[i]) regs[i] = $urandom;
    pass_start   = '{-1, -1};
    pass_longest = '{0, 0};
    pass_watch   = 1'b1;

    // loads, host traffic on the inactive bank and a walk of the active bank
    walk_start(1);
    fork
      begin
        for (int tick = 0; tick < 3; tick++) begin
          int start = cycle;
          load_all_layers();
          while (cycle - start < TICK) @(negedge clk);
        end
      end
      host_traffic(0, 300);
      walk_finish(1, WALK_LIMIT, walk_cycles);
    join
    pass_watch = 1'b0;
    $display("walk of the active bank under loads took %0d cycles", walk_cycles);
    $display("longest scrub pass %0d and %0d cycles", pass_longest[0], pass_longest[1]);
    if (pass_longest[0] == 0 || pass_longest[1] == 0) $fatal(1, "no full scrub pass seen");
    if (pass_longest[0] > TICK || pass_longest[1] > TICK)
      $fatal(1, "scrub pass longer than a tick");

    // walk of the inactive bank, then of the active one with no traffic
    walk_start(0);
    walk_finish(0, WALK_LIMIT, walk_cycles);
    $display("walk of the inactive bank took %0d cycles", walk_cycles);
    walk_start(1);
    walk_finish(1, WALK_LIMIT, walk_cycles);
  endtask

  task automatic test_restart();
    int walk_cycles;
    int longest = 0;
    int first;
    int delays[4] = '{1, 120, 300, 400};
    foreach (delays[i]) begin
      first = done_events;
      walk_start(i % 2);
      repeat (delays[i]) @(negedge clk);
      regs[$urandom_range(NREG-1)] = $urandom;
      walk_start((i + 1) % 2);
      walk_finish((i + 1) % 2, WALK_LIMIT, walk_cycles);
      if (walk_cycles > longest) longest = walk_cycles;
      repeat (8) @(negedge clk);
      if (done_events != first + 1)
        $fatal(1, "restarted walk gave %0d done pulses", done_events - first);
    end
    $display("walk restarts checked, longest restarted walk %0d cycles", longest);
  endtask

  task automatic wait_restored(bit bank, int row, bit half, logic [CODE_BITS-1:0] good);
    int start = cycle;
    while (peek(
        bank, row, half
    ) !== good) begin
      @(negedge clk);
      if (cycle - start > TICK) $fatal(1, "bank %0d row %0d not scrubbed within a tick", bank, row);
    end
  endtask

  task automatic test_single_bit();
    logic [CODE_BITS-1:0] good;
    int corr_before;
    int row;
    int layer;

    // data bit and check bit in the inactive bank, data bit in the active bank
    for (int i = 0; i < 3; i++) begin
      bit bank = (i == 2);
      bit half = (i == 1);
      int bitpos = (i == 1) ? CODE_BITS - 3 : $urandom_range(255);
      row = $urandom_range(ROWS - 1);
      good = peek(bank, row, half);
      corr_before = corr_events;
      flip(bank, row, half, bitpos);
      wait_restored(bank, row, half, good);
      if (corr_events == corr_before) $fatal(1, "corrected error not reported");
      if (bank != active_bank) host_check(bank, row, half);
    end

    // a load reads through a flipped bit before the scrubber reaches it
    layer = 2;
    row   = block_base(layer) + 5;
    while (scrub_ptr(1) != (row + 3) % ROWS) @(negedge clk);
    good = peek(1, row, 1);
    flip(1, row, 1, 77);
    load_corr_row  = row;
    load_corr_seen = 0;
    load_layer(layer);
    while (ws_ld_busy || expected_rows.size() != 0) @(negedge clk);
    load_corr_row = -1;
    if (load_corr_seen != 1) $fatal(1, "load of a flipped word did not report a correction");
    wait_restored(1, row, 1, good);
    $display("single-bit errors corrected and written back");
  endtask

  // A walk that starts while the scrubber corrects the last row finds the
  // rewound scrub pointer at its own first row with the write-back pending.
  // The walk starts in the cycle of the correction, then while a load holds
  // the write-back off. It must read row 0 in the scrub read after the
  // write-back, never in the write-back's slot.
  task automatic test_walk_writeback();
    localparam logic [8:0] ROW = 9'(ROWS - 1);
    bit bank = active_bank;
    logic [CODE_BITS-1:0] good;
    int corr_before;
    int walk_cycles;

    for (int variant = 0; variant < 2; variant++) begin
      while (!scrub_read_of(bank, ROW)) @(negedge clk);
      good = peek(bank, ROW, 0);
      flip(bank, ROW, 0, 90 + variant);
      corr_before = corr_events;
      @(negedge clk);
      while (!scrub_read_of(bank, ROW)) @(negedge clk);
      if (variant == 1) issue_load(2);
      walk_start(bank);
      walk_finish(bank, WALK_LIMIT, walk_cycles);
      wait_restored(bank, ROW, 0, good);
      if (corr_events == corr_before) $fatal(1, "corrected error in row %0d not reported", ROW);
      while (ws_ld_busy || expected_rows.size() != 0) @(negedge clk);
      $display("walk started at a pending write-back took %0d cycles", walk_cycles);
    end
  endtask

  task automatic test_race();
    logic [CODE_BITS-1:0] good;
    int row;
    bit half;
    for (int variant = 0; variant < 4; variant++) begin
      row  = 40 + variant;
      half = variant == 3;
      good = peek(0, row, 0);
      flip(0, row, 0, 11);

      // The host write lands at the scrub grant, at the scrub read, or while
      // the write-back waits for the port. The last one also writes the other
      // word of the row, whose write-back must still go ahead.
      if (variant == 1) while (!scrub_grant_of(0, row)) @(negedge clk);
      else while (!scrub_read_of(0, row)) @(negedge clk);
      if (variant >= 2) @(negedge clk);
      bank_req   <= 1'b1;
      bank_we    <= 1'b1;
      bank_sel   <= 1'b0;
      bank_row   <= row[8:0];
      bank_half  <= half;
      bank_wdata <= ~image[0][row][half];
      image[0][row][half] = ~image[0][row][half];
      @(negedge clk);
      bank_req <= 1'b0;
      while (!ws_bank_ack) @(negedge clk);
      if (half) begin
        wait_restored(0, row, 0, good);
      end else begin
        repeat (2 * TICK) @(negedge clk);
        if (peek(0, row, 0) === good) $fatal(1, "scrub write-back overwrote the host write");
      end
      host_check(0, row, 0);
      host_check(0, row, 1);
    end
    $display("host write beats the scrub write-back");
  endtask

  task automatic test_double_bit();
    int uncorr_before = uncorr_events;
    int start = cycle;
    int row = 300;
    logic [255:0] data;
    logic err;
    flip(0, row, 1, 20);
    flip(0, row, 1, 200);
    while (uncorr_events == uncorr_before) begin
      @(negedge clk);
      if (cycle - start > TICK) $fatal(1, "double-bit error not flagged within a tick");
    end
    host_cmd(1'b0, 0, row, 1, '0, data, err);
    if (err || data !== (image[0][row][1] ^ (256'd1 << 20) ^ (256'd1 << 200)))
      $fatal(1, "double-bit word not passed as read");
    host_write(0, row, 1, random_word());
    host_check(0, row, 1);
    $display("double-bit error flagged");
  endtask

  // A bank that the walk keeps restarting, on the inactive bank by host writes
  // every 40 to 60 cycles and on the active bank under the layer loads. The
  // double-bit error sits past the image, where only the scrubber reads, and is
  // planted just after the scrubber has read its row.
  task automatic test_restart_double_bit(bit bank);
    logic [8:0] row = 9'd400;
    int uncorr_before;
    int plant;
    int latency = -1;
    int next_row = 0;
    int walk_cycles;
    bit done = 1'b0;

    while (!scrub_read_of(bank, row)) @(negedge clk);
    uncorr_before = uncorr_events;
    flip(bank, row, 0, 33);
    flip(bank, row, 0, 140);
    plant = cycle;

    fork
      begin
        while (uncorr_events == uncorr_before) begin
          @(negedge clk);
          if (cycle - plant > TICK)
            $fatal(
                1, "double-bit error in bank %0d not flagged within a tick of walk restarts", bank
            );
        end
        latency = cycle - plant;
        done = 1'b1;
      end
      begin
        while (!done) begin
          int gap = $urandom_range(60, 40);
          int start = cycle;
          if (bank != active_bank) begin
            host_write(bank, next_row / 2, next_row % 2, random_word());
            next_row = (next_row + 1) % (2 * IMAGE);
          end
          walk_start(bank);
          while (cycle - start < gap) @(negedge clk);
        end
      end
      begin
        while (!done) begin
          int start = cycle;
          if (bank == active_bank) load_all_layers();
          while (!done && cycle - start < TICK) @(negedge clk);
        end
      end
    join
    $display("double-bit error in bank %0d flagged %0d cycles after planting, walk restarted",
             bank, latency);

    // repair the word, then the last walk must still give the digest
    flip(bank, row, 0, 33);
    flip(bank, row, 0, 140);
    walk_finish(bank, 2 * TICK, walk_cycles);
    $display("last restarted walk of bank %0d took %0d cycles", bank, walk_cycles);
  endtask

  // LOADS OF AN EVALUATION
  // Step s loads hidden layer s + 2 up to the last hidden layer, then come
  // the preloads of layer 0, layer 1 and the head.
  localparam int LOAD_STEPS = N_LAYERS + 1;

  function automatic int step_layer(int step);
    if (step < N_LAYERS - 2) return step + 2;
    if (step == N_LAYERS - 2) return 0;
    if (step == N_LAYERS - 1) return 1;
    return N_LAYERS;
  endfunction

  function automatic int step_at(int step);
    if (step < N_LAYERS - 2) return hidden_load(step + 2);
    if (step == N_LAYERS - 2) return PRELOAD_0;
    if (step == N_LAYERS - 1) return PRELOAD_1;
    return PRELOAD_HEAD;
  endfunction

  task automatic load_at(int at, int layer);
    if (cycle > at) $fatal(1, "load of layer %0d placed at cycle %0d, now %0d", layer, at, cycle);
    while (cycle < at) @(negedge clk);
    if (ws_ld_busy) $fatal(1, "load of layer %0d placed while a load runs", layer);
    issue_load(layer);
  endtask

  task automatic evaluation_loads(int start);
    for (int step = 0; step < LOAD_STEPS; step++) load_at(start + step_at(step), step_layer(step));
  endtask

  // decision latency of the last cavity in the Latency table
  function automatic int table_last_decision();
    if (N_CAV == 8 && N_CH == 32 && N_LAYERS == 6) return 493 + 12 * 7;
    if (N_CAV == 1 && N_CH == 16 && N_LAYERS == 4) return 115;
    if (N_CAV == 8 && N_CH == 32 && N_LAYERS == 8) return 687 + 12 * 7;
    if (N_CAV == 3 && N_CH == 16 && N_LAYERS == 8) return 191 + 3 * 2;
    if (N_CAV == 5 && N_CH == 32 && N_LAYERS == 5) return 276 + 12 * 4;
    if (N_CAV == 2 && N_CH == 16 && N_LAYERS == 7) return 172 + 3 * 1;
    if (N_CAV == 8 && N_CH == 16 && N_LAYERS == 6) return 179 + 3 * 7;
    if (N_CAV == 4 && N_CH == 32 && N_LAYERS == 4) return 205 + 12 * 3;
    if (N_CAV == 6 && N_CH == 16 && N_LAYERS == 5) return 134 + 3 * 5;
    if (N_CAV == 7 && N_CH == 32 && N_LAYERS == 7) return 526 + 12 * 6;
    return -1;
  endfunction

  function automatic logic scrub_flag_of(bit bank, logic [8:0] row);
    if (!bank)
      return dut.g_bank[0].u_bank.ws_sc_s2 && dut.g_bank[0].u_bank.ws_sc_row_s2 == row &&
          dut.g_bank[0].u_bank.ws_uncorr;
    return dut.g_bank[1].u_bank.ws_sc_s2 && dut.g_bank[1].u_bank.ws_sc_row_s2 == row &&
        dut.g_bank[1].u_bank.ws_uncorr;
  endfunction

  // CLOSE TRIGGERS
  // A cavity stops sending and its stale fault releases the first trigger
  // SKEW_LIMIT cycles late, while the next two windows trigger on time. The
  // three evaluations then start at 0, TICK - SKEW_LIMIT and 2 * TICK -
  // SKEW_LIMIT, each no earlier than the waiting start after the end of the
  // one ahead. From SKEW_LIMIT = TICK - NEXT_START on the second runs back to
  // back with the first, and the third keeps closing in up to SKEW_LIMIT =
  // TICK. A larger SKEW_LIMIT makes the closing samples of the second window
  // order faults, which leaves two evaluations a spacing apart that a smaller
  // SKEW_LIMIT already gives.
  function automatic int eval_start(int skew, int eval);
    int start = 0;
    for (int e = 1; e <= eval; e++) begin
      start = (e * TICK - skew > start + NEXT_START) ? e * TICK - skew : start + NEXT_START;
    end
    return start;
  endfunction

  // Load cycles of the three evaluations up to cycle at (from the first
  // start), or -1 when a load holds the port in that cycle.
  function automatic int busy_before(int skew, int at);
    int busy = 0;
    for (int eval = 0; eval < 3; eval++) begin
      for (int step = 0; step < LOAD_STEPS; step++) begin
        int first = eval_start(skew, eval) + step_at(step) + 1;
        int rows = block_rows(step_layer(step));
        if (at >= first && at < first + rows) return -1;
        if (at >= first + rows) busy += rows;
      end
    end
    return busy;
  endfunction

  // The double-bit error is in the last row, past the image, and is planted
  // just after its scrub read. A same-bank swap starts the walk in the next
  // cycle, so all of its reads fall in the pass that must find the error.
  // The scrub read is placed in the last free cycle before the load of the
  // given step. A pass that starts earlier in the same free stretch ends no
  // later, because the bank is scrubbed in every free cycle, so these cases
  // hold the longest pass of every alignment. The placement counts free
  // cycles from a scrub read of a known row and is checked at the planting.
  task automatic close_case(input int skew, input int eval, input int step, output int latency,
                            output int pass_rows, output int third_rows);
    localparam logic [8:0] ROW = 9'(ROWS - 1);
    bit bank = active_bank;
    int target = eval_start(skew, eval) + step_at(step);
    int busy = busy_before(skew, target);
    int free_ahead = target - step_at(0) - busy;
    int reads;
    int start;
    int plant;
    int first_done;

    // a whole pass between the cases
    repeat (2 * ROWS) @(negedge clk);
    while (!scrub_grant(bank)) @(negedge clk);
    reads = ROWS - 1 - scrub_ptr(bank);
    if (reads == 0) reads = ROWS;
    while (reads < free_ahead + 2) reads += ROWS;
    start = cycle + reads + busy - target;
    first_done = done_events;

    fork
      for (int e = 0; e < 3; e++) evaluation_loads(start + eval_start(skew, e));
      begin
        while (cycle < start + target + 1) @(negedge clk);
        if (!scrub_read_of(bank, ROW))
          $fatal(1, "scrub read of row %0d not in cycle %0d as placed", ROW, start + target + 1);
        flip(bank, ROW, 0, 52);
        flip(bank, ROW, 0, 181);
        plant = cycle;
        walk_start(bank);

        // The wait runs past the tick, so that every case is measured before
        // the rule is applied.
        while (!ws_uncorr) begin
          @(negedge clk);
          if (cycle - plant > 2 * TICK)
            $fatal(1, "double-bit error in row %0d not flagged in two ticks", ROW);
        end
        if (!scrub_flag_of(bank, ROW))
          $fatal(1, "uncorrectable flag not from the scrub read of row %0d", ROW);
        latency = cycle - plant;
        flip(bank, ROW, 0, 52);
        flip(bank, ROW, 0, 181);

        while (done_events == first_done) begin
          @(negedge clk);
          if (cycle - plant > 3 * TICK) $fatal(1, "walk of bank %0d not done", bank);
        end
        if (ws_wk_crc !== digest(bank))
          $fatal(1, "walk of bank %0d gives %08h, expected %08h", bank, ws_wk_crc, digest(bank));
      end
    join
    while (ws_ld_busy || expected_rows.size() != 0) @(negedge clk);
    if (done_events != first_done + 1)
      $fatal(1, "walk gave %0d done pulses", done_events - first_done);

    // load rows that began inside the pass
    pass_rows  = 0;
    third_rows = 0;
    for (int e = 0; e < 3; e++) begin
      for (int s = 0; s < LOAD_STEPS; s++) begin
        int first = start + eval_start(skew, e) + step_at(s) + 1;
        if (first >= plant && first < plant + latency) begin
          pass_rows += block_rows(step_layer(s));
          if (e == 2) third_rows += block_rows(step_layer(s));
        end
      end
    end
    $display(
        "SKEW_LIMIT %0d, read before load %0d of evaluation %0d: flag %0d, %0d rows in the pass (%0d of the third), walk %0d",
        skew, step, eval, latency, pass_rows, third_rows, done_cycle - plant);
  endtask

  task automatic test_close_triggers();
    int skews[$];
    int worst_all = -1;
    int late = 0;

    // schedule against the specification
    if (table_last_decision() < 0)
      $fatal(
          1,
          "no Latency table entry for %0d cavities, %0d channels, %0d layers",
          N_CAV,
          N_CH,
          N_LAYERS
      );
    if (39 + LAST_DECISION != table_last_decision())
      $fatal(
          1,
          "schedule puts the last decision at latency %0d, the table at %0d",
          39 + LAST_DECISION,
          table_last_decision()
      );
    if (NEXT_START - LAST_DECISION - 1 != ((N_CH == 32) ? 85 : 41))
      $fatal(
          1,
          "schedule starts a waiting evaluation %0d cycles after the end",
          NEXT_START - LAST_DECISION - 1
      );

    // The reset value, steps of 100, the smallest SKEW_LIMIT that runs the
    // first two back to back, and TICK.
    skews.push_back(192);
    if (SKEW_SWEEP) begin
      for (int skew = 300; skew < TICK; skew += 100) skews.push_back(skew);
      skews.push_back(TICK - NEXT_START);
      skews.push_back(TICK);
      skews.sort();
    end

    foreach (skews[i]) begin
      int worst = -1;
      int worst_eval = 0;
      int worst_step = 0;
      int worst_rows = 0;
      int worst_third = 0;
      int third_most = 0;
      if (i > 0 && skews[i] == skews[i-1]) continue;

      for (int eval = 0; eval < 2; eval++) begin
        for (int step = 0; step < LOAD_STEPS; step++) begin
          int latency;
          int pass_rows;
          int third_rows;

          // a load that follows another with no free cycle between
          if (busy_before(skews[i], eval_start(skews[i], eval) + step_at(step)) < 0) continue;

          close_case(skews[i], eval, step, latency, pass_rows, third_rows);
          if (latency > TICK) late++;
          if (third_rows > third_most) third_most = third_rows;
          if (latency > worst) begin
            worst       = latency;
            worst_eval  = eval;
            worst_step  = step;
            worst_rows  = pass_rows;
            worst_third = third_rows;
          end
        end
      end
      if (worst > worst_all) worst_all = worst;
      $display(
          "SKEW_LIMIT %0d, starts 0, %0d and %0d: worst flag %0d (read before load %0d of evaluation %0d, %0d rows in the pass, %0d of the third), third evaluation up to %0d rows in a pass",
          skews[i], eval_start(skews[i], 1), eval_start(skews[i], 2), worst, worst_step,
          worst_eval, worst_rows, worst_third, third_most);
    end

    if (late != 0) $fatal(1, "%0d cases flagged past the tick, worst %0d cycles", late, worst_all);
    $display("close triggers: worst flag %0d cycles after planting", worst_all);
  endtask

  // FLOP UPSETS
  // Each case runs alone after the init pass. A flop is upset by a deposit at
  // a falling edge, and its own logic takes it from there. Bank 1 gets a
  // random image, is walked against the reference digest and becomes active,
  // as in a swap that arms.
  task automatic swap_to(bit bank);
    int walk_cycles;
    walk_start(bank);
    walk_finish(bank, WALK_LIMIT, walk_cycles);
    $display("walk of bank %0d gives the digest in %0d cycles", bank, walk_cycles);
    @(negedge clk);
    active_bank <= bank;
    @(negedge clk);
  endtask

  // The loaded rows must equal the image, or an uncorrectable error must have
  // been flagged since the upset.
  task automatic upset_verdict(string what, int upset_cycle, int uncorr_before, int rows);
    if (uncorr_events != uncorr_before) begin
      $display("%s: uncorrectable error flagged", what);
    end else if (bad_rows != 0) begin
      $fatal(1, "%s at cycle %0d: %0d of %0d rows differ from the image, first row %0d, no flag",
             what, upset_cycle, bad_rows, rows, bad_row);
    end else begin
      $display("%s: %0d loaded rows equal the image", what, rows);
    end
  endtask

  // Row 5 of layer 2 is corrected by the scrubber and then written again over
  // the bank port, as in a reload before a swap. The write-back flag is set
  // once the bank is active.
  task automatic test_upset_wb();
    localparam int LAYER = 2;
    int row = block_base(LAYER) + 5;
    logic [CODE_BITS-1:0] good;
    logic [255:0] old_word;
    int corr_before;
    int uncorr_before;
    int upset_cycle;
    int first_row;
    int writes;

    fill_bank(1);
    good = peek(1, row, 0);
    corr_before = corr_events;
    flip(1, row, 0, 77);
    wait_restored(1, row, 0, good);
    if (corr_events == corr_before) $fatal(1, "corrected error not reported");
    old_word = image[1][row][0];
    host_write(1, row, 0, random_word());
    swap_to(1);

    uncorr_before = uncorr_events;
    writes = sc_writes;
    @(negedge clk);
    dut.g_bank[1].u_bank.ws_sc_wb_q = 1'b1;
    upset_cycle = cycle;
    repeat (8) @(negedge clk);
    if (sc_writes == writes) $display("write-back flag: no write-back followed");
    else $display("write-back flag: write-back to row %0d", sc_write_row);
    first_row  = rows_checked;
    tally_rows = 1'b1;
    load_layer(LAYER);
    while (ws_ld_busy || expected_rows.size() != 0) @(negedge clk);
    tally_rows = 1'b0;
    if (bad_rows != 0 && bad_row == row && bad_data === {image[1][row][1], old_word})
      $display("row %0d loads the data it held before the bank port write", row);
    upset_verdict("write-back flag of the active bank", upset_cycle, uncorr_before,
                  rows_checked - first_row);
  endtask

  // One copy of the init flag of the active bank is set in the cycle after the
  // start of a layer-0 load, and every layer is loaded twice after it. The
  // vote keeps init done high, so the bound checker stays on.
  task automatic test_upset_init();
    int first_row;
    int low_cycles = 0;
    int zero_words = 0;

    fill_bank(1);
    swap_to(1);
    take_snapshot();

    first_row  = rows_checked;
    tally_rows = 1'b1;
    load_layer(0);
    dut.g_bank[1].u_bank.u_init.u_copy_a.tb_upset(0);
    if (dut.g_bank[1].u_bank.u_init.u_copy_a.q !== 1'b1) $fatal(1, "init flag copy not upset");
    fork
      repeat (2 * ROWS) begin
        @(negedge clk);
        if (!dut.g_bank[1].u_bank.ws_init_done) low_cycles++;
      end
      begin
        for (int layer = 1; layer <= N_LAYERS; layer++) load_layer(layer);
        load_all_layers();
      end
    join
    tally_rows = 1'b0;

    for (int r = 0; r < ROWS; r++)
      for (int half = 0; half < 2; half++) zero_words += int'(peek(1, r, half) === '0);
    $display("init done low for %0d cycles, %0d of %0d words of bank 1 zero afterwards",
             low_cycles, zero_words, 2 * ROWS);
    if (low_cycles != 0 || zero_words != 0) $fatal(1, "one init flag copy re-ran the init pass");
    if (bad_rows != 0)
      $fatal(
          1,
          "%0d of %0d loaded rows differ from the image, first row %0d",
          bad_rows,
          rows_checked - first_row,
          bad_row
      );
    $display("init flag copy of the active bank: %0d loaded rows equal the image",
             rows_checked - first_row);
    check_bank("init flag copy");
  endtask

  // One copy of the walk state leaves rows 20 rows into a walk, first for idle
  // and then, in a second walk, for the register state. Each walk must give
  // the digest within the bound checker's walk limit with no restart.
  task automatic test_upset_walk();
    int start;
    int walk_cycles;

    fill_bank(1);
    for (int variant = 0; variant < 2; variant++) begin
      string what = variant == 0 ? "a to idle" : "b to registers";
      walk_start(1);
      start = cycle;
      while (dut.u_walk.ws_row_q < 9'd20) @(negedge clk);
      if (dut.u_walk.ws_state !== 2'd1) $fatal(1, "walk is not reading rows");
      if (variant == 0) begin
        dut.u_walk.u_state.u_copy_a.tb_upset(0);
      end else begin
        dut.u_walk.u_state.u_copy_b.tb_upset(0);
        dut.u_walk.u_state.u_copy_b.tb_upset(1);
      end
      if (dut.u_walk.u_state.u_copy_a.q === dut.u_walk.u_state.u_copy_b.q)
        $fatal(1, "walk state copy not upset");
      walk_finish(1, WALK_LIMIT, walk_cycles);
      if (done_cycle - start > WALK_LIMIT)
        $fatal(1, "walk done %0d cycles after its start", done_cycle - start);
      $display(
          "walk state copy %s upset at row 20: digest %0d cycles after the start, %0d after the upset",
          what, done_cycle - start, walk_cycles);
    end
  endtask

  // GUARDED SCRUB CONTROL
  // These cases upset the scrub control of bank 1, the inactive bank, while it
  // holds a random image. Each one ends when every word of the bank holds the
  // image data and the code word that it held before the case.
  logic [CODE_BITS-1:0] stored                                    [ROWS][2];
  int                   sc_writes;  // scrub write-backs of bank 1
  int                   sc_write_row;
  int                   hs_writes;  // bank port writes of bank 1

  initial
    forever begin
      @(negedge clk);
      #1;
      if (live && dut.g_bank[1].u_bank.ws_sc_wr) begin
        sc_writes++;
        sc_write_row = int'(dut.g_bank[1].u_bank.ws_addr);
      end
      if (live && dut.g_bank[1].u_bank.ws_hs_wr) hs_writes++;
    end

  task automatic take_snapshot();
    for (int r = 0; r < ROWS; r++)
      for (int half = 0; half < 2; half++) stored[r][half] = peek(1, r, half);
  endtask

  task automatic check_bank(string what);
    int changed = 0;
    int first = 0;
    for (int r = 0; r < ROWS; r++) begin
      for (int half = 0; half < 2; half++) begin
        logic [CODE_BITS-1:0] word = peek(1, r, half);
        if (word !== stored[r][half] || word[255:0] !== image[1][r][half]) begin
          if (changed == 0) first = 2 * r + half;
          changed++;
        end
      end
    end
    if (changed != 0)
      $fatal(
          1,
          "%s: %0d words of bank 1 changed, first row %0d word %0d",
          what,
          changed,
          first / 2,
          first % 2
      );
    $display("%s: all %0d words of bank 1 equal the image", what, 2 * ROWS);
  endtask

  // Inverts one bit of a flop of bank 1.
  task automatic upset_flop(string flop, logic [9:0] bitpos);
    case (flop)
      "hold row":
      dut.g_bank[1].u_bank.ws_sc_wb_row_q[bitpos] = ~dut.g_bank[1].u_bank.ws_sc_wb_row_q[bitpos];
      "hold mask":
      dut.g_bank[1].u_bank.ws_sc_wb_mask_q[bitpos] = ~dut.g_bank[1].u_bank.ws_sc_wb_mask_q[bitpos];
      "hold dirty":
      dut.g_bank[1].u_bank.ws_sc_wb_dirty_q[bitpos] =
          ~dut.g_bank[1].u_bank.ws_sc_wb_dirty_q[bitpos];
      "hold guard": dut.g_bank[1].u_bank.ws_sc_wb_par_q = ~dut.g_bank[1].u_bank.ws_sc_wb_par_q;
      "buffer":
      dut.g_bank[1].u_bank.ws_sc_wb_code_q[bitpos] = ~dut.g_bank[1].u_bank.ws_sc_wb_code_q[bitpos];
      "stage 1 valid": dut.g_bank[1].u_bank.ws_sc_s1 = ~dut.g_bank[1].u_bank.ws_sc_s1;
      "stage 1 row":
      dut.g_bank[1].u_bank.ws_sc_row_s1[bitpos] = ~dut.g_bank[1].u_bank.ws_sc_row_s1[bitpos];
      "stage 1 guard": dut.g_bank[1].u_bank.ws_sc_par_s1 = ~dut.g_bank[1].u_bank.ws_sc_par_s1;
      "stage 2 valid": dut.g_bank[1].u_bank.ws_sc_s2 = ~dut.g_bank[1].u_bank.ws_sc_s2;
      "stage 2 row":
      dut.g_bank[1].u_bank.ws_sc_row_s2[bitpos] = ~dut.g_bank[1].u_bank.ws_sc_row_s2[bitpos];
      "stage 2 guard": dut.g_bank[1].u_bank.ws_sc_par_s2 = ~dut.g_bank[1].u_bank.ws_sc_par_s2;
      "tracking valid": dut.g_bank[1].u_bank.ws_hw_s1 = ~dut.g_bank[1].u_bank.ws_hw_s1;
      "tracking row":
      dut.g_bank[1].u_bank.ws_hw_row_s1[bitpos] = ~dut.g_bank[1].u_bank.ws_hw_row_s1[bitpos];
      "tracking mask":
      dut.g_bank[1].u_bank.ws_hw_mask_s1[bitpos] = ~dut.g_bank[1].u_bank.ws_hw_mask_s1[bitpos];
      "tracking guard": dut.g_bank[1].u_bank.ws_hw_par_s1 = ~dut.g_bank[1].u_bank.ws_hw_par_s1;
      "host we": dut.g_bank[1].u_bank.ws_hs_we_q = ~dut.g_bank[1].u_bank.ws_hs_we_q;
      "host half": dut.g_bank[1].u_bank.ws_hs_half_q = ~dut.g_bank[1].u_bank.ws_hs_half_q;
      "host row":
      dut.g_bank[1].u_bank.ws_hs_row_q[bitpos] = ~dut.g_bank[1].u_bank.ws_hs_row_q[bitpos];
      "host guard": dut.g_bank[1].u_bank.ws_hs_par_q = ~dut.g_bank[1].u_bank.ws_hs_par_q;
      default: $fatal(1, "no flop %s", flop);
    endcase
  endtask

  // Points of the scrub of a row of bank 1, seen at a falling edge
  function automatic bit bank1_at(string point, int row);
    case (point)
      "grant": return scrub_grant_of(1, row);
      "stage 1": return dut.g_bank[1].u_bank.ws_sc_s1 && dut.g_bank[1].u_bank.ws_sc_row_s1 == row;
      "stage 2":
      return dut.g_bank[1].u_bank.ws_sc_s2 && dut.g_bank[1].u_bank.ws_sc_row_s2 == row &&
          dut.g_bank[1].u_bank.ws_dec_corr != 2'b00;
      "hold": return dut.g_bank[1].u_bank.ws_sc_wb_q && dut.g_bank[1].u_bank.ws_sc_wb_row_q == row;
      "host grant": return dut.g_bank[1].u_bank.ws_hs_gnt;
      default: $fatal(1, "no scrub point %s", point);
    endcase
    return 1'b0;
  endfunction

  task automatic wait_for(string point, int row);
    int start = cycle;
    while (!bank1_at(
        point, row
    )) begin
      @(negedge clk);
      if (cycle - start > TICK) $fatal(1, "%s of row %0d not reached within a tick", point, row);
    end
  endtask

  // The write-back of the planted error in half 0 of the row is reported, a
  // bank port read of that word must return the image and count a
  // correction, and a later scrub read must restore the word.
  task automatic writeback_outcome(string flop, int row, int writes, int upset_cycle);
    int corr_before;
    repeat (4) @(negedge clk);
    if (sc_writes == writes) $display("%s: write-back dropped", flop);
    else if (peek(1, row, 0) === stored[row][0])
      $display("%s: write-back to row %0d restored the word", flop, sc_write_row);
    else
      $display(
          "%s: write-back to row %0d, word %0d of row %0d now differs in %0d bits",
          flop,
          sc_write_row,
          0,
          row,
          $countones(
              peek(1, row, 0) ^ stored[row][0]
          )
      );
    if (peek(1, row, 0) !== stored[row][0]) begin
      corr_before = corr_events;
      host_check(1, row, 0);
      if (corr_events == corr_before)
        $fatal(1, "%s: read of row %0d counted no correction", flop, row);
      $display("%s: bank port read of row %0d returns the image, corrected", flop, row);
    end
    wait_restored(1, row, 0, stored[row][0]);
    $display("%s: row %0d restored by the scrubber %0d cycles after the upset", flop, row,
             cycle - upset_cycle);
    check_bank(flop);
  endtask

  // A single-bit error in half 0 of a row ahead of the scrub pointer, and
  // the flop inverted at the given point of its correction
  task automatic scrub_case(string flop, logic [9:0] bitpos, string point);
    int row = (scrub_ptr(1) + 40) % ROWS;
    int writes = sc_writes;
    flip(1, row, 0, 40);
    wait_for(point, row);
    upset_flop(flop, bitpos);
    writeback_outcome(flop, row, writes, cycle);
  endtask

  // The read stage valid is set at a bank port read of a corrected word, in
  // the cycle of the RAM output for stage 1 and at the decode for stage 2.
  task automatic read_valid_case(int stage);
    string flop = stage == 1 ? "stage 1 valid" : "stage 2 valid";
    int row = (scrub_ptr(1) + ROWS / 2) % ROWS;
    int writes = sc_writes;
    int corr_before = corr_events;
    int upset_cycle;
    flip(1, row, 0, 40);
    fork
      host_check(1, row, 0);
      begin
        wait_for("host grant", row);
        repeat (stage) @(negedge clk);
        if ((stage == 1 ? dut.g_bank[1].u_bank.ws_sc_s1 : dut.g_bank[1].u_bank.ws_sc_s2) ||
            (stage == 2 && dut.g_bank[1].u_bank.ws_dec_corr == 2'b00))
          $fatal(1, "%s: not at the bank port read of a corrected word", flop);
        upset_flop(flop, 0);
        upset_cycle = cycle;
      end
    join
    if (corr_events == corr_before)
      $fatal(1, "%s: read of row %0d counted no correction", flop, row);
    writeback_outcome(flop, row, writes, upset_cycle);
  endtask

  // Single-bit errors in half 0, and a double-bit error in half 1 whose mask
  // bit is set while the write-back of half 0 waits. The double-bit error is
  // repaired by the test at the end.
  task automatic hold_mask_case();
    int row = (scrub_ptr(1) + 40) % ROWS;
    int writes = sc_writes;
    int uncorr_before = uncorr_events;
    flip(1, row, 0, 40);
    flip(1, row, 1, 10);
    flip(1, row, 1, 200);
    wait_for("hold", row);
    if (dut.g_bank[1].u_bank.ws_sc_wb_mask_q !== 2'b01)
      $fatal(1, "hold mask: write-back of row %0d not for half 0 alone", row);
    upset_flop("hold mask", 1);
    repeat (4) @(negedge clk);
    if (sc_writes == writes) $display("hold mask: write-back dropped");
    else $display("hold mask: write-back to row %0d", sc_write_row);
    wait_restored(1, row, 0, stored[row][0]);
    flip(1, row, 1, 10);
    flip(1, row, 1, 200);
    $display("hold mask: %0d uncorrectable flags for word 1 of row %0d",
             uncorr_events - uncorr_before, row);
    check_bank("hold mask");
  endtask

  // Single-bit errors in both halves, and a bank port write of half 1 in the
  // decode cycle, so that the write-back waits for half 0 alone. The dirty bit
  // of half 1 is cleared while it waits.
  task automatic hold_dirty_case();
    int row = (scrub_ptr(1) + 40) % ROWS;
    int writes = sc_writes;
    int upset_cycle;
    flip(1, row, 0, 40);
    flip(1, row, 1, 60);
    wait_for("grant", row);
    fork
      host_write(1, row, 1, random_word());
      begin
        wait_for("hold", row);
        if (dut.g_bank[1].u_bank.ws_sc_wb_mask_q !== 2'b11 ||
            dut.g_bank[1].u_bank.ws_sc_wb_dirty_q !== 2'b10)
          $fatal(1, "hold dirty: bank port write did not meet the correction of row %0d", row);
        upset_flop("hold dirty", 1);
        upset_cycle = cycle;
      end
    join
    stored[row][1] = peek(1, row, 1);
    writeback_outcome("hold dirty", row, writes, upset_cycle);
  endtask

  // A bank port write of half 0 granted in the cycle after the scrub read of
  // the row, with the tracking stage upset at the decode
  task automatic tracking_case(string flop, logic [9:0] bitpos);
    int row = (scrub_ptr(1) + 40) % ROWS;
    int writes = sc_writes;
    flip(1, row, 0, 40);
    wait_for("grant", (row + ROWS - 1) % ROWS);
    fork
      host_write(1, row, 0, random_word());
      begin
        wait_for("stage 2", row);
        if (!dut.g_bank[1].u_bank.ws_hw_s1 || dut.g_bank[1].u_bank.ws_hw_row_s1 != row)
          $fatal(1, "%s: bank port write not tracked at the decode of row %0d", flop, row);
        upset_flop(flop, bitpos);
      end
    join
    stored[row][0] = peek(1, row, 0);
    repeat (4) @(negedge clk);
    if (sc_writes == writes) $display("%s: write-back cancelled", flop);
    else $display("%s: write-back to row %0d", flop, sc_write_row);
    check_bank(flop);
  endtask

  // The host copy is upset in the grant cycle of a bank port command to word 1
  // of an image row. A read must stay a read. A write is dropped, which the
  // walk shows.
  task automatic host_case(string flop, logic [9:0] bitpos, bit we);
    int row = $urandom_range(IMAGE - 1);
    int writes = hs_writes;
    logic [255:0] data = random_word();
    logic [255:0] rdata;
    logic [255:0] held;
    logic [31:0] intended;
    logic err;
    int walk_cycles;
    fork
      host_cmd(we, 1, row, 1, we ? data : '0, rdata, err);
      begin
        wait_for("host grant", row);
        upset_flop(flop, bitpos);
      end
    join
    repeat (2) @(negedge clk);
    if (hs_writes != writes) $display("%s: bank port write done", flop);
    else $display("%s: no bank port write", flop);
    check_bank(flop);
    if (!we) begin
      if (err || rdata !== image[1][row][1]) $fatal(1, "%s: read of row %0d is wrong", flop, row);
      $display("%s: read of row %0d returns the image", flop, row);
    end else begin
      held = image[1][row][1];
      image[1][row][1] = data;
      intended = digest(1);
      image[1][row][1] = held;
      walk_start(1);
      walk_finish(1, WALK_LIMIT, walk_cycles);
      if (ws_wk_crc === intended) $fatal(1, "%s: walk gives the digest of the written image", flop);
      $display("%s: walk gives %08h in %0d cycles, the written image %08h, so a swap would not arm",
               flop, ws_wk_crc, walk_cycles, intended);
      host_write(1, row, 1, data);
      stored[row][1] = peek(1, row, 1);
    end
  endtask

  task automatic test_upset_group();
    fill_bank(1);
    take_snapshot();
    case (UPSET)
      "hold": begin
        scrub_case("hold row", 3, "hold");
        hold_mask_case();
        hold_dirty_case();
        scrub_case("hold guard", 0, "hold");
      end
      "buffer": begin
        scrub_case("buffer", 100, "hold");
        scrub_case("buffer", 260, "hold");
      end
      "read": begin
        read_valid_case(1);
        scrub_case("stage 1 row", 3, "stage 1");
        scrub_case("stage 1 guard", 0, "stage 1");
        read_valid_case(2);
        scrub_case("stage 2 row", 3, "stage 2");
        scrub_case("stage 2 guard", 0, "stage 2");
      end
      "tracking": begin
        tracking_case("tracking valid", 0);
        tracking_case("tracking row", 3);
        tracking_case("tracking mask", 0);
        tracking_case("tracking guard", 0);
      end
      default: begin
        host_case("host we", 0, 1'b0);
        host_case("host row", 2, 1'b1);
        host_case("host half", 0, 1'b1);
        host_case("host guard", 0, 1'b1);
      end
    endcase
  endtask

  task automatic test_upset();
    case (UPSET)
      "wb": test_upset_wb();
      "init": test_upset_init();
      "walk": test_upset_walk();
      "hold", "buffer", "read", "tracking", "host": test_upset_group();
      default: $fatal(1, "no upset case %s", UPSET);
    endcase
  endtask

  initial begin
    rst_n         = 1'b0;
    live          = 1'b0;
    active_bank   = 1'b0;
    bank_req      = 1'b0;
    bank_we       = 1'b0;
    bank_sel      = 1'b0;
    bank_row      = '0;
    bank_half     = 1'b0;
    bank_wdata    = '0;
    ld_start      = 1'b0;
    ld_layer      = '0;
    wk_start      = 1'b0;
    wk_bank       = 1'b0;
    corr_events   = 0;
    uncorr_events = 0;
    done_events   = 0;
    done_cycle    = 0;
    rows_checked  = 0;
    sc_writes     = 0;
    sc_write_row  = -1;
    hs_writes     = 0;
    load_corr_row = -1;
    tally_rows    = 1'b0;
    bad_rows      = 0;
    pass_watch    = 1'b0;
    foreach (regs[i]) regs[i] = '0;
    foreach (image[b, r, h]) image[b][r][h] = '0;
    void'($urandom(1));

    crc_self_test();
    test_init();
    if (UPSET != "") begin
      test_upset();
      $display("PASS %s", TEST_NAME);
      $finish;
    end
    test_host();
    test_tick();
    test_restart();
    test_single_bit();
    test_walk_writeback();
    test_race();
    test_double_bit();
    test_restart_double_bit(~active_bank);
    test_restart_double_bit(active_bank);
    test_close_triggers();
    if (rows_checked == 0) $fatal(1, "no load rows checked");
    $display("%0d load rows checked, %0d corrected and %0d uncorrected events", rows_checked,
             corr_events, uncorr_events);
    $display("PASS %s", TEST_NAME);
    $finish;
  end

endmodule
