SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:
.DEFAULT_GOAL := all

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

BUILDS := default small large c3_16_8 c5_32_5 c2_16_7 c8_16_6 c4_32_4 c6_16_5 c7_32_7
# One job per core. The C++ compile of every simulation build draws on the same job slots, and
# a make that was itself started with -j passes its own slots down instead.
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
jobs_flag = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
TEST_TIMEOUT ?= 1200

# Tests expected to fail, by unit name or build:test pair, each listed with
# its reason in doc/known_issues.rst
KNOWN_FAIL :=

# TEST LISTS
UNIT_TESTS :=
TOP_TESTS :=
TOP_FILES :=
TOP_CFILES :=
TOP_VFLAGS :=
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
FORMAL_JOBS :=
include $(wildcard dv/formal/formal.mk)
include $(wildcard dv/mutants/mutants.mk)

# SIMULATION
# Test binaries carry line and user coverage, so make coverage merges the data of the test
# runs and needs no builds of its own. Mutant builds leave the counters out.
# Verilator writes the C++ and make compiles it, so that the compile shares the job slots of the
# test run. The slow (initialization) code is compiled without optimization and the evaluation
# code with -O1.
SIM_BASE_FLAGS := --cc --exe --main --timing --assert -Wall --x-initial unique --x-assign unique \
  -Irtl/include --verilate-jobs 2
# The data-flow optimizer is off in the top-level builds. Its one-hot tables for the SECDED
# syndromes are read in expressions so deeply nested that g++ 12 needed about 4 GB and over
# half a minute for each of two files of the small build.
TOP_BUILD_VFLAGS := -fno-dfg dv/top/top.vlt
SIM_MAKE_VARS := OPT_FAST=-O1 OPT_SLOW=-O0
# Jobs of a C++ compile started outside a job server, as in make test-<name>
BUILD_JOBS ?= $(or $(TOP_BUILD_JOBS),2)
# A top-level build needs more memory than a unit build, so at most TOP_LANES of them are in
# flight in make test. The builds with the most test time go first.
TOP_LANES ?= 2
TOP_BUILD_ORDER := default large c7_32_7 c3_16_8 c5_32_5 c8_16_6 c6_16_5 small c2_16_7 c4_32_4
# ccache, where installed, serves the Verilator runtime objects that every build compiles
# alike. Its cache stays under build/.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(shell command -v ccache 2> /dev/null)
endif
export OBJCACHE
export CCACHE_DIR ?= $(CURDIR)/build/ccache
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/testbench.vlt
SIM_FLAGS := $(SIM_BASE_FLAGS) $(COV_VFLAGS)
# Counters add about half to the compile of a top-level build, so only the builds in
# COV_BUILDS carry them. The others run the same RTL with other parameters.
COV_BUILDS ?= default
RUN_FLAGS := +verilator+rand+reset+2

# A top test is build:test or build:test:seed, with seed 1 by default.
top_field = $(word $(2),$(subst :, ,$(1)))
top_seed = $(or $(call top_field,$(1),3),1)
top_dir = build/top/$(call top_field,$(1),1)/$(call top_field,$(1),2)$(if $(call top_field,$(1),3),.$(call top_field,$(1),3))
top_id = $(subst :,.,$(1))
TOP_BUILDS := $(sort $(foreach pair,$(TOP_TESTS),$(call top_field,$(pair),1)))

# Entries are id=directory, and each directory receives run.log and status.
TEST_ENTRIES := $(strip $(foreach name,$(UNIT_TESTS),$(name)=build/unit/$(name)) \
  $(foreach pair,$(TOP_TESTS),$(call top_id,$(pair))=$(call top_dir,$(pair))))
entry_dir = $(lastword $(subst =, ,$(1)))
entry_id = $(firstword $(subst =, ,$(1)))
KNOWN_FAIL_IDS := $(subst :,.,$(KNOWN_FAIL))

# Verilator skips unchanged sources itself. A failed build removes the
# binary so that an old one is never run.
# $(1) binary, $(2) top module, $(3) sources and flags
define verilate
mkdir -p $(dir $(1)); \
echo "BUILD $(1)"; \
{ $(VERILATOR) $(SIM_FLAGS) --top-module $(2) -Mdir $(dir $(1)) $(3) \
  && $(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(BUILD_JOBS)) -C $(dir $(1)) \
  -f V$(2).mk $(SIM_MAKE_VARS); } \
  > $(dir $(1))build.log 2>&1 || { rm -f $(1); echo "BUILD FAILED $(1)"; \
  grep -m 5 -E '^%(Error|Warning)' $(dir $(1))build.log || tail -n 5 $(dir $(1))build.log; }
endef

# $(1) binary, $(2) directory, $(3) plusargs, $(4) name on the PASS line
define run_test
mkdir -p $(2); \
if [ ! -x $(1) ]; then \
  result="FAIL no binary, build failed"; \
else \
  code=0; \
  rm -f $(2)/coverage.dat; \
  timeout $(TEST_TIMEOUT) $(1) $(RUN_FLAGS) $(3) +verilator+coverage+file+$(2)/coverage.dat \
    > $(2)/run.log 2>&1 || code=$$?; \
  if [ $$code -eq 124 ]; then result="FAIL timeout"; \
  elif [ $$code -ne 0 ]; then result="FAIL exit $$code"; \
  elif grep -qE '(^|\] )%(Error|Fatal)' $(2)/run.log; then result="FAIL error in log"; \
  elif ! grep -qxE 'PASS $(4)[[:space:]]*' $(2)/run.log; then result="FAIL no PASS line"; \
  else result=PASS; fi; \
fi; \
echo "$$result" > $(2)/status; \
echo "$$result $(2)"; \
if [ "$$result" != PASS ] && [ -f $(2)/run.log ]; then tail -n 5 $(2)/run.log; fi
endef

# $(1) entries
define summarize
failed=0; \
printf '\n%-36s %s\n' TEST RESULT; \
for entry in $(1); do \
  id=$${entry%%=*}; \
  result=$$(cat $${entry#*=}/status 2>/dev/null || echo "FAIL no result"); \
  if [[ " $(KNOWN_FAIL_IDS) " == *" $$id "* ]]; then \
    if [ "$$result" = PASS ]; then result=UNEXPECTED-PASS; else result="KNOWN-$$result"; fi; \
  elif [ "$$result" != PASS ]; then \
    failed=$$((failed + 1)); \
  fi; \
  printf '%-36s %s\n' "$$id" "$$result"; \
done; \
echo "$$failed unexpected failures"; \
[ $$failed -eq 0 ]
endef

define unit_rules
build/unit/$(1)/V$$($(1)_TOP): FORCE
	@$$(call verilate,$$@,$$($(1)_TOP),$$($(1)_VFLAGS) $$($(1)_FILES) $$($(1)_CFILES))

build/unit/$(1)/status: build/unit/$(1)/V$$($(1)_TOP) FORCE
	@$$(call run_test,$$<,$$(@D),+verilator+seed+1,$(1))
endef
$(foreach name,$(UNIT_TESTS),$(eval $(call unit_rules,$(name))))

# The build file sets N_CAV, N_CH and N_LAYERS on tb_top, which passes them on.
define top_build_rules
build/top/$(1)/Vtb_top: rtl/gq_top.f $$(TOP_RECORDS) FORCE
	@$$(call verilate,$$@,tb_top,$$(TOP_BUILD_VFLAGS) -f rtl/build_$(1).f $$(TOP_VFLAGS) $$(TOP_FILES) \
	  $$(TOP_CFILES))
endef
$(foreach build,$(TOP_BUILDS),$(eval $(call top_build_rules,$(build))))
$(foreach build,$(filter-out $(COV_BUILDS),$(TOP_BUILDS)),$(eval build/top/$(build)/Vtb_top: SIM_FLAGS := $(SIM_BASE_FLAGS)))

# Lanes. In make test every build waits for the one TOP_LANES places ahead of it, which keeps
# a single test or build free of the others.
TOP_SEQUENCE := $(filter $(TOP_BUILDS),$(TOP_BUILD_ORDER)) $(filter-out $(TOP_BUILD_ORDER),$(TOP_BUILDS))
TOP_BINARIES := $(patsubst %,build/top/%/Vtb_top,$(TOP_SEQUENCE))
ifdef TOP_CHAIN
top_later := $(wordlist $(shell echo $$(($(TOP_LANES) + 1))),99,$(TOP_BINARIES))
top_ahead := $(wordlist 1,$(words $(top_later)),$(TOP_BINARIES))
$(foreach pair,$(join $(addsuffix :|,$(top_later)),$(top_ahead)),$(eval $(subst :|,: |,$(pair))))
endif

define top_test_rules
$(call top_dir,$(1))/status: build/top/$(call top_field,$(1),1)/Vtb_top FORCE
	@$$(call run_test,$$<,$$(@D),+test=$(call top_field,$(1),2) +verilator+seed+$(call top_seed,$(1)),$(call top_field,$(1),2))
endef
$(foreach pair,$(TOP_TESTS),$(eval $(call top_test_rules,$(pair))))

# Every status file is remade on each run, so several of these goals can share one make
# and its jobs, and a build or record that two of them need is made once.
define single_test_rule
test-$(call entry_id,$(1)): $(call entry_dir,$(1))/status
	@$$(call summarize,$(1))
endef
$(foreach entry,$(TEST_ENTRIES),$(eval $(call single_test_rule,$(entry))))

TEST_STATUS := $(strip $(foreach entry,$(TEST_ENTRIES),$(call entry_dir,$(entry))/status))

# The top-level builds are named first, so that make starts them ahead of the unit tests.
test:
	$(if $(TEST_ENTRIES),,@echo "test: no unit.mk or top.mk defines a test" >&2; exit 1)
	@rm -f $(TEST_STATUS)
	@$(MAKE) --no-print-directory -k $(jobs_flag) TOP_CHAIN=1 $(TOP_BINARIES) $(TEST_STATUS) || true
	@$(call summarize,$(TEST_ENTRIES))

# LINT
# The slang unused group is off because Verilator -Wall reports the same
# findings and takes line waivers, while slang has none that reaches into an
# include file. arith-op-mismatch and sign-conversion are off because every
# index expression that scales an unsigned field by an integer localparam
# trips them.
SLANG_FLAGS := -Weverything -Wno-unused -Wno-arith-op-mismatch -Wno-sign-conversion -Werror \
  -I rtl/include
CHECKERS := $(wildcard dv/checkers/*.sv)
LINT_TARGETS := $(strip $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build)) \
  $(if $(CHECKERS),$(addprefix lint-checkers-,$(BUILDS))))

lint: rtl/gq_top.f
	@$(MAKE) --no-print-directory -k $(jobs_flag) $(LINT_TARGETS)

# The RTL is held to Verilog-2005, and only the checkers may use SystemVerilog.
lint-verilator-%: rtl/build_%.f rtl/gq_top.f
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v -Irtl/include -f $< --top-module gq_top

lint-slang-%: rtl/build_%.f rtl/gq_top.f
	$(SLANG) --std 1364-2005 $(SLANG_FLAGS) -f $< --top gq_top

# Bound checkers reach into generate blocks of the module they are bound to by upward names:
# the decision checker's upset hooks reach the copy's flops, and the ingest checker reads the
# per-cavity timers, which a bind port list cannot gather for a parameterized count. The voter
# has no clock, so its checker takes the clock of the decision copy u_decide0 beside it.
lint-checkers-%: rtl/build_%.f rtl/gq_top.f
	$(SLANG) $(SLANG_FLAGS) -Wno-upward-name -f $< $(CHECKERS) --top gq_top

# ELABORATION
elab: rtl/gq_top.f syn/fakeram_stubs.v
	@$(MAKE) --no-print-directory -k $(jobs_flag) $(addprefix elab-,$(BUILDS))

elab-%: rtl/build_%.f rtl/gq_top.f syn/fakeram_stubs.v syn/elab.ys
	@mkdir -p build/elab/$*
	$(YOSYS) -q -l build/elab/$*/yosys.log \
	  -p 'read_slang -DSYNTHESIS -I rtl/include -f $< syn/fakeram_stubs.v --top gq_top' \
	  -p 'script syn/elab.ys'

rtl/gq_top.f syn/fakeram_stubs.v:
	@echo "$@ does not exist, so the design cannot be read" >&2; exit 1

# FORMAT
FORMAT_FILES = $(strip $(shell find rtl dv -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' 2>/dev/null | sort))

format:
	@[ -n "$(FORMAT_FILES)" ] || { echo "format: no source files under rtl/ or dv/" >&2; exit 1; }
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(FORMAT_FILES)

format-check:
	@[ -n "$(FORMAT_FILES)" ] || { echo "format-check: no source files under rtl/ or dv/" >&2; exit 1; }
	@failed=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format $$file 2> /dev/null | cmp -s - $$file \
	    || { echo "not formatted or not parsed: $$file"; failed=1; }; \
	done; [ $$failed -eq 0 ]

# FORMAL
formal:
	$(if $(FORMAL_JOBS),,@echo "formal: no proof jobs defined" >&2; exit 1)
	@$(MAKE) --no-print-directory -k $(jobs_flag) formal-jobs

include syn/syn.mk


all: lint test elab

clean:
	rm -rf build/unit build/top build/elab build/ccache

FORCE:

.PHONY: all test lint elab format format-check clean coverage formal mutants synth pnr \
  FORCE \
  $(foreach entry,$(TEST_ENTRIES),test-$(call entry_id,$(entry)))

# The coverage rules use the test helpers above, so they are read last.
include $(wildcard dv/coverage/coverage.mk)
