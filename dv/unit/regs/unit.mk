REGS_FILES := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/regs/gq_regs_cfg.v rtl/regs/gq_regs_cnt.v rtl/regs/gq_regs_bank.v rtl/regs/gq_regs.v \
  dv/checkers/gq_apb_chk.sv dv/unit/regs/tb_gq_regs.sv
REGS_CFILES := dv/model/gq_arith.c dv/model/gq_dpi.c dv/model/gq_net.c dv/model/gq_model.c
UNIT_TESTS += regs
regs_TOP    := tb_gq_regs
regs_FILES  := $(REGS_FILES)
regs_CFILES := $(REGS_CFILES)
regs_VFLAGS := -Idv/model
# three cavities leave unused slots in every per-cavity block
UNIT_TESTS += regs_small
regs_small_TOP    := tb_gq_regs
regs_small_FILES  := $(REGS_FILES)
regs_small_CFILES := $(REGS_CFILES)
regs_small_VFLAGS := -Idv/model -GN_CAV=3 -GN_CH=16 -GN_LAYERS=4 -GTEST_NAME=\"regs_small\"
