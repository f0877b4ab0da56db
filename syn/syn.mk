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
GL_NETLIST ?= $(call syn_results,$(GL_BUILD))/1_2_yosys.v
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

# The timing of a finished netlist or layout again, with the SDC of syn/ in
# place of the one it was made with, after a change of constraints alone.
synth_base = $(SYN_DIR)/$(SYN_BUILD)$(if $(SYN_UNIT),_$(SYN_UNIT))/results/asap7/$(or $(SYN_UNIT),gq_top)_$(SYN_BUILD)/base
synth-sta: syn-check-flow rtl/gq_top.f
	@[ -f $(synth_base)/1_2_yosys.v ] || { echo "no netlist in $(synth_base)" >&2; exit 1; }
	cp syn/constraint.sdc $(synth_base)/sta.sdc
	GQ_STAGE=synth GQ_SDC=sta.sdc $(call syn_flow,$(SYN_BUILD),$(SYN_UNIT)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_retime run
	@grep -qx 'PASS sta synth' $(SYN_DIR)/$(SYN_BUILD)$(if $(SYN_UNIT),_$(SYN_UNIT))/logs/asap7/$(or $(SYN_UNIT),gq_top)_$(SYN_BUILD)/base/sta_retime.log

pnr_base = $(SYN_DIR)/$(PNR_BUILD)_$(PNR_UNIT)/results/asap7/$(PNR_UNIT)_$(PNR_BUILD)/base
pnr-sta: syn-check-flow rtl/gq_top.f
	@[ -f $(pnr_base)/6_final.odb ] || { echo "no finished layout in $(pnr_base)" >&2; exit 1; }
	cp syn/constraint.sdc $(pnr_base)/sta.sdc
	GQ_STAGE=final GQ_SDC=sta.sdc $(call syn_flow,$(PNR_BUILD),$(PNR_UNIT)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_retime run
	@grep -qx 'PASS sta final' $(SYN_DIR)/$(PNR_BUILD)_$(PNR_UNIT)/logs/asap7/$(PNR_UNIT)_$(PNR_BUILD)/base/sta_retime.log

# Every unit of the default build in turn, smallest first. Units past 40,000
# cells are laid out as their sub-units (the feature front end, the weight
# store, the MAC array, the requantizer, the history rings, the registers and
# the post-mortem). A unit written module:build is laid out whole at that
# build. The weight register set is laid out as one of its eight columns and
# its constants, both at the small build, and the activation buffers and tap
# registers of the history unit sit outside its rings, so that unit takes the
# small build whole. The configuration registers repeat one set per cavity, and
# their one-cavity small build has a fifth of the cells of the default. The
# loop goes on past a failing unit and names every failure at the end.
PNR_UNITS ?= gq_reset_sync gq_permit gq_vote gq_timebase gq_arm gq_decide gq_backstop \
  gq_refill gq_crc_walk gq_regs_bank gq_dma gq_regs_cnt gq_requant_lane gq_decimate \
  gq_featmap gq_mac_row gq_hist_ring gq_pm_mem gq_wstore_bank gq_hist_ring0 gq_seq \
  gq_outsched gq_ingest gq_sample_calc gq_head gq_trip_fifo gq_regs_cfg:small \
  gq_wregs_lane:small gq_wregs_const:small gq_hist:small

pnr-all: syn-check-flow rtl/gq_top.f
	@failed=""; \
	for entry in $(PNR_UNITS); do \
	  unit=$${entry%%:*}; build=$${entry#$$unit}; build=$${build#:}; \
	  $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit PNR_BUILD=$${build:-default} \
	    || failed="$$failed $$entry"; \
	done; \
	[ -z "$$failed" ] || { echo "FAIL pnr-all:$$failed"; exit 1; }; \
	echo "PASS pnr-all: $(words $(PNR_UNITS)) units"

# GATE-LEVEL CHECKS
# Both checks run on the netlist of GL_BUILD, with its hierarchy as synthesis
# kept it. GL_NETLIST can name a netlist made elsewhere.
GL_DIR = $(SYN_DIR)/gl_$(GL_BUILD)
GL_N_CAV = $(shell sed -n 's/^-GN_CAV=//p' rtl/build_$(GL_BUILD).f)

# A netlist that is missing is synthesized. One that is present is used as
# it is, so run make synth first after an RTL change.
$(foreach build,$(BUILDS),$(eval $(call syn_results,$(build))/1_2_yosys.v: | syn-check-flow ; \
  $$(call syn_flow,$(build)) synth))

# RESET FROM UNKNOWN STATE
# Icarus runs the PDK cell models, whose flops start unknown.
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gl-reset: $(GL_NETLIST)
	@mkdir -p $(GL_DIR)
	$(IVERILOG) -g2012 -s gl_reset_tb -o $(GL_DIR)/reset_sim -Pgl_reset_tb.N_CAV=$(GL_N_CAV) \
	  $(GL_CELLS) syn/fakeram_models.v $(GL_NETLIST) syn/gl_reset_tb.v
	$(VVP) -n $(GL_DIR)/reset_sim | tee $(GL_DIR)/reset.log
	@grep -qx 'PASS gl_reset' $(GL_DIR)/reset.log

# GATE-LEVEL SMOKE TEST
# Verilator takes no UDP tables, so the PDK models are replaced by one module
# per cell made from its Liberty function. Verilator needs about 25 kB per
# cell when it takes the netlist whole, so every instance of gq_top with at
# least GL_BLOCK_CELLS cells under it is verilated alone, one at a time, into
# a library with a wrapper, and the top build takes the wrappers. The
# checkers bind to RTL modules and stay out, and so does the upset agent,
# which reaches into the RTL hierarchy. A second run flips single copies of
# voted flops and must leave every output pin as it was, and a control run
# flips two copies and must change them.
GL_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GL_CELL_LIBS = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GL_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_TT_nldm_*.lib*))
GL_PARAMS = $(shell sed -n 's/^-G/-G/p' rtl/build_$(GL_BUILD).f)
GL_BLOCK_CELLS ?= 2000
GL_BLOCK_VFLAGS = --x-initial unique --x-assign unique -fno-dfg -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN
GL_VFLAGS = --cc --exe --main --timing --assert $(GL_BLOCK_VFLAGS) -Wno-PINNOTFOUND $(TOP_VFLAGS) \
  -I$(GL_DIR) -DGL_N_CAV=$(GL_N_CAV) $(GL_PARAMS)
GL_MAKE_VARS = OPT_FAST=-O1 OPT_SLOW=-O0
# Each library model is made in the simulation context of the top binary, so
# the libraries take its +verilator+rand+reset and +verilator+seed too.
GL_RUN = $(GL_DIR)/Vtb_top $(RUN_FLAGS) +verilator+seed+1

# Cells with no Liberty function, such as the clock gates, get no module, so
# a netlist that uses one does not build.
$(GL_DIR)/cells.v:
	@mkdir -p $(@D)
	$(YOSYS) -q -p 'read_liberty -ignore_miss_func $(GL_CELL_LIBS); write_verilog -noattr $@'

# Each flop is taken by its RTL instance path and register name. A name that
# is not found stops the build, and so does a flop inside a block, because a
# hierarchical reference cannot reach into a library.
GL_UPSET_FLOPS = armed_b:u_arm.u_armed.u_copy_b:q armed_c:u_arm.u_armed.u_copy_c:q \
  trip_b:u_decide1:dc_trip trip_c:u_decide2:dc_trip phase_b:u_permit1:pmt_phase

$(GL_DIR)/gl_upset_names.vh: $(GL_NETLIST) syn/gl_flop.awk
	@mkdir -p $(@D)
	for flop in $(GL_UPSET_FLOPS); do \
	  IFS=: read -r label rtl_path register <<< "$$flop"; \
	  name=$$(awk -v rtl_path="$$rtl_path" -v register="$$register" -f syn/gl_flop.awk $<); \
	  printf 'task gl_flip_%s;\n  begin\n    old_value = $$root.tb_top.dut.%s;\n' "$$label" "$$name"; \
	  printf '    $$root.tb_top.dut.%s = ~old_value;\n  end\nendtask\n' "$$name"; \
	done > $@.part
	mv $@.part $@

# BLOCKS
$(GL_DIR)/blocks.txt: $(GL_NETLIST) syn/gl_split.awk
	rm -rf $(GL_DIR)/modules $(GL_DIR)/top.v $(GL_DIR)/gl_block_*
	mkdir -p $(GL_DIR)/modules
	: > $@
	awk -v minimum=$(GL_BLOCK_CELLS) -v directory=$(GL_DIR) -f syn/gl_split.awk $< $<

# Verilator runs on one core for most of a block, so the blocks are built
# GL_BLOCK_LANES at a time, each compiled with one job.
GL_BLOCK_LANES ?= 2

$(GL_DIR)/blocks.done: $(GL_DIR)/blocks.txt $(GL_DIR)/cells.v
	xargs -P $(GL_BLOCK_LANES) -L 1 bash -c ' \
	  library=$$0; module=$$1; \
	  echo "BLOCK $$library $$module"; \
	  { $(VERILATOR) --cc --lib-create $$library --prefix V$$library $(GL_BLOCK_VFLAGS) \
	      --top-module "$$module" -y $(GL_DIR)/modules "$(GL_DIR)/modules/$$module.v" \
	      $(GL_DIR)/cells.v syn/fakeram_models.v -Mdir $(GL_DIR)/$$library \
	    && $(MAKE) --no-print-directory -j1 -C $(GL_DIR)/$$library -f V$$library.mk \
	      $(GL_MAKE_VARS) lib$$library.a; } > $(GL_DIR)/$$library.log 2>&1 \
	  || { echo "BLOCK FAILED $$library"; tail -n 20 $(GL_DIR)/$$library.log; exit 1; }' < $<
	touch $@

# TOP BUILD
gl_block_files = $(foreach library,$(shell cut -d ' ' -f 1 $(GL_DIR)/blocks.txt), \
  $(GL_DIR)/$(library)/$(library).sv $(abspath $(GL_DIR)/$(library)/lib$(library).a))

$(GL_DIR)/Vtb_top: $(GL_DIR)/blocks.done $(GL_DIR)/gl_upset_names.vh $(TOP_RECORDS) $(TOP_FILES) \
  $(TOP_CFILES) syn/gl_upset.sv syn/gl_upset_agent.sv
	$(VERILATOR) $(GL_VFLAGS) --top-module tb_top -Mdir $(@D) \
	  $(filter-out dv/checkers/% dv/top/gq_upset_agent.sv,$(TOP_FILES)) syn/gl_upset_agent.sv \
	  $(TOP_CFILES) $(GL_DIR)/cells.v $(GL_DIR)/top.v $(gl_block_files) syn/fakeram_models.v \
	  syn/gl_upset.sv > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }
	$(MAKE) --no-print-directory -j2 -C $(@D) -f Vtb_top.mk $(GL_MAKE_VARS) >> $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; exit 1; }

gl-smoke: $(GL_DIR)/Vtb_top
	cd $(GL_DIR) && rm -f *.trace run_*.log
	$(GL_RUN) +test=smoke +gl_trace=$(GL_DIR)/clean.trace > $(GL_DIR)/run_clean.log 2>&1 & \
	$(GL_RUN) +test=smoke +gl_trace=$(GL_DIR)/upset.trace +gl_upset=1 > $(GL_DIR)/run_upset.log 2>&1 & \
	wait
	$(GL_RUN) +test=smoke +gl_trace=$(GL_DIR)/control.trace +gl_upset=2 > $(GL_DIR)/run_control.log 2>&1 || true
	@cd $(GL_DIR); fail=0; \
	for run in clean upset; do \
	  grep -qx 'PASS smoke' run_$$run.log || { echo "FAIL gl-smoke: $$run run does not pass smoke"; fail=1; }; \
	  grep -m 1 -E 'walltime' run_$$run.log || true; \
	done; \
	flips=$$(sed -n 's/^UPSETS //p' run_upset.log); \
	[ "$${flips:-0}" -ge 3 ] || { echo "FAIL gl-smoke: $${flips:-no} upsets injected"; fail=1; }; \
	[ -s clean.trace ] || { echo "FAIL gl-smoke: empty pin trace"; fail=1; }; \
	cmp -s clean.trace upset.trace || { echo "FAIL gl-smoke: single-copy upsets changed the output pins"; fail=1; }; \
	! cmp -s clean.trace control.trace || { echo "FAIL gl-smoke: two-copy upsets left the output pins alone"; fail=1; }; \
	[ $$fail -eq 0 ] && echo "PASS gl-smoke: $$flips single-copy upsets, pin trace of $$(wc -l < clean.trace) changes unchanged"
	@$(MAKE) --no-print-directory gl-e2e

# QUENCH TRIP WHILE ARMED
# The e2e_quench test arms the block and the network trips the quench cavity.
# Its upset run flips copy b of the armed flag GL_ARM_DELAY cycles after the
# test has read the block armed in the clean run, which the upset run repeats
# cycle for cycle up to the flip. The control flips copies b and c, which
# clears the armed state, so the permit must stay up past the model's trip.
GL_ARM_DELAY ?= 100

gl-e2e: $(GL_DIR)/Vtb_top
	cd $(GL_DIR) && rm -f e2e_*.trace e2e_*.log
	$(GL_RUN) +test=e2e_quench +gl_trace=$(GL_DIR)/e2e_clean.trace > $(GL_DIR)/e2e_clean.log 2>&1 || true
	@armed=$$(sed -n 's/^INFO cycle \([0-9]*\): armed after evaluation .*/\1/p' $(GL_DIR)/e2e_clean.log); \
	[ -n "$$armed" ] || { echo "FAIL gl-e2e: the clean run never reports the block armed"; exit 1; }; \
	echo "upsets in cycle $$((armed + $(GL_ARM_DELAY))), the block was read armed in cycle $$armed"; \
	for run in upset:3 control:4; do \
	  $(GL_RUN) +test=e2e_quench +gl_trace=$(GL_DIR)/e2e_$${run%:*}.trace +gl_upset=$${run#*:} \
	    +gl_upset_start=$$((armed + $(GL_ARM_DELAY))) > $(GL_DIR)/e2e_$${run%:*}.log 2>&1 & \
	done; \
	wait
	@cd $(GL_DIR); fail=0; \
	armed=$$(sed -n 's/^INFO cycle \([0-9]*\): armed after evaluation .*/\1/p' e2e_clean.log); \
	upset=$$((armed + $(GL_ARM_DELAY))); \
	drop=$$(sed -n 's/^INFO cycle \([0-9]*\): permit of cavity [0-9]* dropped.*/\1/p' e2e_clean.log | head -n 1); \
	for run in clean upset; do \
	  grep -qx 'PASS e2e_quench' e2e_$$run.log || { echo "FAIL gl-e2e: $$run run does not pass e2e_quench"; fail=1; }; \
	  grep -m 1 -E 'walltime' e2e_$$run.log || true; \
	done; \
	[ -n "$$drop" ] && [ "$$drop" -gt "$$upset" ] \
	  || { echo "FAIL gl-e2e: no permit drop after cycle $$upset in the clean run"; fail=1; }; \
	for run in upset control; do \
	  grep -q "^INFO cycle $$armed: armed after evaluation" e2e_$$run.log \
	    || { echo "FAIL gl-e2e: $$run run not armed in cycle $$armed as the clean run"; fail=1; }; \
	done; \
	[ "$$(grep -c "^UPSET cycle $$upset armed copy" e2e_upset.log)" -eq 1 ] \
	  && [ "$$(sed -n 's/^UPSETS //p' e2e_upset.log)" = 1 ] \
	  && grep -qx "ARMED cycle $$upset 1" e2e_upset.log && grep -qx "ARMED cycle $$((upset + 4)) 1" e2e_upset.log \
	  || { echo "FAIL gl-e2e: the upset run does not flip one armed copy and stay armed"; fail=1; }; \
	[ "$$(grep -c "^UPSET cycle $$upset armed copy" e2e_control.log)" -eq 2 ] \
	  && [ "$$(sed -n 's/^UPSETS //p' e2e_control.log)" = 2 ] \
	  && grep -qx "ARMED cycle $$upset 1" e2e_control.log && grep -qx "ARMED cycle $$((upset + 4)) 0" e2e_control.log \
	  || { echo "FAIL gl-e2e: the control run does not flip two armed copies and clear the armed state"; fail=1; }; \
	[ -s e2e_clean.trace ] || { echo "FAIL gl-e2e: empty pin trace"; fail=1; }; \
	cmp -s e2e_clean.trace e2e_upset.trace || { echo "FAIL gl-e2e: a single armed copy changed the output pins"; fail=1; }; \
	! cmp -s e2e_clean.trace e2e_control.trace || { echo "FAIL gl-e2e: two armed copies left the output pins alone"; fail=1; }; \
	trip=$$(sed -n 's/^INFO cycle [0-9]*: model trip 0: .* cause 1 at cycle \([0-9]*\)$$/\1/p' e2e_clean.log); \
	[ -n "$$trip" ] && ! grep -q "^INFO cycle $$drop: permit of cavity" e2e_control.log \
	  && grep -q "^ERROR cycle [0-9]*: permit of cavity [0-9]* is toggling, but the model changed it at cycle $$trip " e2e_control.log \
	  && grep -qx 'FAIL e2e_quench' e2e_control.log \
	  || { echo "FAIL gl-e2e: two armed copies did not keep the permit up through the network trip"; fail=1; }; \
	[ $$fail -eq 0 ] && echo "PASS gl-e2e: one armed copy upset in cycle $$upset, pin trace of $$(wc -l < e2e_clean.trace) changes unchanged; two copies hold the permit up through the trip of cycle $$trip"

# RENAME EQUIVALENCE
# A module changed by renames only since its layout is proved equal to the
# laid-out RTL with eqy rather than laid out again. An entry gives the module,
# its file and the commit of its layout row. The gold side is that commit's
# file and include folder, and both sides take the parameters of the default
# build. eqy stops with an error on a partition it cannot prove.
EQY_RENAME := gq_decide:rtl/ctrl/gq_decide.v:0730579 gq_permit:rtl/ctrl/gq_permit.v:a2a0f6a \
  gq_trip_fifo:rtl/ctrl/gq_trip_fifo.v:0730579 gq_backstop:rtl/feature/gq_backstop.v:7d3830c \
  gq_outsched:rtl/net/gq_outsched.v:0730579 gq_sample_calc:rtl/feature/gq_sample_calc.v:1aab576 \
  gq_decimate:rtl/feature/gq_decimate.v:7d3830c
# Submodules that a module instantiates, taken from the same commit on the gold side
EQY_EXTRA_gq_outsched := rtl/prim/gq_tmr_reg.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_vote3.v
EQY_EXTRA_gq_sample_calc := rtl/feature/gq_cordic.v
EQY_JOBS ?= 2
eqy_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(EQY_RENAME))))

eqy-rename: $(foreach entry,$(EQY_RENAME),eqy-rename-$(firstword $(subst :, ,$(entry))))

eqy-rename-%: syn/eqy/%.eqy rtl/build_default.f FORCE
	@[ -n "$(call eqy_field,$*,3)" ] || { echo "FAIL eqy-rename-$*: no entry in EQY_RENAME" >&2; exit 1; }
	@rm -rf build/eqy/$*
	@mkdir -p build/eqy/$*/gold/include
	grep '^-G' rtl/build_default.f > build/eqy/$*/default.f
	git show $(call eqy_field,$*,3):$(call eqy_field,$*,2) > build/eqy/$*/gold/$*.v
	$(foreach file,$(EQY_EXTRA_$*),git show $(call eqy_field,$*,3):$(file) > build/eqy/$*/gold/$(notdir $(file));)
	git archive $(call eqy_field,$*,3) rtl/include | tar -x --strip-components=2 -C build/eqy/$*/gold/include
	eqy -f -j $(EQY_JOBS) -d build/eqy/$*/work syn/eqy/$*.eqy > build/eqy/$*/eqy.log 2>&1 \
	  && grep -q 'DONE (PASS' build/eqy/$*/eqy.log \
	  || { grep -E 'Could not prove|ERROR' build/eqy/$*/eqy.log | head -n 5; echo "FAIL eqy-rename-$*"; exit 1; }
	@echo "PASS eqy-rename-$*: $(call eqy_field,$*,2) at $(call eqy_field,$*,3) equals this tree," \
	  "$$(grep -c 'Successfully proved equivalence of partition' build/eqy/$*/eqy.log) partitions"

.PHONY: synth synth-sta pnr pnr-sta pnr-all gl-reset gl-smoke gl-e2e syn-check-flow eqy-rename
