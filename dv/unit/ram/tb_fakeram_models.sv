/* verilator lint_off DECLFILENAME */  // one file holds a model for every macro

// Read data is scrambled on cycles without ce_in so that the wrapper's row
// select is checked, as the macros give no hold guarantee.
`define TB_FAKERAM(NAME, WORDS, BITS) \
module NAME ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(WORDS)-1:0] addr_in, \
    input  logic [          BITS-1:0] wd_in, \
    output logic [          BITS-1:0] rd_out \
); \
  logic [BITS-1:0] mem[WORDS]; \
  always_ff @(posedge clk) begin \
    if (ce_in) begin \
      if (we_in) mem[addr_in] <= wd_in; \
      rd_out <= mem[addr_in]; \
    end else begin \
      for (int i = 0; i < BITS; i++) rd_out[i] <= 1'($urandom()); \
    end \
  end \
endmodule

`TB_FAKERAM(fakeram7_256x256, 256, 256)
`TB_FAKERAM(fakeram7_64x256, 64, 256)
`TB_FAKERAM(fakeram_256x128, 256, 128)
`TB_FAKERAM(fakeram_256x64, 256, 64)
`TB_FAKERAM(fakeram7_256x32, 256, 32)
`TB_FAKERAM(fakeram7_256x34, 256, 34)
`TB_FAKERAM(fakeram7_128x64, 128, 64)
`TB_FAKERAM(fakeram7_2048x39, 2048, 39)
`TB_FAKERAM(fakeram_512x8, 512, 8)
`TB_FAKERAM(fakeram_64x20, 64, 20)
`TB_FAKERAM(fakeram7_64x21, 64, 21)
`TB_FAKERAM(fakeram_64x22, 64, 22)
`TB_FAKERAM(fakeram7_64x25, 64, 25)
`TB_FAKERAM(fakeram7_64x28, 64, 28)
`TB_FAKERAM(fakeram_32x46, 32, 46)
