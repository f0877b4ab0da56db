UNIT_TESTS += tmr
tmr_TOP    := tb_gq_tmr
tmr_FILES  := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v dv/unit/tmr/tb_gq_tmr.sv
tmr_CFILES :=
tmr_VFLAGS :=
