UNIT_TESTS += ram
ram_TOP    := tb_gq_ram_sp
ram_FILES  := rtl/prim/gq_ram_sp.v dv/checkers/gq_ram_sp_chk.sv dv/unit/ram/tb_gq_ram_sp_lane.sv dv/unit/ram/tb_gq_ram_sp.sv
ram_CFILES :=
ram_VFLAGS :=

UNIT_TESTS += ram_macro
ram_macro_TOP    := tb_gq_ram_sp
ram_macro_FILES  := dv/unit/ram/tb_fakeram_models.sv rtl/prim/gq_ram_sp.v dv/checkers/gq_ram_sp_chk.sv dv/unit/ram/tb_gq_ram_sp_lane.sv dv/unit/ram/tb_gq_ram_sp.sv
ram_macro_CFILES :=
ram_macro_VFLAGS := -DSYNTHESIS
