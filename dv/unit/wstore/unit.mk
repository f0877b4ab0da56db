# Verilator reports the SECDED functions of the decoder as hiding those of
# the encoder once a bank instantiates two decoders, so VARHIDDEN is off.
UNIT_TESTS += wstore
wstore_TOP    := tb_gq_wstore
wstore_FILES  := rtl/prim/gq_ram_sp.v rtl/prim/gq_secded_enc.v rtl/prim/gq_secded_dec.v \
  rtl/prim/gq_crc32.v rtl/prim/gq_vote3.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_tmr_reg.v \
  rtl/net/gq_wstore_bank.v rtl/net/gq_crc_walk.v rtl/net/gq_wstore.v \
  dv/checkers/gq_secded_dec_chk.sv dv/checkers/gq_wstore_chk.sv dv/unit/wstore/tb_gq_wstore.sv
wstore_CFILES :=
wstore_VFLAGS := -Wno-VARHIDDEN

# The large build's image of 389 rows is the largest. A walk reads only with
# the scrubber, so it can wait most of a scrub pass for row 0 and then takes
# the scrubber's pace. The tick and restart cases take the checker's walk bound
# of two ticks. The specification leaves the length of a walk free.
UNIT_TESTS += wstore_large
wstore_large_TOP    := tb_gq_wstore
wstore_large_FILES  := $(wstore_FILES)
wstore_large_CFILES :=
wstore_large_VFLAGS := $(wstore_VFLAGS) -GN_CAV=8 -GN_CH=32 -GN_LAYERS=8 -GTEST_NAME=\"wstore_large\"

# The close-trigger case at every SKEW_LIMIT: the reset value, steps of 100,
# the smallest value that runs the first two evaluations back to back and the
# tick, with a third evaluation on time behind them.
UNIT_TESTS += wstore_skew
wstore_skew_TOP    := tb_gq_wstore
wstore_skew_FILES  := $(wstore_FILES)
wstore_skew_CFILES :=
wstore_skew_VFLAGS := $(wstore_VFLAGS) -GSKEW_SWEEP=1 -GTEST_NAME=\"wstore_skew\"

UNIT_TESTS += wstore_large_skew
wstore_large_skew_TOP    := tb_gq_wstore
wstore_large_skew_FILES  := $(wstore_FILES)
wstore_large_skew_CFILES :=
wstore_large_skew_VFLAGS := $(wstore_VFLAGS) -GN_CAV=8 -GN_CH=32 -GN_LAYERS=8 -GSKEW_SWEEP=1 \
  -GTEST_NAME=\"wstore_large_skew\"

# The c5_32_5 build loads the most rows for the length of its evaluation
# (230 rows every 371 cycles back to back).
UNIT_TESTS += wstore_c5_32_5_skew
wstore_c5_32_5_skew_TOP    := tb_gq_wstore
wstore_c5_32_5_skew_FILES  := $(wstore_FILES)
wstore_c5_32_5_skew_CFILES :=
wstore_c5_32_5_skew_VFLAGS := $(wstore_VFLAGS) -GN_CAV=5 -GN_CH=32 -GN_LAYERS=5 -GSKEW_SWEEP=1 \
  -GTEST_NAME=\"wstore_c5_32_5_skew\"

# Single flop upsets, each case run alone. The guarded groups of the scrub
# control (hold, buffer, read stages, tracking of bank port writes and the
# host copy) upset each flop of the group, its guard included.
WSTORE_UPSETS := wb init walk hold buffer read tracking host

define wstore_upset
UNIT_TESTS += wstore_seu_$(1)
wstore_seu_$(1)_TOP    := tb_gq_wstore
wstore_seu_$(1)_FILES  := $$(wstore_FILES)
wstore_seu_$(1)_CFILES :=
wstore_seu_$(1)_VFLAGS := $$(wstore_VFLAGS) -GUPSET=\"$(1)\" -GTEST_NAME=\"wstore_seu_$(1)\"
endef
$(foreach upset,$(WSTORE_UPSETS),$(eval $(call wstore_upset,$(upset))))
