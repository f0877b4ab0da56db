UNIT_TESTS += overrun
overrun_TOP    := tb_gq_overrun
overrun_FILES  := rtl/ingest/gq_ingest.v rtl/net/gq_seq.v dv/checkers/gq_ingest_chk.sv \
  dv/unit/overrun/tb_gq_overrun.sv
overrun_CFILES :=
overrun_VFLAGS :=
