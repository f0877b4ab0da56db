module tb_gq_wregs;

  // Helpers take int arguments and use the low bits.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int N_CAV = 8;
  localparam int N_CH = 32;
  localparam int N_LAYERS = 6;
  localparam int WATCHDOG_CYCLES = 20000;

  // IMAGE LAYOUT
  // Taken from the bank image rules of the specification, independently of
  // the RTL include files.
  localparam int LANES = 256 / N_CH;
  localparam int SLICES_0 = (3 * 8 + LANES - 1) / LANES;
  localparam int SLICES_N = (3 * N_CH + LANES - 1) / LANES;
  localparam int PART_ROWS = (4 * N_CH + 63) / 64;
  localparam int CONST_ROWS = 2 * PART_ROWS + 1;
  localparam int BLOCK_0 = 4 * SLICES_0 + CONST_ROWS;
  localparam int BLOCK_N = 4 * SLICES_N + CONST_ROWS;

  function automatic int slices(int layer);
    return layer == 0 ? SLICES_0 : SLICES_N;
  endfunction

  function automatic int block_rows(int layer);
    if (layer == N_LAYERS) return 1;
    return layer == 0 ? BLOCK_0 : BLOCK_N;
  endfunction

  // DUT
  /* verilator lint_off SYNCASYNCNET */  // the bound checker also uses it in disable iff
  logic               rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic               clk;
  logic               row_vld;
  logic [        3:0] row_layer;
  logic [        6:0] row_idx;
  logic [      511:0] row_data;
  logic               wt_flip;
  logic               wt_rot;
  logic               rq_csel;
  logic [     2047:0] wr_slice;
  logic [N_CH*32-1:0] wr_bias;
  logic [N_CH*32-1:0] wr_mult;
  logic [ N_CH*6-1:0] wr_shift;
  logic [ N_CH*8-1:0] wr_hw;
  logic [       31:0] wr_hbias;
  logic [       31:0] wr_hmult;
  logic [        5:0] wr_hshift;

  gq_wregs #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .row_vld  (row_vld),
      .row_layer(row_layer),
      .row_idx  (row_idx),
      .row_data (row_data),
      .wt_flip  (wt_flip),
      .wt_rot   (wt_rot),
      .rq_csel  (rq_csel),
      .wr_slice (wr_slice),
      .wr_bias  (wr_bias),
      .wr_mult  (wr_mult),
      .wr_shift (wr_shift),
      .wr_hw    (wr_hw),
      .wr_hbias (wr_hbias),
      .wr_hmult (wr_hmult),
      .wr_hshift(wr_hshift)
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

  // IMAGE
  logic [511:0] block[N_LAYERS+1][BLOCK_N];

  function automatic logic [7:0] image_byte(int layer, int row, int index);
    return block[layer][row][8*index+:8];
  endfunction

  function automatic logic [2047:0] expected_slice(int layer, int slice);
    logic [2047:0] value;
    for (int row = 0; row < 4; row++) value[512*row+:512] = block[layer][4*slice+row];
    return value;
  endfunction

  // a constant part is little-endian words packed from its first row
  function automatic logic [31:0] const_word(int layer, int part, int channel);
    logic [31:0] value;
    int first = 4 * slices(layer) + part * PART_ROWS;
    for (int b = 0; b < 4; b++) begin
      int offset = 4 * channel + b;
      value[8*b+:8] = image_byte(layer, first + offset / 64, offset % 64);
    end
    return value;
  endfunction

  task automatic check_constants(int layer);
    int shift_row = 4 * slices(layer) + 2 * PART_ROWS;
    @(negedge clk);
    rq_csel <= layer[0];
    @(negedge clk);
    for (int o = 0; o < N_CH; o++) begin
      if (wr_bias[32*o+:32] !== const_word(layer, 0, o))
        $fatal(1, "layer %0d bias %0d reads %h", layer, o, wr_bias[32*o+:32]);
      if (wr_mult[32*o+:32] !== const_word(layer, 1, o))
        $fatal(1, "layer %0d multiplier %0d reads %h", layer, o, wr_mult[32*o+:32]);
      if (wr_shift[6*o+:6] !== image_byte(layer, shift_row, o) % 64)
        $fatal(1, "layer %0d shift %0d reads %0d", layer, o, wr_shift[6*o+:6]);
    end
  endtask

  // DRIVERS
  task automatic stream(int layer);
    for (int row = 0; row < block_rows(layer); row++) begin
      @(negedge clk);
      row_vld   <= 1'b1;
      row_layer <= layer;
      row_idx   <= row;
      row_data  <= block[layer][row];
    end
    @(negedge clk);
    row_vld <= 1'b0;
  endtask

  task automatic flip();
    @(negedge clk);
    wt_flip <= 1'b1;
    @(negedge clk);
    wt_flip <= 1'b0;
  endtask

  // The array layer is rotated for every cavity pass, with idle cycles
  // between slices, and every slice is compared as it is presented.
  task automatic run_passes(int layer, int passes);
    for (int pass = 0; pass < passes; pass++) begin
      for (int slice = 0; slice < slices(layer); slice++) begin
        @(negedge clk);
        if (wr_slice !== expected_slice(layer, slice))
          $fatal(1, "layer %0d pass %0d slice %0d wrong", layer, pass, slice);
        wt_rot <= 1'b1;
        @(negedge clk);
        wt_rot <= 1'b0;
        repeat ($urandom_range(1)) @(negedge clk);
      end
    end
    @(negedge clk);
    if (wr_slice !== expected_slice(layer, 0))
      $fatal(1, "layer %0d did not wrap to slice 0", layer);
  endtask

  // TEST
  initial begin
    rst_n     = 1'b0;
    row_vld   = 1'b0;
    row_layer = '0;
    row_idx   = '0;
    row_data  = '0;
    wt_flip   = 1'b0;
    wt_rot    = 1'b0;
    rq_csel   = 1'b0;
    void'($urandom(1));
    foreach (block[l, r]) for (int w = 0; w < 16; w++) block[l][r][32*w+:32] = $urandom;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // preload of layers 0 and 1 as at a schedule boundary
    stream(0);
    flip();
    stream(1);
    check_constants(0);
    check_constants(1);

    // layer 1 feeds the array while layer 2 loads
    run_passes(0, N_CAV);
    flip();
    fork
      run_passes(1, 2);
      stream(2);
    join
    stream(N_LAYERS);
    check_constants(2);
    check_constants(1);
    flip();
    run_passes(2, 3);

    // a second flip with no load brings back the layer swapped out
    flip();
    run_passes(1, 1);
    flip();
    run_passes(2, 1);

    // head set
    for (int o = 0; o < N_CH; o++)
    if (wr_hw[8*o+:8] !== image_byte(N_LAYERS, 0, o)) $fatal(1, "head weight %0d wrong", o);
    if (wr_hbias !== block[N_LAYERS][0][256+:32]) $fatal(1, "head bias wrong");
    if (wr_hmult !== block[N_LAYERS][0][288+:32]) $fatal(1, "head multiplier wrong");
    if (wr_hshift !== block[N_LAYERS][0][320+:6]) $fatal(1, "head shift wrong");

    // rotation and flip in one cycle leave the new layer at slice 0
    stream(3);
    @(negedge clk);
    wt_flip <= 1'b1;
    wt_rot  <= 1'b1;
    @(negedge clk);
    wt_flip <= 1'b0;
    wt_rot  <= 1'b0;
    run_passes(3, 2);

    $display("PASS wregs");
    $finish;
  end

endmodule
