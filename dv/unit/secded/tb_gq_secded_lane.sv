module tb_gq_secded_lane #(
    parameter int K    = 64,
    parameter int PIPE = 0,
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  `include "gq_secded.vh"

  localparam int MAX_R = 16;
  localparam int DOUBLE_PAIRS = 400;

  // REFERENCE CODE SIZE
  // Counts odd-weight vectors of weight 3 or more by enumeration.
  function automatic int ref_check_bits(int k);
    for (int r = 2; r < MAX_R; r++) begin
      int count = 0;
      for (int value = 0; value < (1 << r); value++) begin
        if ($countones(value) >= 3 && $countones(value) % 2 == 1) count++;
      end
      if (count >= k) return r;
    end
    return -1;
  endfunction

  localparam int R = gq_secded_r(K);
  localparam int N = K + R;

  logic [K-1:0] enc_data;
  logic [N-1:0] enc_code;
  logic         dec_in_vld;
  logic [N-1:0] dec_code;
  logic         dec_out_vld;
  logic [K-1:0] dec_data;
  logic         dec_corr;
  logic         dec_uncorr;

  gq_secded_enc #(
      .K(K)
  ) dut_enc (
      .data(enc_data),
      .code(enc_code)
  );

  gq_secded_dec #(
      .K   (K),
      .PIPE(PIPE)
  ) dut_dec (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_vld (dec_in_vld),
      .code   (dec_code),
      .out_vld(dec_out_vld),
      .data   (dec_data),
      .corr   (dec_corr),
      .uncorr (dec_uncorr)
  );

  // Reference columns: every value in turn, sorted into weight buckets
  logic [MAX_R-1:0] column[K];

  function automatic void build_columns();
    int filled = 0;
    for (int weight = 3; weight <= R; weight += 2) begin
      for (int value = 0; value < (1 << R); value++) begin
        if ($countones(value) == weight && filled < K) begin
          column[filled] = MAX_R'(value);
          filled++;
        end
      end
    end
    if (filled != K) $fatal(1, "K=%0d: only %0d reference columns", K, filled);
  endfunction

  function automatic logic [R-1:0] ref_check(logic [K-1:0] value);
    logic [MAX_R-1:0] check = '0;
    for (int j = 0; j < K; j++) if (value[j]) check ^= column[j];
    return check[R-1:0];
  endfunction

  function automatic logic [K-1:0] random_data();
    logic [K-1:0] value;
    for (int i = 0; i < K; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // Encodes through the DUT and checks it against the reference
  task automatic encode(input logic [K-1:0] value, output logic [N-1:0] code);
    enc_data = value;
    #1;
    if (enc_code !== {ref_check(value), value})
      $fatal(
          1,
          "K=%0d encoder: data %h gives %h, expected %h",
          K,
          value,
          enc_code,
          {
            ref_check(value), value
          }
      );
    code = enc_code;
  endtask

  // Applies one codeword and returns the decoder outputs
  task automatic decode(input logic [N-1:0] code, input logic valid, output logic [K-1:0] data,
                        output logic corr, output logic uncorr);
    @(negedge clk);
    dec_in_vld = valid;
    dec_code   = code;
    if (PIPE != 0) @(posedge clk);
    #1;
    if (dec_out_vld !== valid) $fatal(1, "K=%0d PIPE=%0d: out_vld %b", K, PIPE, dec_out_vld);
    data   = dec_data;
    corr   = dec_corr;
    uncorr = dec_uncorr;
    @(negedge clk);
    dec_in_vld = 1'b0;
  endtask

  // Classifies a codeword with the reference syndrome
  function automatic int ref_classify(logic [N-1:0] code);
    logic [R-1:0] syndrome = ref_check(code[K-1:0]) ^ code[N-1:K];
    if (syndrome == '0) return 0;
    for (int j = 0; j < K; j++) if (column[j][R-1:0] == syndrome) return 1;
    if ($onehot(syndrome)) return 1;
    return 2;
  endfunction

  initial begin
    logic [K-1:0] value;
    logic [N-1:0] code;
    logic [N-1:0] bad;
    logic [K-1:0] data;
    logic         corr;
    logic         uncorr;
    int           first;
    int           second;

    void'($urandom(SEED));
    done = 1'b0;
    enc_data = '0;
    dec_in_vld = 1'b0;
    dec_code = '0;

    // Code size and matrix
    if (R != ref_check_bits(K)) $fatal(1, "K=%0d: gq_secded_r gives %0d", K, R);
    if (R != (K == 64 ? 8 : K == 128 ? 9 : 10)) $fatal(1, "K=%0d: R=%0d", K, R);
    build_columns();
    @(posedge rst_n);

    // Encoder and clean words
    for (int i = 0; i < 300; i++) begin
      case (i)
        0: value = '0;
        1: value = '1;
        default: value = (i < 2 + K) ? K'(1) << (i - 2) : random_data();
      endcase
      encode(value, code);
      decode(code, 1'b1, data, corr, uncorr);
      if (data !== value || corr || uncorr)
        $fatal(
            1,
            "K=%0d PIPE=%0d clean word %h: data %h corr %b uncorr %b",
            K,
            PIPE,
            value,
            data,
            corr,
            uncorr
        );
    end

    // Every single-bit error, twice
    for (int pass = 0; pass < 2; pass++) begin
      for (int position = 0; position < N; position++) begin
        encode(random_data(), code);
        bad = code ^ (N'(1) << position);
        if (ref_classify(bad) != 1) $fatal(1, "K=%0d: reference misses bit %0d", K, position);
        decode(bad, 1'b1, data, corr, uncorr);
        if (data !== code[K-1:0] || !corr || uncorr)
          $fatal(
              1,
              "K=%0d PIPE=%0d bit %0d: data %h, expected %h, corr %b uncorr %b",
              K,
              PIPE,
              position,
              data,
              code[K-1:0],
              corr,
              uncorr
          );
      end
    end

    // Random double-bit errors, then every pair that touches check bit 0
    for (int i = 0; i < DOUBLE_PAIRS + N - 1; i++) begin
      if (i < DOUBLE_PAIRS) begin
        first  = $urandom_range(N - 1, 0);
        second = $urandom_range(N - 2, 0);
        if (second >= first) second++;
      end else begin
        first  = K;
        second = i - DOUBLE_PAIRS;
        if (second >= first) second++;
      end
      encode(random_data(), code);
      bad = code ^ (N'(1) << first) ^ (N'(1) << second);
      if (ref_classify(bad) != 2) $fatal(1, "K=%0d: reference corrects a double error", K);
      decode(bad, 1'b1, data, corr, uncorr);
      if (data !== bad[K-1:0] || corr || !uncorr)
        $fatal(
            1,
            "K=%0d PIPE=%0d bits %0d,%0d: data %h corr %b uncorr %b",
            K,
            PIPE,
            first,
            second,
            data,
            corr,
            uncorr
        );
    end

    // Flags stay low without in_vld
    encode(random_data(), code);
    bad = code ^ N'(3);
    decode(bad, 1'b0, data, corr, uncorr);
    if (corr || uncorr) $fatal(1, "K=%0d PIPE=%0d: flags without in_vld", K, PIPE);

    // Back-to-back words through the decoder
    begin
      logic [K-1:0] expected_data[$];
      logic [  1:0] expected_kind[$];
      for (int i = 0; i < 64; i++) begin
        automatic int kind = $urandom_range(2, 0);
        encode(random_data(), code);
        bad = code;
        if (kind >= 1) bad ^= N'(1) << $urandom_range(N - 1, 0);
        if (kind == 2) begin
          first  = $urandom_range(N - 1, 0);
          second = (first + 1 + $urandom_range(N - 2, 0)) % N;
          bad    = code ^ (N'(1) << first) ^ (N'(1) << second);
        end
        expected_data.push_back(kind == 2 ? bad[K-1:0] : code[K-1:0]);
        expected_kind.push_back(2'(kind));
        @(negedge clk);
        dec_in_vld = 1'b1;
        dec_code   = bad;
        if (PIPE != 0) @(posedge clk);
        #1;
        if (!dec_out_vld || dec_data !== expected_data.pop_front() ||
            dec_corr !== (expected_kind[0] == 1) || dec_uncorr !== (expected_kind[0] == 2))
          $fatal(1, "K=%0d PIPE=%0d streaming word %0d", K, PIPE, i);
        void'(expected_kind.pop_front());
      end
      @(negedge clk);
      dec_in_vld = 1'b0;
    end

    done = 1'b1;
  end

endmodule
