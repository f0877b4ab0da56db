UNIT_TESTS += outsched
outsched_TOP    := tb_gq_outsched
outsched_FILES  := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/net/gq_outsched.v dv/checkers/gq_tmr_chk.sv dv/checkers/gq_sched_err_chk.sv \
  dv/unit/outsched/tb_gq_outsched.sv
outsched_CFILES :=
# The bound checker samples the reset in disable iff, which lint reports as
# a net used both ways.
outsched_VFLAGS := -Wno-SYNCASYNCNET
