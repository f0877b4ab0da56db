// Single-port synchronous RAM wrapper.
module gq_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_BITS = $clog2(DEPTH);
  localparam MACRO_OVERHEAD = 50;  // um2 added per macro
  localparam MACRO_KINDS = 15;

  // FAKERAM TABLE
  // Kinds are numbered in the order of the macro instances below. Footprints
  // are the LEF outline grown by the 2 um placement halo, in um2.
  function integer macro_words(input integer kind);
    case (kind)
      0, 2, 3, 4, 5: macro_words = 256;
      1, 9, 10, 11, 12, 13: macro_words = 64;
      6: macro_words = 128;
      7: macro_words = 2048;
      8: macro_words = 512;
      default: macro_words = 32;
    endcase
  endfunction

  function integer macro_bits(input integer kind);
    case (kind)
      0, 1: macro_bits = 256;
      2: macro_bits = 128;
      3, 6: macro_bits = 64;
      4: macro_bits = 32;
      5: macro_bits = 34;
      7: macro_bits = 39;
      8: macro_bits = 8;
      9: macro_bits = 20;
      10: macro_bits = 21;
      11: macro_bits = 22;
      12: macro_bits = 25;
      13: macro_bits = 28;
      default: macro_bits = 46;
    endcase
  endfunction

  function integer macro_footprint(input integer kind);
    case (kind)
      0: macro_footprint = 3278;
      1: macro_footprint = 1892;
      2: macro_footprint = 1823;
      3: macro_footprint = 953;
      4: macro_footprint = 569;
      5: macro_footprint = 595;
      6: macro_footprint = 530;
      7: macro_footprint = 4151;
      8: macro_footprint = 376;
      9: macro_footprint = 142;
      10: macro_footprint = 145;
      11: macro_footprint = 150;
      12: macro_footprint = 171;
      13: macro_footprint = 186;
      default: macro_footprint = 153;
    endcase
  endfunction

  // TILE SELECTION
  // The shape whose full tiling has the smallest footprint wins. The overhead
  // per macro breaks near-ties toward fewer, larger macros.
  function integer macro_count(input integer kind);
    macro_count = ((DEPTH + macro_words(kind) - 1) / macro_words(kind)) *
        ((WIDTH + macro_bits(kind) - 1) / macro_bits(kind));
  endfunction

  function integer best_kind(input integer kinds);
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = macro_count(0) * (macro_footprint(0) + MACRO_OVERHEAD);
      for (kind = 1; kind < kinds; kind = kind + 1) begin
        cost = macro_count(kind) * (macro_footprint(kind) + MACRO_OVERHEAD);
        if (cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

`ifdef SYNTHESIS
  localparam MAX_FLOP_BITS = 4096;  // largest array left in flops
  localparam USE_MACRO = DEPTH * WIDTH > MAX_FLOP_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      localparam KIND = best_kind(MACRO_KINDS);
      localparam WORDS = macro_words(KIND);
      localparam BITS = macro_bits(KIND);
      localparam WORD_BITS = $clog2(WORDS);
      localparam ROWS = (DEPTH + WORDS - 1) / WORDS;
      localparam COLS = (WIDTH + BITS - 1) / BITS;
      localparam PAD_WIDTH = COLS * BITS;

      // ADDRESS SPLIT
      wire [     WORD_BITS-1:0] word_addr;
      wire [ROWS*PAD_WIDTH-1:0] row_rdata;
      wire [     PAD_WIDTH-1:0] pad_wdata;
      /* verilator lint_off UNUSEDSIGNAL */  // tied-off columns of the last macro
      wire [     PAD_WIDTH-1:0] pad_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [          ROWS-1:0] row_ce;

      if (ADDR_BITS > WORD_BITS) begin : g_rows
        reg [ADDR_BITS-WORD_BITS-1:0] row_q;

        assign word_addr = addr[WORD_BITS-1:0];

        always @(posedge clk) begin
          if (en && !we) row_q <= addr[ADDR_BITS-1:WORD_BITS];
        end

        assign pad_rdata = row_rdata[row_q*PAD_WIDTH+:PAD_WIDTH];
      end else begin : g_one_row
        if (WORD_BITS > ADDR_BITS) begin : g_extend
          assign word_addr = {{(WORD_BITS - ADDR_BITS) {1'b0}}, addr};
        end else begin : g_exact
          assign word_addr = addr;
        end
        assign pad_rdata = row_rdata;
      end

      // UNUSED COLUMNS TIED LOW
      assign pad_wdata[WIDTH-1:0] = wdata;
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign pad_wdata[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
      end

      // MACRO ARRAY
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        if (ROWS > 1) begin : g_select
          assign row_ce[row] = en && addr[ADDR_BITS-1:WORD_BITS] == row;
        end else begin : g_all
          assign row_ce[row] = en;
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == 0) begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 1) begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 2) begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 3) begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 4) begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 5) begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 6) begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 7) begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 8) begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 9) begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 10) begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 11) begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 12) begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else if (KIND == 13) begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end else begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_ce[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (pad_wdata[col*BITS+:BITS]),
                .rd_out (row_rdata[row*PAD_WIDTH+col*BITS+:BITS])
            );
          end
        end
      end

      assign rdata = pad_rdata[WIDTH-1:0];
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) mem[addr] <= wdata;
      end

`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (en && !we) rdata_q <= mem[addr];
      end
`else
      // Scramble read data after a write or an idle cycle, so that a caller
      // relying on the output holding fails in simulation.
      reg read_q;

      always @(posedge clk) begin
        read_q <= en && !we;
        if (en && !we) rdata_q <= mem[addr];
        else if (read_q) rdata_q <= tb_noise(WIDTH);
      end
`endif

      assign rdata = rdata_q;
    end
  endgenerate

`ifndef SYNTHESIS
  // TESTBENCH ACCESS
  function [WIDTH-1:0] tb_noise(input integer bits);
    integer i;
    reg [31:0] word;
    begin
      tb_noise = {WIDTH{1'b0}};
      word = 32'd0;
      for (i = 0; i < bits; i = i + 1) begin
        if (i[4:0] == 5'd0) word = $random;
        tb_noise[i] = word[i[4:0]];
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // integer arguments are wider than the index
  task tb_flip(input integer address, input integer bitpos);
    begin
      g_array.mem[address][bitpos] = ~g_array.mem[address][bitpos];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
