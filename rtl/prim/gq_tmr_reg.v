// Triplicated register with voted output and repair every cycle.
module gq_tmr_reg #(
    parameter         W   = 32,
    parameter [W-1:0] RST = {W{1'b0}}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         we,
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  wire [W-1:0] copy_a;
  wire [W-1:0] copy_b;
  wire [W-1:0] copy_c;
  wire [W-1:0] vote;

  // THREE COPIES
  // The copies keep their own hierarchy so that synthesis cannot merge the
  // identical flops into one and reduce the voter to a wire.
  (* keep_hierarchy *)
  gq_tmr_copy #(
      .W  (W),
      .RST(RST)
  ) u_copy_a (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .d    (d),
      .vote (vote),
      .q    (copy_a)
  );

  (* keep_hierarchy *)
  gq_tmr_copy #(
      .W  (W),
      .RST(RST)
  ) u_copy_b (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .d    (d),
      .vote (vote),
      .q    (copy_b)
  );

  (* keep_hierarchy *)
  gq_tmr_copy #(
      .W  (W),
      .RST(RST)
  ) u_copy_c (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .d    (d),
      .vote (vote),
      .q    (copy_c)
  );

  // VOTER
  gq_vote3 #(
      .W(W)
  ) u_vote (
      .a(copy_a),
      .b(copy_b),
      .c(copy_c),
      .y(vote)
  );

  assign q = vote;

endmodule
