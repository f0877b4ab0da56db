// Reset synchronizer with asynchronous assertion and three-flop release.
module gq_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n,
    output wire rst_port_n
);

  localparam STAGES = 3;

  /* verilator lint_off SYNCASYNCNET */  // the last stage drives the block reset
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= {STAGES{1'b0}};
    else sync_q <= {sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_sync_n = sync_q[STAGES-1];

  // PORT READY COPY
  // A twin of the last stage releases in the same cycle and gates only the port
  // ready signals. The block reset is slow until placement buffers it, and its
  // slew would otherwise reach the stream inputs through ready.
  reg port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_q <= 1'b0;
    else port_q <= sync_q[STAGES-2];
  end

  assign rst_port_n = port_q;

endmodule
