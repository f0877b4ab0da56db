// Timestamp of the latest timing tick and the cycle offset since it.
module gq_timebase (
    clk,
    rst_n,
    tm_time,
    tm_tick,
    tm_stamp,
    tm_offset
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [GQ_OFS_W-1:0] OFS_MAX = {GQ_OFS_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [GQ_TS_W-1:0] tm_time;
  input wire tm_tick;
  output reg [GQ_TS_W-1:0] tm_stamp;
  output reg [GQ_OFS_W-1:0] tm_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_stamp  <= {GQ_TS_W{1'b0}};
      tm_offset <= {GQ_OFS_W{1'b0}};
    end else if (tm_tick) begin
      tm_stamp  <= tm_time;
      tm_offset <= {GQ_OFS_W{1'b0}};
    end else if (tm_offset != OFS_MAX) begin
      tm_offset <= tm_offset + 1'b1;
    end
  end

endmodule
