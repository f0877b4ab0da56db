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

# One copy of a voted bank command register upset, each case run alone
UNIT_TESTS += regs_seu_issued
regs_seu_issued_TOP    := tb_gq_regs
regs_seu_issued_FILES  := $(REGS_FILES)
regs_seu_issued_CFILES := $(REGS_CFILES)
regs_seu_issued_VFLAGS := -Idv/model -GUPSET=\"issued\" -GTEST_NAME=\"regs_seu_issued\"
UNIT_TESTS += regs_seu_command
regs_seu_command_TOP    := tb_gq_regs
regs_seu_command_FILES  := $(REGS_FILES)
regs_seu_command_CFILES := $(REGS_CFILES)
regs_seu_command_VFLAGS := -Idv/model -GUPSET=\"command\" -GTEST_NAME=\"regs_seu_command\"

# The register file and the weight store together, with one copy of the voted request flag
# or of an answer flag upset in commands
PORT_FILES := rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/prim/gq_ram_sp.v rtl/prim/gq_secded_enc.v rtl/prim/gq_secded_dec.v rtl/prim/gq_crc32.v \
  rtl/regs/gq_regs_cfg.v rtl/regs/gq_regs_cnt.v rtl/regs/gq_regs_bank.v rtl/regs/gq_regs.v \
  rtl/net/gq_wstore_bank.v rtl/net/gq_crc_walk.v rtl/net/gq_wstore.v \
  dv/checkers/gq_apb_chk.sv dv/checkers/gq_secded_dec_chk.sv dv/checkers/gq_wstore_chk.sv \
  dv/unit/regs/tb_gq_port.sv
UNIT_TESTS += regs_port_seu_pend
regs_port_seu_pend_TOP    := tb_gq_port
regs_port_seu_pend_FILES  := $(PORT_FILES)
regs_port_seu_pend_CFILES :=
regs_port_seu_pend_VFLAGS := -Wno-VARHIDDEN -GUPSET=\"pend\" -GTEST_NAME=\"regs_port_seu_pend\"
UNIT_TESTS += regs_port_seu_answer
regs_port_seu_answer_TOP    := tb_gq_port
regs_port_seu_answer_FILES  := $(PORT_FILES)
regs_port_seu_answer_CFILES :=
regs_port_seu_answer_VFLAGS := -Wno-VARHIDDEN -GUPSET=\"answer\" \
  -GTEST_NAME=\"regs_port_seu_answer\"
