# Verilator reports the SECDED functions of the decoder as hiding those of
# the encoder once the three memories instantiate them, so VARHIDDEN is off.
UNIT_TESTS += pm
pm_TOP    := tb_gq_pm
pm_FILES  := rtl/prim/gq_ram_sp.v rtl/prim/gq_secded_enc.v rtl/prim/gq_secded_dec.v \
  rtl/prim/gq_scrub.v rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/pm/gq_pm_mem.v rtl/pm/gq_pm.v rtl/pm/gq_dma.v rtl/regs/gq_regs_cnt.v \
  dv/checkers/gq_secded_dec_chk.sv dv/checkers/gq_scrub_chk.sv dv/checkers/gq_pm_chk.sv \
  dv/checkers/gq_axi_chk.sv dv/unit/pm/tb_gq_pm.sv
pm_CFILES :=
# The reference SECDED code of the upset check is shared with the history testbench.
pm_VFLAGS := -Wno-VARHIDDEN -Idv/unit/hist

# Three cavities leave the upper feature slots of word 1 and all of word 2 unused.
UNIT_TESTS += pm_small
pm_small_TOP    := tb_gq_pm
pm_small_FILES  := $(pm_FILES)
pm_small_CFILES :=
pm_small_VFLAGS := $(pm_VFLAGS) -GN_CAV=3 -GTEST_NAME=\"pm_small\"

# Single flop upset of a record-word memory, run alone
UNIT_TESTS += pm_seu_init
pm_seu_init_TOP    := tb_gq_pm
pm_seu_init_FILES  := $(pm_FILES)
pm_seu_init_CFILES :=
pm_seu_init_VFLAGS := $(pm_VFLAGS) -GUPSET=\"init\" -GTEST_NAME=\"pm_seu_init\"

# One copy of the voted freeze and count register upset, and stray read returns between
# drains, each run alone
UNIT_TESTS += pm_seu_frozen pm_seu_count pm_seu_stray
pm_seu_frozen_TOP    := tb_gq_pm
pm_seu_frozen_FILES  := $(pm_FILES)
pm_seu_frozen_CFILES :=
pm_seu_frozen_VFLAGS := $(pm_VFLAGS) -GUPSET=\"frozen\" -GTEST_NAME=\"pm_seu_frozen\"
pm_seu_count_TOP     := tb_gq_pm
pm_seu_count_FILES   := $(pm_FILES)
pm_seu_count_CFILES  :=
pm_seu_count_VFLAGS  := $(pm_VFLAGS) -GUPSET=\"count\" -GTEST_NAME=\"pm_seu_count\"
pm_seu_stray_TOP     := tb_gq_pm
pm_seu_stray_FILES   := $(pm_FILES)
pm_seu_stray_CFILES  :=
pm_seu_stray_VFLAGS  := $(pm_VFLAGS) -GUPSET=\"stray\" -GTEST_NAME=\"pm_seu_stray\"

# Single flop upset of the scrubber's held write-back address, run alone
UNIT_TESTS += pm_seu_wb_addr
pm_seu_wb_addr_TOP    := tb_gq_pm
pm_seu_wb_addr_FILES  := $(pm_FILES)
pm_seu_wb_addr_CFILES :=
pm_seu_wb_addr_VFLAGS := $(pm_VFLAGS) -GUPSET=\"wb_addr\" -GTEST_NAME=\"pm_seu_wb_addr\"
