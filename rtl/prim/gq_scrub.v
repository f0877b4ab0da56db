// Scrub pointer and single write-back buffer for one SECDED memory port.
module gq_scrub #(
    parameter K      = 256,
    parameter DEPTH  = 32,
    parameter ADDR_W = $clog2(DEPTH),
    parameter PIPE   = 1               // register stages of the decoder
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        port_free,
    input  wire                        op_wr,
    input  wire [          ADDR_W-1:0] op_addr,
    input  wire                        dec_corr,
    input  wire [               K-1:0] dec_data,
    output wire                        sc_rd,
    output wire                        sc_wr,
    output wire [          ADDR_W-1:0] sc_addr,
    output wire [K+gq_secded_r(K)-1:0] sc_code,
    output wire                        sc_live
);

  `include "gq_secded.vh"

  localparam CODE_W = K + gq_secded_r(K);
  localparam DEPTH_END = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH_END[ADDR_W-1:0];

  reg               sc_wb_q;
  reg  [ADDR_W-1:0] sc_wb_addr_q;
  reg               sc_wb_par_q;
  reg  [CODE_W-1:0] sc_wb_code_q;
  reg  [ADDR_W-1:0] sc_ptr_q;
  wire              sc_wb_ok;
  wire              sc_wb_load;

  // GUARD PARITY
  // Each group of flops that can lead to a write-back carries the even parity
  // of its next state. A group that fails it is taken as empty, so one upset
  // can drop a write-back but never start one.
  assign sc_wb_ok = ^{sc_wb_q, sc_wb_addr_q, sc_wb_par_q} == 1'b0;

  // PORT REQUESTS
  // No read issues while a word is held or being loaded, so the write-back
  // buffer is never overwritten.
  assign sc_wr   = port_free && sc_wb_q && sc_wb_ok;
  assign sc_rd   = port_free && !sc_wb_q && !sc_wb_load;
  assign sc_addr = sc_wb_q ? sc_wb_addr_q : sc_ptr_q;
  assign sc_code = sc_wb_code_q;

  // READ TRACKING
  reg              sc_rd_s1;
  reg [ADDR_W-1:0] sc_addr_s1;
  reg              sc_par_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_rd_s1   <= 1'b0;
      sc_addr_s1 <= {ADDR_W{1'b0}};
      sc_par_s1  <= 1'b0;
    end else begin
      sc_rd_s1   <= sc_rd;
      sc_addr_s1 <= sc_ptr_q;
      sc_par_s1  <= ^{sc_rd, sc_ptr_q};
    end
  end

  wire              sc_rd_dec;
  wire [ADDR_W-1:0] sc_addr_dec;
  wire              sc_dirty_dec;
  wire              sc_ok_dec;

  // Loading a corrected word drops the read still behind the decoder register,
  // and the pointer rewinds to that read.
  generate
    if (PIPE != 0) begin : g_pipe
      reg              sc_rd_s2;
      reg              sc_dirty_s2;
      reg [ADDR_W-1:0] sc_addr_s2;
      reg              sc_par_s2;
      wire             sc_rd_s2_d;
      wire             sc_dirty_s2_d;
      wire             sc_ok_s1;

      assign sc_ok_s1      = ^{sc_rd_s1, sc_addr_s1, sc_par_s1} == 1'b0;
      assign sc_rd_s2_d    = sc_rd_s1 && sc_ok_s1 && !sc_wb_load;
      assign sc_dirty_s2_d = op_wr && op_addr == sc_addr_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sc_rd_s2    <= 1'b0;
          sc_dirty_s2 <= 1'b0;
          sc_addr_s2  <= {ADDR_W{1'b0}};
          sc_par_s2   <= 1'b0;
        end else begin
          sc_rd_s2    <= sc_rd_s2_d;
          sc_dirty_s2 <= sc_dirty_s2_d;
          sc_addr_s2  <= sc_addr_s1;
          sc_par_s2   <= ^{sc_rd_s2_d, sc_dirty_s2_d, sc_addr_s1};
        end
      end

      assign sc_rd_dec    = sc_rd_s2;
      assign sc_addr_dec  = sc_addr_s2;
      assign sc_dirty_dec = sc_dirty_s2;
      assign sc_ok_dec    = ^{sc_rd_s2, sc_dirty_s2, sc_addr_s2, sc_par_s2} == 1'b0;
    end else begin : g_comb
      assign sc_rd_dec    = sc_rd_s1;
      assign sc_addr_dec  = sc_addr_s1;
      assign sc_dirty_dec = 1'b0;
      assign sc_ok_dec    = ^{sc_rd_s1, sc_addr_s1, sc_par_s1} == 1'b0;
    end
  endgenerate

  assign sc_live = sc_rd_dec;

  // WRITE-BACK
  // A functional write to the word after its scrub read cancels the
  // write-back, whether it lands before the decode or while the word waits.
  // The buffer keeps the code word, so an upset of its data is written back
  // as an error that the check bits correct.
  wire [CODE_W-1:0] sc_wb_code;
  reg               sc_wb_d;
  reg  [ADDR_W-1:0] sc_wb_addr_d;

  assign sc_wb_load = sc_rd_dec && sc_ok_dec && dec_corr && !sc_dirty_dec &&
      !(op_wr && op_addr == sc_addr_dec);

  gq_secded_enc #(
      .K(K)
  ) u_enc (
      .data(dec_data),
      .code(sc_wb_code)
  );

  always @* begin
    sc_wb_d      = sc_wb_q;
    sc_wb_addr_d = sc_wb_addr_q;
    if (sc_wb_load) begin
      sc_wb_d      = 1'b1;
      sc_wb_addr_d = sc_addr_dec;
    end else if (!sc_wb_ok || sc_wr || (op_wr && op_addr == sc_wb_addr_q)) begin
      sc_wb_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_wb_q      <= 1'b0;
      sc_wb_addr_q <= {ADDR_W{1'b0}};
      sc_wb_par_q  <= 1'b0;
    end else begin
      sc_wb_q      <= sc_wb_d;
      sc_wb_addr_q <= sc_wb_addr_d;
      sc_wb_par_q  <= ^{sc_wb_d, sc_wb_addr_d};
    end
  end

  always @(posedge clk) begin
    if (sc_wb_load) sc_wb_code_q <= sc_wb_code;
  end

  // SCRUB POINTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_ptr_q <= {ADDR_W{1'b0}};
    end else if (sc_wb_load) begin
      sc_ptr_q <= sc_addr_dec == LAST_ADDR ? {ADDR_W{1'b0}} : sc_addr_dec + 1'b1;
    end else if (sc_rd) begin
      sc_ptr_q <= sc_ptr_q == LAST_ADDR ? {ADDR_W{1'b0}} : sc_ptr_q + 1'b1;
    end
  end

endmodule
