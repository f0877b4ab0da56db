// Bitwise 2-of-3 majority voter.
module gq_vote3 #(
    parameter W = 1
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    input  wire [W-1:0] c,
    output wire [W-1:0] y
);

  assign y = (a & b) | (a & c) | (b & c);

endmodule
