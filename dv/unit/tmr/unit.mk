UNIT_TESTS += tmr
tmr_TOP    := tb_gq_tmr
tmr_FILES  := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  dv/checkers/gq_tmr_chk.sv dv/unit/tmr/tb_gq_tmr.sv
tmr_CFILES :=
# The bound checker samples the reset in disable iff, which lint reports as
# a net used both ways.
tmr_VFLAGS := -Wno-SYNCASYNCNET
