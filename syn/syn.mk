# SYNTHESIS, LAYOUT AND GATE-LEVEL CHECKS
# The flow is started from the repository root because the build files name
# their sources relative to it. Each build gets its own work folder.
SYN_CORES ?= 2
SYN_BUILD ?= default
PNR_BUILD ?= small
GL_BUILD ?= small
IVERILOG ?= iverilog
VVP ?= vvp

syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
  GQ_BUILD=$(1) WORK_HOME=build/syn/$(1) NUM_CORES=$(SYN_CORES)
syn_results = build/syn/$(1)/results/asap7/gq_top_$(1)/base

syn-check-flow:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  || { echo "FLOW_HOME does not name an OpenROAD flow folder" >&2; exit 1; }

# Synthesis, then both corners on the netlist. Negative setup slack or merged
# copies fail the target.
synth: syn-check-flow rtl/gq_top.f
	$(call syn_flow,$(SYN_BUILD)) synth
	GQ_STAGE=synth $(call syn_flow,$(SYN_BUILD)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_synth run
	@grep -qx 'PASS sta synth' build/syn/$(SYN_BUILD)/logs/asap7/gq_top_$(SYN_BUILD)/base/sta_synth.log

pnr: syn-check-flow rtl/gq_top.f
	$(call syn_flow,$(PNR_BUILD))
	GQ_STAGE=final $(call syn_flow,$(PNR_BUILD)) RUN_SCRIPT=syn/sta.tcl RUN_LOG_NAME_STEM=sta_final run
	@grep -qx 'PASS sta final' build/syn/$(PNR_BUILD)/logs/asap7/gq_top_$(PNR_BUILD)/base/sta_final.log

# The synthesized netlist starts from unknown state in Icarus.
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gl-reset: syn-check-flow rtl/gq_top.f
	$(call syn_flow,$(GL_BUILD)) synth
	@mkdir -p build/syn/gl_reset_$(GL_BUILD)
	$(IVERILOG) -g2012 -s gl_reset_tb -o build/syn/gl_reset_$(GL_BUILD)/sim \
	  -Pgl_reset_tb.N_CAV=$$(sed -n 's/^-GN_CAV=//p' rtl/build_$(GL_BUILD).f) \
	  $(GL_CELLS) syn/fakeram_models.v $(call syn_results,$(GL_BUILD))/1_2_yosys.v syn/gl_reset_tb.v
	$(VVP) -n build/syn/gl_reset_$(GL_BUILD)/sim | tee build/syn/gl_reset_$(GL_BUILD)/run.log
	@grep -qx 'PASS gl_reset' build/syn/gl_reset_$(GL_BUILD)/run.log

.PHONY: synth pnr gl-reset syn-check-flow
