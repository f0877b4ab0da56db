UNIT_TESTS += wregs
wregs_TOP    := tb_gq_wregs
wregs_FILES  := rtl/net/gq_wregs_lane.v rtl/net/gq_wregs_const.v rtl/net/gq_wregs.v dv/checkers/gq_wregs_chk.sv dv/unit/wregs/tb_gq_wregs.sv
wregs_CFILES :=
wregs_VFLAGS :=
