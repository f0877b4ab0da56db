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
  wire [GQ_PHASE_W-1:0] phase_d;
  wire high_d;
  wire [N_CAV-1:0] cav_ok;

  assign phase_d = vt_phase + PHASE_ONE;
  assign high_d  = phase_d < PHASE_HALF;
  assign cav_ok  = cfg_cav_en & ~vt_trip;

  (* keep *) reg [GQ_PHASE_W-1:0] phase_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_r <= {GQ_PHASE_W{1'b0}};
      pmt_cav <= {N_CAV{1'b0}};
      pmt_sum <= 1'b0;
    end else begin
      phase_r <= phase_d;
      pmt_cav <= high_d ? cav_ok : {N_CAV{1'b0}};
      pmt_sum <= high_d && (|cfg_cav_en) && !(|(cfg_cav_en & vt_trip));
    end
  end

  assign pmt_phase = phase_r;

endmodule
