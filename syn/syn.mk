# SYNTHESIS, LAYOUT AND GATE-LEVEL CHECKS
# The flow is started from the repository root because the build files name
# their sources relative to it. Each build gets its own work folder under
# SYN_DIR.
SYN_CORES ?= 2
SYN_DIR ?= build/syn
SYN_BUILD ?= default
SYN_UNIT ?=
PNR_BUILD ?= default
PNR_UNIT ?= gq_mac_row
GL_BUILD ?= small
IVERILOG ?= iverilog
VVP ?= vvp

syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
  GQ_BUILD=$(1) GQ_UNIT=$(or $(2),gq_top) WORK_HOME=$(SYN_DIR)/$(1)$(if $(2),_$(2)) NUM_CORES=$(SYN_CORES)
syn_results = $(SYN_DIR)/$(1)/results/asap7/gq_top_$(1)/base

syn-check-flow:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  || { echo "FLOW_HOME does not name an OpenROAD flow folder" >&2; exit 1; }

# Synthesis, then both corners on the netlist. Negative setup slack or merged
# copies fail the target. SYN_UNIT synthesizes one module alone with the same
# constraints, in the work folder that layout uses for it.
synth: syn-check-flow rtl/gq_top.f
	$(call syn_flow,$(SYN_BUILD),$(SYN_UNIT)) synth
	GQ_STAGE=synth $(call syn_flow,$(SYN_BUILD),$(SYN_UNIT)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_synth run
	@grep -qx 'PASS sta synth' $(SYN_DIR)/$(SYN_BUILD)$(if $(SYN_UNIT),_$(SYN_UNIT))/logs/asap7/$(or $(SYN_UNIT),gq_top)_$(SYN_BUILD)/base/sta_synth.log

# The whole block is far past 40,000 cells in every build, so layout takes
# one unit at a time (the MAC row of the default build unless told).
pnr: syn-check-flow rtl/gq_top.f
	$(call syn_flow,$(PNR_BUILD),$(PNR_UNIT))
	GQ_STAGE=final $(call syn_flow,$(PNR_BUILD),$(PNR_UNIT)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_final run
	@grep -qx 'PASS sta final' $(SYN_DIR)/$(PNR_BUILD)_$(PNR_UNIT)/logs/asap7/$(PNR_UNIT)_$(PNR_BUILD)/base/sta_final.log

# Every unit of the default build in turn, smallest first. Units past 40,000
# cells are laid out as their sub-units (the feature front end, the weight
# store, the MAC array, the requantizer, the history rings, the registers and
# the post-mortem). A unit written module:build is laid out whole at that
# build. The weight register set has no sub-unit, and the activation buffers
# and tap registers of the history unit sit outside its rings, so both take
# the small build. The loop goes on past a failing unit and names every
# failure at the end.
PNR_UNITS ?= gq_reset_sync gq_permit gq_vote gq_timebase gq_arm gq_decide gq_backstop \
  gq_refill gq_crc_walk gq_regs_bank gq_dma gq_regs_cnt gq_requant_lane gq_decimate \
  gq_featmap gq_mac_row gq_hist_ring gq_pm_mem gq_wstore_bank gq_hist_ring0 gq_seq \
  gq_ingest gq_sample_calc gq_head gq_trip_fifo gq_regs_cfg gq_wregs:small gq_hist:small

pnr-all: syn-check-flow rtl/gq_top.f
	@failed=""; \
	for entry in $(PNR_UNITS); do \
	  unit=$${entry%%:*}; build=$${entry#$$unit}; build=$${build#:}; \
	  $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit PNR_BUILD=$${build:-default} \
	    || failed="$$failed $$entry"; \
	done; \
	[ -z "$$failed" ] || { echo "FAIL pnr-all:$$failed"; exit 1; }; \
	echo "PASS pnr-all: $(words $(PNR_UNITS)) units"

# The synthesized netlist starts from unknown state in Icarus.
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# A netlist that is missing is synthesized. One that is present is used as
# it is, so run make synth first after an RTL change.
$(foreach build,$(BUILDS),$(eval $(call syn_results,$(build))/1_2_yosys.v: | syn-check-flow ; \
  $$(call syn_flow,$(build)) synth))

gl-reset: $(call syn_results,$(GL_BUILD))/1_2_yosys.v
	@mkdir -p build/syn/gl_reset_$(GL_BUILD)
	$(IVERILOG) -g2012 -s gl_reset_tb -o build/syn/gl_reset_$(GL_BUILD)/sim \
	  -Pgl_reset_tb.N_CAV=$$(sed -n 's/^-GN_CAV=//p' rtl/build_$(GL_BUILD).f) \
	  $(GL_CELLS) syn/fakeram_models.v $(call syn_results,$(GL_BUILD))/1_2_yosys.v syn/gl_reset_tb.v
	$(VVP) -n build/syn/gl_reset_$(GL_BUILD)/sim | tee build/syn/gl_reset_$(GL_BUILD)/run.log
	@grep -qx 'PASS gl_reset' build/syn/gl_reset_$(GL_BUILD)/run.log

# GATE-LEVEL SMOKE TEST
# Verilator runs the netlist once Yosys has put the Liberty function of every
# cell in its place. The checkers bind to RTL modules and stay out, and so
# does the upset agent, which reaches into the RTL hierarchy. A second
# run flips single copies of voted flops and must leave the permit pins as
# they were, and a control run flips two copies and must change them.
GL_SMOKE_BUILD ?= default
GL_SMOKE_DIR = build/syn/gl_smoke_$(GL_SMOKE_BUILD)
GL_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GL_CELL_LIBS = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GL_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_TT_nldm_*.lib*))
GL_MACRO_LIBS = $(wildcard $(GL_LIB_DIR)/fakeram*.lib)
GL_PARAMS = $(shell sed -n 's/^-G/-G/p' rtl/build_$(GL_SMOKE_BUILD).f)
GL_N_CAV = $(shell sed -n 's/^-GN_CAV=//p' rtl/build_$(GL_SMOKE_BUILD).f)
GL_VFLAGS = --binary --timing --assert --x-initial unique --x-assign unique -CFLAGS -O1 -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -Wno-MULTIDRIVEN $(TOP_VFLAGS) \
  -I$(GL_SMOKE_DIR) -DGL_N_CAV=$(GL_N_CAV) $(GL_PARAMS)
GL_RUN = $(GL_SMOKE_DIR)/Vtb_top $(RUN_FLAGS) +verilator+seed+1 +test=smoke

# The script is one make variable because a backslash-newline inside the
# quoted script reaches Yosys as a command of its own. The netlist marks its
# kept modules keep_hierarchy, which flatten honours, so the marks are
# cleared first and the flop names then carry the whole instance path.
GL_FLATTEN = read_liberty -ignore_miss_func $(GL_CELL_LIBS); read_liberty -lib $(GL_MACRO_LIBS); \
  read_verilog $<; hierarchy -top gq_top; setattr -mod -unset keep_hierarchy; \
  setattr -unset keep_hierarchy; flatten; write_verilog -noattr $@

$(GL_SMOKE_DIR)/gl.v: $(call syn_results,$(GL_SMOKE_BUILD))/1_2_yosys.v
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/flatten.log -p '$(GL_FLATTEN)'

# One flop per target, taken by name from the flattened netlist. A missing
# name leaves a reference without a name, and the build then fails.
$(GL_SMOKE_DIR)/gl_upset_names.vh: $(GL_SMOKE_DIR)/gl.v
	for target in armed_b:'u_armed\.u_copy_b\.' trip_b:'u_decide1\.dc_trip(\[0\])?\$$' \
	    trip_c:'u_decide2\.dc_trip(\[0\])?\$$' phase_b:'u_permit1\.pmt_phase\[0\]\$$'; do \
	  name=$$(grep -m 1 -oE "^ *reg \\\\[^ ]*$${target#*:}[^ ]*\.IQN " $< | sed 's/^ *reg //'); \
	  printf 'task gl_flip_%s;\n  begin\n    old_value = $$root.tb_top.dut.%s;\n' "$${target%%:*}" "$$name"; \
	  printf '    $$root.tb_top.dut.%s = ~old_value;\n  end\nendtask\n' "$$name"; \
	done > $@.part
	mv $@.part $@

$(GL_SMOKE_DIR)/Vtb_top: $(GL_SMOKE_DIR)/gl.v $(GL_SMOKE_DIR)/gl_upset_names.vh $(TOP_RECORDS)
	$(VERILATOR) $(GL_VFLAGS) --top-module tb_top -Mdir $(@D) \
	  $(filter-out dv/checkers/% dv/top/gq_upset_agent.sv,$(TOP_FILES)) syn/gl_upset_agent.sv \
	  $(TOP_CFILES) $< syn/fakeram_models.v syn/gl_upset.sv \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }

gl-smoke: $(GL_SMOKE_DIR)/Vtb_top
	cd $(GL_SMOKE_DIR) && rm -f *.trace run_*.log
	$(GL_RUN) +gl_trace=$(GL_SMOKE_DIR)/clean.trace > $(GL_SMOKE_DIR)/run_clean.log 2>&1 || true
	$(GL_RUN) +gl_trace=$(GL_SMOKE_DIR)/upset.trace +gl_upset=1 > $(GL_SMOKE_DIR)/run_upset.log 2>&1 || true
	$(GL_RUN) +gl_trace=$(GL_SMOKE_DIR)/control.trace +gl_upset=2 > $(GL_SMOKE_DIR)/run_control.log 2>&1 || true
	@cd $(GL_SMOKE_DIR); fail=0; \
	for run in clean upset; do \
	  grep -qx 'PASS smoke' run_$$run.log || { echo "FAIL gl-smoke: $$run run does not pass smoke"; fail=1; }; \
	  grep -m 1 -E 'walltime' run_$$run.log || true; \
	done; \
	flips=$$(sed -n 's/^UPSETS //p' run_upset.log); \
	[ "$${flips:-0}" -ge 3 ] || { echo "FAIL gl-smoke: $${flips:-no} upsets injected"; fail=1; }; \
	cmp -s clean.trace upset.trace || { echo "FAIL gl-smoke: single-copy upsets changed the permit pins"; fail=1; }; \
	[ -s clean.trace ] || { echo "FAIL gl-smoke: empty permit trace"; fail=1; }; \
	! cmp -s clean.trace control.trace || { echo "FAIL gl-smoke: two-copy upsets left the permits alone"; fail=1; }; \
	[ $$fail -eq 0 ] && echo "PASS gl-smoke: $$flips single-copy upsets, permit trace of $$(wc -l < clean.trace) changes unchanged"

.PHONY: synth pnr pnr-all gl-reset gl-smoke syn-check-flow
