UNIT_TESTS += deadline
deadline_TOP    := tb_gq_deadline
deadline_FILES  := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/net/gq_seq.v rtl/net/gq_deadline.v dv/checkers/gq_tmr_chk.sv dv/checkers/gq_seq_fv_chk.sv \
  dv/checkers/gq_deadline_chk.sv \
  dv/unit/deadline/tb_gq_deadline.sv
deadline_CFILES :=
# The bound checker samples the reset in disable iff, which lint reports as
# a net used both ways.
deadline_VFLAGS := -Wno-SYNCASYNCNET
