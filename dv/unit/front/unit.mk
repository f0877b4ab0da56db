UNIT_TESTS += front
front_TOP    := tb_gq_front
front_FILES  := rtl/ingest/gq_ingest.v rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v \
  rtl/prim/gq_tmr_reg.v rtl/feature/gq_cordic.v rtl/feature/gq_sample_calc.v \
  rtl/feature/gq_decimate.v rtl/feature/gq_featmap.v rtl/feature/gq_feature.v \
  rtl/feature/gq_backstop.v dv/checkers/gq_ingest_chk.sv dv/checkers/gq_feature_chk.sv \
  dv/unit/front/tb_gq_front.sv
front_CFILES := dv/model/gq_arith.c dv/model/gq_dpi.c dv/model/gq_net.c dv/model/gq_model.c
front_VFLAGS := -Idv/model
