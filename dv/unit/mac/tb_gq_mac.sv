module tb_gq_mac;

  /* verilator lint_off UNUSEDSIGNAL */  // integer indices are wider than the arrays they select

  parameter int N_CAV = 8;
  parameter int N_CH = 32;
  parameter int N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REFERENCE MODEL
  import "DPI-C" function int dpi_requant(
    longint acc,
    int bias,
    int mult,
    int shift,
    int relu
  );

  localparam int TAG_W = GQ_LAYER_W + CAV_W;
  localparam int SEED = 1;
  localparam int RANDOM_EPISODES = 30;
  localparam int DIRECTED_EPISODES = 160;
  localparam int RESET_EPISODES = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RQ_DELAY = GQ_MC_LATENCY + GQ_RQ_LATENCY;
  localparam int HD_DELAY = RQ_DELAY + RQ_GROUPS - 1 + GQ_HD_LATENCY;
  localparam longint INT32_MAX = 64'sh7FFF_FFFF;
  localparam longint INT32_MIN = -64'sh8000_0000;

  // DATA CLASSES
  typedef enum int {
    DATA_RANDOM,
    DATA_NEGATIVE,
    DATA_EXTREME,
    DATA_SMALL
  } data_kind_e;

  typedef enum int {
    CONST_REALISTIC,
    CONST_WILD,
    CONST_TIE,
    CONST_OUT_SAT,
    CONST_SHIFT0,
    CONST_SHIFT63,
    CONST_SUM_SAT,
    CONST_MULT_EXTREME,
    CONST_NEGATIVE,
    CONST_KINDS
  } const_kind_e;

  // DUT SIGNALS
  logic                            clk;
  /* verilator lint_off SYNCASYNCNET */  // the monitors sample reset as data
  logic                            rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                            mac_vld;
  logic                            mac_first;
  logic                            mac_last;
  logic [               TAG_W-1:0] mac_tag;
  logic [          LANE_VEC_W-1:0] mac_act;
  logic [          GQ_SLICE_W-1:0] mac_wt;
  logic                            mc_vld;
  logic [               TAG_W-1:0] mc_tag;
  logic [       N_CH*GQ_ACC_W-1:0] mc_acc;
  logic                            rq_csel;
  logic [       N_CH*GQ_ACC_W-1:0] bias;
  logic [      N_CH*GQ_MULT_W-1:0] mult;
  logic [    N_CH*GQ_QSHIFT_W-1:0] shift;
  logic                            rq_vld;
  logic [               TAG_W-1:0] rq_tag;
  logic [                     1:0] rq_grp;
  logic                            rq_last;
  logic [GQ_RQ_LANES*GQ_ACT_W-1:0] rq_data;
  logic [       N_CH*GQ_ACT_W-1:0] hw;
  logic [            GQ_ACC_W-1:0] hbias;
  logic [           GQ_MULT_W-1:0] hmult;
  logic [         GQ_QSHIFT_W-1:0] hshift;
  logic                            hd_vld;
  logic [               CAV_W-1:0] hd_cav;
  logic [          GQ_SCORE_W-1:0] hd_score;

  // DUTS
  gq_mac_array #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .mac_vld  (mac_vld),
      .mac_first(mac_first),
      .mac_last (mac_last),
      .mac_tag  (mac_tag),
      .mac_act  (mac_act),
      .mac_wt   (mac_wt),
      .mc_vld   (mc_vld),
      .mc_tag   (mc_tag),
      .mc_acc   (mc_acc)
  );

  gq_requant #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_requant (
      .clk    (clk),
      .rst_n  (rst_n),
      .acc_vld(mc_vld),
      .acc_tag(mc_tag),
      .acc    (mc_acc),
      .rq_csel(rq_csel),
      .bias   (bias),
      .mult   (mult),
      .shift  (shift),
      .rq_vld (rq_vld),
      .rq_tag (rq_tag),
      .rq_grp (rq_grp),
      .rq_last(rq_last),
      .rq_data(rq_data)
  );

  gq_head #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .rq_vld  (rq_vld),
      .rq_tag  (rq_tag),
      .rq_grp  (rq_grp),
      .rq_last (rq_last),
      .rq_data (rq_data),
      .hw      (hw),
      .hbias   (hbias),
      .hmult   (hmult),
      .hshift  (hshift),
      .hd_vld  (hd_vld),
      .hd_cav  (hd_cav),
      .hd_score(hd_score)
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

  // CONSTANT HALVES
  // The two halves stand in for the weight register set, and rq_csel picks
  // one combinationally as the real set does.
  logic [   N_CH*GQ_ACC_W-1:0] half_bias [2];
  logic [  N_CH*GQ_MULT_W-1:0] half_mult [2];
  logic [N_CH*GQ_QSHIFT_W-1:0] half_shift[2];

  assign bias  = half_bias[rq_csel];
  assign mult  = half_mult[rq_csel];
  assign shift = half_shift[rq_csel];

  // LAYER AND HEAD CONSTANTS
  int layer_bias[GQ_MAX_LAYERS][N_CH];
  int layer_mult[GQ_MAX_LAYERS][N_CH];
  int layer_shift[GQ_MAX_LAYERS][N_CH];
  int head_weight[N_CH];
  int head_bias;
  int head_mult;
  int head_shift;

  // PASS STIMULUS
  int pass_act[SLICE_MAX][N_LANE];
  int pass_wt[SLICE_MAX][N_CH][N_LANE];
  longint pass_acc[N_CH];
  int pass_y[N_CH];

  // EXPECTED RESULTS
  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    longint acc[N_CH];
  } mc_exp_t;

  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    int grp;
    bit last;
    int y[GQ_RQ_LANES];
    longint acc[GQ_RQ_LANES];
    int bias[GQ_RQ_LANES];
    int mult[GQ_RQ_LANES];
    int shift[GQ_RQ_LANES];
  } rq_exp_t;

  typedef struct {
    int cycle;
    int cav;
    int score;
    longint sum;
    int bias;
    int mult;
    int shift;
  } hd_exp_t;

  mc_exp_t mc_queue[$];
  rq_exp_t rq_queue[$];
  hd_exp_t hd_queue[$];
  int outstanding[2];  // passes not yet captured by the requantizer, per half
  int head_outstanding;
  int last_end;  // cycle of the latest mac_last

  // COVERAGE OF THE STIMULUS
  int seen_tie_even;
  int seen_tie_odd;
  int seen_out_high;
  int seen_out_low;
  int seen_shift0;
  int seen_shift63;
  int seen_sum_high;
  int seen_sum_low;
  int seen_mult_max;
  int seen_mult_min;
  int seen_score_negative;
  int seen_score_low;
  int seen_score_high;
  int seen_back_to_back;
  int seen_resets;
  int checked_vectors;
  int checked_scores;

  function automatic longint sat32(longint value);
    if (value > INT32_MAX) return INT32_MAX;
    if (value < INT32_MIN) return INT32_MIN;
    return value;
  endfunction

  // Classifies one requantization for the coverage counts only. Expected
  // values always come from the reference model.
  task automatic classify(longint acc, int bias_value, int mult_value, int shift_value, bit head);
    longint sum;
    longint product;
    longint remainder;
    longint quotient;

    sum = sat32(acc + longint'(bias_value));
    if (acc + longint'(bias_value) > INT32_MAX) seen_sum_high++;
    if (acc + longint'(bias_value) < INT32_MIN) seen_sum_low++;
    if (mult_value == 32'h7FFF_FFFF) seen_mult_max++;
    if (mult_value == 32'h8000_0000) seen_mult_min++;
    if (shift_value == 0) seen_shift0++;
    if (shift_value == 63) seen_shift63++;
    product  = sum * longint'(mult_value);
    quotient = product >>> shift_value;
    if (shift_value > 0) begin
      remainder = product & ((64'sd1 <<< shift_value) - 1);
      if (remainder == (64'sd1 <<< (shift_value - 1))) begin
        if (quotient[0]) seen_tie_odd++;
        else seen_tie_even++;
      end
    end
    if (quotient > 127) seen_out_high++;
    if (quotient < -129 && head) seen_out_low++;
  endtask

  // RANDOM HELPERS
  function automatic int rand_int8();
    return int'($urandom_range(0, 255)) - 128;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int rand_odd();
    int value;
    value = 2 * rand_range(0, 7) + 1;
    return $urandom_range(0, 1) != 0 ? value : -value;
  endfunction

  // PASS DATA
  task automatic make_pass(int slices, data_kind_e kind);
    for (int s = 0; s < slices; s++) begin
      for (int j = 0; j < N_LANE; j++) begin
        case (kind)
          DATA_NEGATIVE: pass_act[s][j] = rand_range(-128, -1);
          DATA_EXTREME:  pass_act[s][j] = $urandom_range(0, 3) == 0 ? 127 : -128;
          DATA_SMALL:    pass_act[s][j] = rand_range(-2, 2);
          default:       pass_act[s][j] = rand_int8();
        endcase
        for (int o = 0; o < N_CH; o++) begin
          case (kind)
            DATA_NEGATIVE: pass_wt[s][o][j] = rand_range(-128, -1);
            DATA_EXTREME:  pass_wt[s][o][j] = -128;
            DATA_SMALL:    pass_wt[s][o][j] = rand_range(-2, 2);
            default:       pass_wt[s][o][j] = rand_int8();
          endcase
        end
      end
    end
    for (int o = 0; o < N_CH; o++) begin
      pass_acc[o] = 0;
      for (int s = 0; s < slices; s++) begin
        for (int j = 0; j < N_LANE; j++) begin
          pass_acc[o] += longint'(pass_wt[s][o][j]) * longint'(pass_act[s][j]);
        end
      end
    end
  endtask

  // CONSTANTS FOR ONE CHANNEL
  // Target sums are reached through the bias, which is chosen against the
  // accumulator of the pass that the constants are made for.
  task automatic make_constants(const_kind_e kind, longint acc, output int bias_value,
                                output int mult_value, output int shift_value);
    longint target;
    int power;
    int shift_bits;

    target = 0;
    case (kind)
      CONST_WILD: begin
        bias_value  = int'($urandom());
        mult_value  = int'($urandom());
        shift_value = rand_range(0, 63);
      end
      CONST_TIE: begin
        // sum * mult = odd * 2^(shift - 1), a remainder of exactly one half
        shift_value = rand_range(1, 56);
        power = rand_range(shift_value - 1 > 25 ? shift_value - 26 : 0,
                           shift_value - 1 < 30 ? shift_value - 1 : 30);
        shift_bits = shift_value - 1 - power;
        target = longint'(rand_odd()) <<< shift_bits;
        mult_value = $urandom_range(0, 1) != 0 ? (32'sd1 <<< power) : -(32'sd1 <<< power);
        bias_value = int'(target - acc);
      end
      CONST_OUT_SAT: begin
        target = longint'(rand_range(-30000, 30000));
        mult_value = int'($urandom());
        shift_value = rand_range(0, 20);
        bias_value = int'(target - acc);
      end
      CONST_SHIFT0: begin
        target = longint'(rand_range(-140, 140));
        mult_value = rand_range(-1, 1);
        shift_value = 0;
        bias_value = int'(target - acc);
      end
      CONST_SHIFT63: begin
        bias_value  = $urandom_range(0, 1) != 0 ? int'(INT32_MIN) : int'($urandom());
        mult_value  = $urandom_range(0, 1) != 0 ? int'(INT32_MIN) : int'($urandom());
        shift_value = 63;
      end
      CONST_SUM_SAT: begin
        bias_value = acc >= 0 ? int'(INT32_MAX) : int'(INT32_MIN);
        if ($urandom_range(0, 3) == 0) bias_value = int'(INT32_MAX) - 5;
        mult_value  = rand_range(-1000, 1000);
        shift_value = rand_range(24, 40);
      end
      CONST_MULT_EXTREME: begin
        bias_value = rand_range(-100000, 100000);
        if ($urandom_range(0, 3) == 0) bias_value = int'(INT32_MIN);
        mult_value  = $urandom_range(0, 1) != 0 ? int'(INT32_MAX) : int'(INT32_MIN);
        shift_value = rand_range(36, 63);
      end
      CONST_NEGATIVE: begin
        bias_value  = -rand_range(1, 1 << 20);
        mult_value  = -rand_range(1 << 28, int'(INT32_MAX));
        shift_value = rand_range(36, 44);
      end
      default: begin
        bias_value = rand_range(-(1 << 17), 1 << 17);
        mult_value = rand_range(1 << 29, int'(INT32_MAX));
        if ($urandom_range(0, 3) == 0) mult_value = -mult_value;
        shift_value = rand_range(36, 42);
      end
    endcase
  endtask

  task automatic make_layer_constants(int layer, const_kind_e kind);
    for (int o = 0; o < N_CH; o++) begin
      const_kind_e channel_kind;
      channel_kind = kind;
      if (kind == CONST_KINDS) channel_kind = const_kind_e'($urandom_range(0, CONST_KINDS - 1));
      make_constants(channel_kind, pass_acc[o], layer_bias[layer][o], layer_mult[layer][o],
                     layer_shift[layer][o]);
    end
  endtask

  task automatic make_head_constants(const_kind_e kind, longint head_sum);
    for (int o = 0; o < N_CH; o++) head_weight[o] = rand_int8();
    make_constants(kind, head_sum, head_bias, head_mult, head_shift);
    if (kind == CONST_REALISTIC) head_shift = rand_range(28, 34);
  endtask

  // LOADS INTO THE DUT INPUTS
  // A half is rewritten only when no pass of its parity waits for capture,
  // which is the rule the sequencer keeps.
  task automatic load_half(int layer);
    int half;
    half = layer % 2;
    while (outstanding[half] != 0) begin
      @(negedge clk);
      drive_idle();
    end
    for (int o = 0; o < N_CH; o++) begin
      half_bias[half][o*GQ_ACC_W+:GQ_ACC_W] = layer_bias[layer][o];
      half_mult[half][o*GQ_MULT_W+:GQ_MULT_W] = layer_mult[layer][o];
      half_shift[half][o*GQ_QSHIFT_W+:GQ_QSHIFT_W] = layer_shift[layer][o][GQ_QSHIFT_W-1:0];
    end
  endtask

  task automatic load_head();
    while (head_outstanding != 0) begin
      @(negedge clk);
      drive_idle();
    end
    for (int o = 0; o < N_CH; o++) hw[o*GQ_ACT_W+:GQ_ACT_W] = head_weight[o][GQ_ACT_W-1:0];
    hbias  = head_bias;
    hmult  = head_mult;
    hshift = head_shift[GQ_QSHIFT_W-1:0];
  endtask

  // EXPECTED VALUES FROM THE MODEL
  task automatic expect_pass(int layer, int cav, int last_cycle);
    mc_exp_t mc_item;
    longint  head_sum;

    mc_item.cycle = last_cycle + GQ_MC_LATENCY;
    mc_item.tag   = {layer[GQ_LAYER_W-1:0], cav[CAV_W-1:0]};
    for (int o = 0; o < N_CH; o++) begin
      mc_item.acc[o] = pass_acc[o];
      pass_y[o] = dpi_requant(pass_acc[o], layer_bias[layer][o], layer_mult[layer][o],
                              layer_shift[layer][o], 1);
      classify(pass_acc[o], layer_bias[layer][o], layer_mult[layer][o], layer_shift[layer][o],
               1'b0);
    end
    mc_queue.push_back(mc_item);

    for (int g = 0; g < RQ_GROUPS; g++) begin
      rq_exp_t rq_item;
      rq_item.cycle = last_cycle + RQ_DELAY + g;
      rq_item.tag   = mc_item.tag;
      rq_item.grp   = g;
      rq_item.last  = g == RQ_GROUPS - 1;
      for (int k = 0; k < GQ_RQ_LANES; k++) begin
        int o;
        o = g * GQ_RQ_LANES + k;
        rq_item.y[k] = pass_y[o];
        rq_item.acc[k] = pass_acc[o];
        rq_item.bias[k] = layer_bias[layer][o];
        rq_item.mult[k] = layer_mult[layer][o];
        rq_item.shift[k] = layer_shift[layer][o];
      end
      rq_queue.push_back(rq_item);
    end

    if (layer == N_LAYERS - 1) begin
      hd_exp_t hd_item;
      head_sum = 0;
      for (int o = 0; o < N_CH; o++) head_sum += longint'(head_weight[o]) * longint'(pass_y[o]);
      hd_item.cycle = last_cycle + HD_DELAY;
      hd_item.cav   = cav;
      hd_item.sum   = head_sum;
      hd_item.bias  = head_bias;
      hd_item.mult  = head_mult;
      hd_item.shift = head_shift;
      hd_item.score = dpi_requant(head_sum, head_bias, head_mult, head_shift, 0);
      classify(head_sum, head_bias, head_mult, head_shift, 1'b1);
      if (hd_item.score < 0) seen_score_negative++;
      if (hd_item.score == -128) seen_score_low++;
      if (hd_item.score == 127) seen_score_high++;
      hd_queue.push_back(hd_item);
      head_outstanding++;
    end
  endtask

  // Head sum of the pass about to run, for head constants aimed at it.
  function automatic longint head_sum_for(int layer);
    longint head_sum;
    head_sum = 0;
    for (int o = 0; o < N_CH; o++) begin
      head_sum += longint'(head_weight[o]) *
          longint'(dpi_requant(pass_acc[o], layer_bias[layer][o], layer_mult[layer][o],
                               layer_shift[layer][o], 1));
    end
    return head_sum;
  endfunction

  // PASS DRIVER
  // Idle cycles carry random data, first and last marks, which the array
  // must ignore while mac_vld is low.
  task automatic drive_idle();
    mac_vld   = 1'b0;
    mac_first = 1'($urandom_range(0, 1));
    mac_last  = 1'($urandom_range(0, 1));
    mac_tag   = TAG_W'($urandom());
    for (int j = 0; j < N_LANE; j++) mac_act[j*GQ_ACT_W+:GQ_ACT_W] = GQ_ACT_W'($urandom());
    for (int b = 0; b < GQ_MAC_N; b++) mac_wt[b*GQ_ACT_W+:GQ_ACT_W] = GQ_ACT_W'($urandom());
  endtask

  // Runs one pass. A reset_slice of 0 or more asserts reset in that slice
  // instead of finishing the pass.
  task automatic drive_pass(int layer, int cav, int slices, int gap, int reset_slice);
    for (int s = 0; s < slices; s++) begin
      @(negedge clk);
      if (s == reset_slice) begin
        apply_reset();
        return;
      end

      // Requantizer input spacing
      while (s == 0 && cycle + slices - 1 - last_end < RQ_GROUPS) begin
        drive_idle();
        @(negedge clk);
      end

      mac_vld   = 1'b1;
      mac_first = s == 0;
      mac_last  = s == slices - 1;
      mac_tag   = {layer[GQ_LAYER_W-1:0], cav[CAV_W-1:0]};
      for (int j = 0; j < N_LANE; j++) begin
        mac_act[j*GQ_ACT_W+:GQ_ACT_W] = pass_act[s][j][GQ_ACT_W-1:0];
        for (int o = 0; o < N_CH; o++) begin
          mac_wt[(o*N_LANE+j)*GQ_ACT_W+:GQ_ACT_W] = pass_wt[s][o][j][GQ_ACT_W-1:0];
        end
      end
      if (s == 0 && cycle == last_end + 1) seen_back_to_back++;
      if (s == slices - 1) begin
        expect_pass(layer, cav, cycle);
        outstanding[layer%2]++;
        last_end = cycle;
      end
    end

    repeat (gap) begin
      @(negedge clk);
      drive_idle();
    end
  endtask

  task automatic apply_reset();
    drive_idle();
    rst_n = 1'b0;
    mc_queue.delete();
    rq_queue.delete();
    hd_queue.delete();
    outstanding[0] = 0;
    outstanding[1] = 0;
    head_outstanding = 0;
    last_end = -RQ_GROUPS;
    seen_resets++;
    repeat (3) begin
      @(negedge clk);
      drive_idle();
    end
    rst_n = 1'b1;
  endtask

  function automatic int slices_of(int layer);
    return layer == 0 ? SLICES_L0 : SLICES_LN;
  endfunction

  // MONITORS
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (mc_vld) begin
        mc_exp_t item;
        if (mc_queue.size() == 0) $fatal(1, "mc_vld at cycle %0d with no pass", cycle);
        item = mc_queue.pop_front();
        if (item.cycle != cycle || item.tag != mc_tag) begin
          $fatal(1, "mc_vld at cycle %0d tag %0h, expected cycle %0d tag %0h", cycle, mc_tag,
                 item.cycle, item.tag);
        end
        for (int o = 0; o < N_CH; o++) begin
          if (mc_acc[o*GQ_ACC_W+:GQ_ACC_W] != item.acc[o][GQ_ACC_W-1:0]) begin
            $fatal(1, "tag %0h row %0d: accumulator expected %0d seen %0d", item.tag, o,
                   item.acc[o], $signed(mc_acc[o*GQ_ACC_W+:GQ_ACC_W]));
          end
        end
        outstanding[mc_tag[CAV_W]]--;
      end

      if (rq_vld) begin
        rq_exp_t item;
        if (rq_queue.size() == 0) $fatal(1, "rq_vld at cycle %0d with no vector", cycle);
        item = rq_queue.pop_front();
        if (item.cycle != cycle || item.tag != rq_tag || item.grp != int'(rq_grp) ||
            item.last != rq_last) begin
          $fatal(
              1,
              "rq_vld at cycle %0d tag %0h grp %0d last %0b, expected cycle %0d tag %0h grp %0d last %0b",
              cycle, rq_tag, rq_grp, rq_last, item.cycle, item.tag, item.grp, item.last);
        end
        for (int k = 0; k < GQ_RQ_LANES; k++) begin
          if (rq_data[k*GQ_ACT_W+:GQ_ACT_W] != item.y[k][GQ_ACT_W-1:0]) begin
            $fatal(1,
                   "tag %0h channel %0d: acc %0d bias %0d mult %0d shift %0d expected %0d seen %0d",
                   item.tag, item.grp * GQ_RQ_LANES + k, item.acc[k], item.bias[k], item.mult[k],
                   item.shift[k], item.y[k], $signed(rq_data[k*GQ_ACT_W+:GQ_ACT_W]));
          end
        end
        if (item.last) checked_vectors++;
      end

      if (hd_vld) begin
        hd_exp_t item;
        if (hd_queue.size() == 0) $fatal(1, "hd_vld at cycle %0d with no head pass", cycle);
        item = hd_queue.pop_front();
        if (item.cycle != cycle || item.cav != int'(hd_cav) || item.score != int'($signed(
                hd_score
            ))) begin
          $fatal(
              1,
              "score at cycle %0d cavity %0d: sum %0d hbias %0d hmult %0d hshift %0d expected %0d at cycle %0d cavity %0d, seen %0d",
              cycle, hd_cav, item.sum, item.bias, item.mult, item.shift, item.score, item.cycle,
              item.cav, $signed(hd_score));
        end
        head_outstanding--;
        checked_scores++;
      end

      if (mc_queue.size() != 0 && mc_queue[0].cycle < cycle) begin
        $fatal(1, "accumulator of tag %0h missing at cycle %0d", mc_queue[0].tag,
               mc_queue[0].cycle);
      end
      if (rq_queue.size() != 0 && rq_queue[0].cycle < cycle) begin
        $fatal(1, "group %0d of tag %0h missing at cycle %0d", rq_queue[0].grp, rq_queue[0].tag,
               rq_queue[0].cycle);
      end
      if (hd_queue.size() != 0 && hd_queue[0].cycle < cycle) begin
        $fatal(1, "score of cavity %0d missing at cycle %0d", hd_queue[0].cav, hd_queue[0].cycle);
      end
    end
  end

  // EPISODES
  // A random episode runs every layer over every cavity back to back, as
  // the schedule does.
  task automatic random_episode();
    data_kind_e  kind;
    const_kind_e layer_kind;

    make_head_constants(CONST_REALISTIC, 0);
    load_head();
    for (int layer = 0; layer < N_LAYERS; layer++) begin
      layer_kind = $urandom_range(0, 4) == 0 ? CONST_KINDS : CONST_REALISTIC;
      make_pass(slices_of(layer), DATA_RANDOM);
      make_layer_constants(layer, layer_kind);
      load_half(layer);
      for (int cav = 0; cav < N_CAV; cav++) begin
        kind = data_kind_e'($urandom_range(0, 7) == 0 ? $urandom_range(1, 3) : 0);
        make_pass(slices_of(layer), kind);
        drive_pass(layer, cav, slices_of(layer), $urandom_range(0, 3) == 0 ? rand_range(1, 3) : 0,
                   -1);
      end
    end
  endtask

  // A directed episode runs one pass a layer with every channel's constants
  // aimed at a corner of the arithmetic, and head constants aimed likewise.
  task automatic directed_episode(const_kind_e kind);
    data_kind_e data_kind;
    int cav;

    for (int layer = 0; layer < N_LAYERS; layer++) begin
      data_kind = data_kind_e'($urandom_range(0, 3));
      cav = rand_range(0, N_CAV - 1);
      make_pass(slices_of(layer), data_kind);
      make_layer_constants(layer, kind);
      load_half(layer);
      if (layer == N_LAYERS - 1) begin
        const_kind_e head_kind;
        head_kind = kind == CONST_KINDS ? const_kind_e'($urandom_range(0, CONST_KINDS - 1)) : kind;
        for (int o = 0; o < N_CH; o++) head_weight[o] = rand_int8();
        make_constants(head_kind, head_sum_for(layer), head_bias, head_mult, head_shift);
        load_head();
      end
      drive_pass(layer, cav, slices_of(layer), $urandom_range(0, 1) != 0 ? 0 : rand_range(1, 4),
                 -1);
    end
  endtask

  // A reset episode starts passes and resets in the middle of one, then
  // starts a pass in the first cycle after reset.
  task automatic reset_episode();
    int layer;
    for (int pass = 0; pass < 3; pass++) begin
      layer = rand_range(0, N_LAYERS - 1);
      make_pass(slices_of(layer), DATA_RANDOM);
      make_layer_constants(layer, CONST_REALISTIC);
      load_half(layer);
      drive_pass(layer, rand_range(0, N_CAV - 1), slices_of(layer), 0, -1);
    end
    layer = N_LAYERS - 1;
    make_pass(slices_of(layer), DATA_RANDOM);
    drive_pass(layer, 0, slices_of(layer), 0, rand_range(0, slices_of(layer) - 1));
  endtask

  // MAIN SEQUENCE
  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    outstanding[0] = 0;
    outstanding[1] = 0;
    head_outstanding = 0;
    last_end = -RQ_GROUPS;
    half_bias[0] = '0;
    half_bias[1] = '0;
    half_mult[0] = '0;
    half_mult[1] = '0;
    half_shift[0] = '0;
    half_shift[1] = '0;
    hw = '0;
    hbias = '0;
    hmult = '0;
    hshift = '0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int episode = 0; episode < RANDOM_EPISODES; episode++) begin
      random_episode();
      if (episode < RESET_EPISODES) reset_episode();
    end
    for (int episode = 0; episode < DIRECTED_EPISODES; episode++) begin
      directed_episode(const_kind_e'(episode % (CONST_KINDS + 1)));
    end
    for (int episode = 0; episode < RANDOM_EPISODES / 2; episode++) random_episode();

    repeat (HD_DELAY + 4) begin
      @(negedge clk);
      drive_idle();
    end

    if (mc_queue.size() != 0 || rq_queue.size() != 0 || hd_queue.size() != 0) begin
      $fatal(1, "results left over: %0d accumulators, %0d groups, %0d scores", mc_queue.size(),
             rq_queue.size(), hd_queue.size());
    end

    $display("vectors %0d scores %0d resets %0d back-to-back passes %0d", checked_vectors,
             checked_scores, seen_resets, seen_back_to_back);
    $display("ties even %0d odd %0d, shift 0 %0d 63 %0d, sum saturated high %0d low %0d",
             seen_tie_even, seen_tie_odd, seen_shift0, seen_shift63, seen_sum_high, seen_sum_low);
    $display("mult max %0d min %0d, output above 127 %0d, head below -128 %0d", seen_mult_max,
             seen_mult_min, seen_out_high, seen_out_low);
    $display("scores negative %0d at -128 %0d at 127 %0d", seen_score_negative, seen_score_low,
             seen_score_high);

    if (seen_tie_even == 0 || seen_tie_odd == 0 || seen_shift0 == 0 || seen_shift63 == 0 ||
        seen_sum_high == 0 || seen_sum_low == 0 || seen_mult_max == 0 || seen_mult_min == 0 ||
        seen_out_high == 0 || seen_out_low == 0 || seen_score_negative == 0 ||
        seen_score_low == 0 || seen_score_high == 0 || seen_back_to_back == 0 || seen_resets == 0 ||
        checked_scores == 0) begin
      $fatal(1, "a stimulus class was never reached");
    end

    $display("PASS mac%0d", N_CH);
    $finish;
  end

endmodule
