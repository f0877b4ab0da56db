# Units whose own tests pass, by the unit column of the mutant table
MUTANT_UNITS := secded ram front ctrl mac wstore pm hist regs

# Lint warnings of a mutant are left in its build log rather than stopping
# the build, because a mutant that only trips -Wall still has to be caught by
# its test.
MUTANT_FLAGS = --build $(addprefix -MAKEFLAGS ,$(SIM_MAKE_VARS)) -Wno-fatal -CFLAGS -O0 --build-jobs 1 \
  --verilate-jobs 1
MUTANT_TIMEOUT ?= 900

build/mut/tests.tsv: FORCE
	@mkdir -p $(@D)
	@{ $(foreach name,$(UNIT_TESTS),printf '%s\t%s\t%s\n' '$(name)' '$($(name)_TOP)' \
	  '$(strip $($(name)_VFLAGS) $($(name)_FILES) $($(name)_CFILES))';) } > $@

mutants: build/mut/tests.tsv
	@MUTANT_SIM_FLAGS='$(SIM_BASE_FLAGS) $(MUTANT_FLAGS)' MUTANT_RUN_FLAGS='$(RUN_FLAGS) +verilator+seed+1' \
	  MUTANT_JOBS=$(JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) dv/mutants/run.sh $(MUTANT_UNITS)
