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
