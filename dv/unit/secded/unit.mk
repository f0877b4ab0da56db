UNIT_TESTS += secded
secded_TOP    := tb_gq_secded
secded_FILES  := rtl/prim/gq_secded_enc.v rtl/prim/gq_secded_dec.v dv/checkers/gq_secded_dec_chk.sv dv/unit/secded/tb_gq_secded_lane.sv dv/unit/secded/tb_gq_secded.sv
secded_CFILES :=
secded_VFLAGS :=
