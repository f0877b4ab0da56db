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

# The large build's evaluations are long enough for a trigger held over the init pass to
# wait past the pass and one DEADLINE.
UNIT_TESTS += deadline_large
deadline_large_TOP    := tb_gq_deadline
deadline_large_FILES  := $(deadline_FILES)
deadline_large_CFILES :=
deadline_large_VFLAGS := $(deadline_VFLAGS) -GN_LAYERS=8 -GTEST_NAME=\"deadline_large\"
