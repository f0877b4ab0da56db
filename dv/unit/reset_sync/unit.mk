UNIT_TESTS += reset_sync
reset_sync_TOP    := tb_gq_reset_sync
reset_sync_FILES  := rtl/prim/gq_reset_sync.v dv/checkers/gq_reset_sync_chk.sv dv/unit/reset_sync/tb_gq_reset_sync.sv
reset_sync_CFILES :=
reset_sync_VFLAGS :=
