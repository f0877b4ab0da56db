UNIT_TESTS += ctrl
ctrl_TOP    := tb_gq_ctrl
ctrl_FILES  := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v rtl/ctrl/gq_arm.v \
  rtl/ctrl/gq_decide.v rtl/ctrl/gq_vote.v rtl/ctrl/gq_permit.v rtl/ctrl/gq_timebase.v \
  rtl/ctrl/gq_trip_fifo.v dv/checkers/gq_arm_chk.sv dv/checkers/gq_decide_chk.sv \
  dv/checkers/gq_permit_chk.sv dv/checkers/gq_trip_fifo_chk.sv dv/checkers/gq_tmr_chk.sv \
  dv/checkers/gq_vote_chk.sv \
  dv/unit/ctrl/tb_gq_ctrl.sv
ctrl_CFILES :=
ctrl_VFLAGS :=
