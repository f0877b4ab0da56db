MAC_FILES := rtl/net/gq_mac_row.v rtl/net/gq_mac_array.v rtl/net/gq_requant_lane.v \
  rtl/net/gq_requant.v rtl/net/gq_head.v dv/checkers/gq_mac_chk.sv dv/unit/mac/tb_gq_mac.sv
MAC_CFILES := dv/model/gq_arith.c dv/model/gq_dpi.c

UNIT_TESTS += mac32
mac32_TOP    := tb_gq_mac
mac32_FILES  := $(MAC_FILES)
mac32_CFILES := $(MAC_CFILES)
mac32_VFLAGS := -GN_CH=32

UNIT_TESTS += mac16
mac16_TOP    := tb_gq_mac
mac16_FILES  := $(MAC_FILES)
mac16_CFILES := $(MAC_CFILES)
mac16_VFLAGS := -GN_CH=16
