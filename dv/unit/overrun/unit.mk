UNIT_TESTS += overrun
overrun_TOP    := tb_gq_overrun
overrun_FILES  := rtl/ingest/gq_ingest.v rtl/net/gq_seq.v rtl/net/gq_deadline.v rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v \
  rtl/prim/gq_tmr_reg.v rtl/net/gq_refill.v dv/checkers/gq_ingest_chk.sv dv/checkers/gq_deadline_chk.sv \
  dv/checkers/gq_seq_fv_chk.sv dv/unit/overrun/tb_gq_overrun.sv
overrun_CFILES :=
overrun_VFLAGS :=
