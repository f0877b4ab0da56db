HIST_FILES := rtl/prim/gq_ram_sp.v rtl/prim/gq_secded_enc.v rtl/prim/gq_secded_dec.v \
  rtl/prim/gq_scrub.v \
  rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/net/gq_hist_ring.v rtl/net/gq_hist_ring0.v rtl/net/gq_refill.v rtl/net/gq_hist.v \
  rtl/net/gq_seq.v rtl/net/gq_deadline.v \
  dv/checkers/gq_secded_dec_chk.sv dv/checkers/gq_hist_chk.sv dv/checkers/gq_seq_chk.sv \
  dv/checkers/gq_seq_fv_chk.sv dv/checkers/gq_hist_ring0_chk.sv dv/checkers/gq_scrub_chk.sv \
  dv/checkers/gq_tmr_chk.sv dv/unit/hist/tb_gq_hist.sv

# Verilator reports the SECDED functions of the decoder as hiding those of
# the encoder once several rings instantiate them, so VARHIDDEN is off.
HIST_VFLAGS := -Wno-VARHIDDEN -Idv/unit/hist

UNIT_TESTS += hist
hist_TOP    := tb_gq_hist
hist_FILES  := $(HIST_FILES)
hist_CFILES :=
hist_VFLAGS := $(HIST_VFLAGS)

UNIT_TESTS += hist8
hist8_TOP    := tb_gq_hist
hist8_FILES  := $(HIST_FILES)
hist8_CFILES :=
hist8_VFLAGS := $(HIST_VFLAGS) -GN_LAYERS=8 -GTEST_NAME=\"hist8\"

UNIT_TESTS += hist_small
hist_small_TOP    := tb_gq_hist
hist_small_FILES  := $(HIST_FILES)
hist_small_CFILES :=
hist_small_VFLAGS := $(HIST_VFLAGS) -GN_CAV=1 -GN_CH=16 -GN_LAYERS=4 \
  -GTEST_NAME=\"hist_small\"

# Single flop upsets of the ring memories, each run alone
UNIT_TESTS += hist_seu_init
hist_seu_init_TOP    := tb_gq_hist
hist_seu_init_FILES  := $(HIST_FILES)
hist_seu_init_CFILES :=
hist_seu_init_VFLAGS := $(HIST_VFLAGS) -GUPSET=\"init\" -GTEST_NAME=\"hist_seu_init\"

UNIT_TESTS += hist_seu_init0
hist_seu_init0_TOP    := tb_gq_hist
hist_seu_init0_FILES  := $(HIST_FILES)
hist_seu_init0_CFILES :=
hist_seu_init0_VFLAGS := $(HIST_VFLAGS) -GUPSET=\"init0\" -GTEST_NAME=\"hist_seu_init0\"

UNIT_TESTS += hist_seu_wb
hist_seu_wb_TOP    := tb_gq_hist
hist_seu_wb_FILES  := $(HIST_FILES)
hist_seu_wb_CFILES :=
hist_seu_wb_VFLAGS := $(HIST_VFLAGS) -GUPSET=\"wb\" -GTEST_NAME=\"hist_seu_wb\"

# Single flop upsets of the scrubber guard. The three write-back cases each
# upset one flop of the held write-back, stage runs every read-stage flop of
# the layer 1 ring and stage0 those of a layer-0 slot memory.
HIST_GUARD_CASES := wb_addr wb_code wb_guard stage stage0

define hist_guard_test
UNIT_TESTS += hist_seu_$(1)
hist_seu_$(1)_TOP    := tb_gq_hist
hist_seu_$(1)_FILES  := $$(HIST_FILES)
hist_seu_$(1)_CFILES :=
hist_seu_$(1)_VFLAGS := $$(HIST_VFLAGS) -GUPSET=\"$(1)\" -GTEST_NAME=\"hist_seu_$(1)\"
endef
$(foreach case,$(HIST_GUARD_CASES),$(eval $(call hist_guard_test,$(case))))
