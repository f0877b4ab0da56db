// Reset synchronizer with asynchronous assertion and three-flop release.
module gq_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n,
    output wire rst_port_n
);

  localparam STAGES = 3;

  // The last stage is the reset of the block, so the chain is both flopped
  // and used as an asynchronous reset by design.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= {STAGES{1'b0}};
    else sync_q <= {sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_sync_n = sync_q[STAGES-1];

  // PORT READY COPY
  // A twin of the last stage, loaded from the same middle stage so that it
  // releases in the same cycle, gates the port ready signals alone. The block
  // reset reaches every flop and is slow until placement buffers it, and a
  // ready gate on that net would carry its slew into the stream inputs.
  reg port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_q <= 1'b0;
    else port_q <= sync_q[STAGES-2];
  end

  assign rst_port_n = port_q;

endmodule
