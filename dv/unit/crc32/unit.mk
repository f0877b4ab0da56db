UNIT_TESTS += crc32
crc32_TOP    := tb_gq_crc32
crc32_FILES  := rtl/prim/gq_crc32.v dv/unit/crc32/tb_gq_crc32.sv
crc32_CFILES := dv/unit/crc32/tb_crc32_ref.c
crc32_VFLAGS :=
