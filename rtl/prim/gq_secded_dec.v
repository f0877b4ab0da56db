// Hsiao SECDED decoder with optional output register.
module gq_secded_dec #(
    parameter K    = 256,
    parameter PIPE = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // unused when PIPE is 0
    input  wire                        clk,
    input  wire                        rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        in_vld,
    input  wire [K+gq_secded_r(K)-1:0] code,
    output wire                        out_vld,
    output wire [               K-1:0] data,
    output wire                        corr,
    output wire                        uncorr
);

  `include "gq_secded.vh"

  localparam R = gq_secded_r(K);

  // SYNDROME
  /* verilator lint_off UNUSEDSIGNAL */  // data half of the recoded word is not needed
  wire [K+R-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  R-1:0] syndrome;

  gq_secded_enc #(
      .K(K)
  ) u_enc (
      .data(code[K-1:0]),
      .code(recoded)
  );

  assign syndrome = recoded[K+R-1:K] ^ code[K+R-1:K];

  // SYNDROME MATCH
  wire [K-1:0] data_flip;
  wire [R-1:0] check_hit;

  genvar j;
  generate
    for (j = 0; j < K; j = j + 1) begin : g_data_column
      localparam integer COLUMN = gq_secded_column(R, j);
      assign data_flip[j] = syndrome == COLUMN[R-1:0];
    end
    for (j = 0; j < R; j = j + 1) begin : g_check_column
      assign check_hit[j] = syndrome == ({{(R - 1) {1'b0}}, 1'b1} << j);
    end
  endgenerate

  wire [K-1:0] fixed_data;
  wire         single_error;
  wire         any_error;

  assign fixed_data   = code[K-1:0] ^ data_flip;
  assign single_error = |data_flip || |check_hit;
  assign any_error    = |syndrome;

  // OUTPUT STAGE
  generate
    if (PIPE != 0) begin : g_pipe
      reg         vld_q;
      reg         corr_q;
      reg         uncorr_q;
      reg [K-1:0] data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vld_q    <= 1'b0;
          corr_q   <= 1'b0;
          uncorr_q <= 1'b0;
        end else begin
          vld_q    <= in_vld;
          corr_q   <= in_vld && single_error;
          uncorr_q <= in_vld && any_error && !single_error;
        end
      end

      always @(posedge clk) begin
        if (in_vld) data_q <= fixed_data;
      end

      assign out_vld = vld_q;
      assign corr    = corr_q;
      assign uncorr  = uncorr_q;
      assign data    = data_q;
    end else begin : g_comb
      assign out_vld = in_vld;
      assign corr    = in_vld && single_error;
      assign uncorr  = in_vld && any_error && !single_error;
      assign data    = fixed_data;
    end
  endgenerate

endmodule
