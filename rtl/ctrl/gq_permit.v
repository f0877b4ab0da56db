// One copy of the permit phase counter and the toggling permit flops.
module gq_permit (
    clk,
    rst_n,
    vt_trip,
    vt_phase,
    cfg_cav_en,
    pmt_phase,
    pmt_cav,
    pmt_sum
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [GQ_PHASE_W-1:0] PHASE_ONE = {{(GQ_PHASE_W - 1) {1'b0}}, 1'b1};
  localparam [GQ_PHASE_W-1:0] PHASE_HALF = GQ_PERMIT_HALF;

  input wire clk;
  input wire rst_n;
  input wire [N_CAV-1:0] vt_trip;
  input wire [GQ_PHASE_W-1:0] vt_phase;
  input wire [N_CAV-1:0] cfg_cav_en;
  output wire [GQ_PHASE_W-1:0] pmt_phase;
  output reg [N_CAV-1:0] pmt_cav;
  output reg pmt_sum;

  // NEXT PHASE
  // The permit flops load the level of the next phase, so a pin is high while
  // the voted counter is in the high half.
  wire [GQ_PHASE_W-1:0] pmt_phase_d;
  wire pmt_high_d;
  wire [N_CAV-1:0] pmt_cav_ok;

  assign pmt_phase_d = vt_phase + PHASE_ONE;
  assign pmt_high_d  = pmt_phase_d < PHASE_HALF;
  assign pmt_cav_ok  = cfg_cav_en & ~vt_trip;

  (* keep *) reg [GQ_PHASE_W-1:0] pmt_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmt_phase_q <= {GQ_PHASE_W{1'b0}};
      pmt_cav     <= {N_CAV{1'b0}};
      pmt_sum     <= 1'b0;
    end else begin
      pmt_phase_q <= pmt_phase_d;
      pmt_cav     <= pmt_high_d ? pmt_cav_ok : {N_CAV{1'b0}};
      pmt_sum     <= pmt_high_d && (|cfg_cav_en) && !(|(cfg_cav_en & vt_trip));
    end
  end

  assign pmt_phase = pmt_phase_q;

endmodule
