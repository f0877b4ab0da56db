# C reference model, compiled into the testbenches and into its own self-test
MODEL_DIR := dv/model
MODEL_CFILES := $(addprefix $(MODEL_DIR)/,gq_arith.c gq_dpi.c gq_net.c gq_model.c)
MODEL_HFILES := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror -D_DEFAULT_SOURCE
MODEL_PYTHON ?= python3
VERILATOR ?= verilator

# SELF-TEST
build/model/test_model: $(MODEL_CFILES) $(addprefix $(MODEL_DIR)/,test_model.c test_arith.c test_block.c test_cases.c) \
  $(MODEL_HFILES)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

model-selftest: build/model/test_model
	build/model/test_model dv/tests/cases

# DPI BINDINGS
build/model/dpi/Vtb_model_dpi: $(MODEL_CFILES) $(MODEL_DIR)/tb_model_dpi.sv $(MODEL_DIR)/gq_model.svh $(MODEL_HFILES)
	@mkdir -p $(@D)
	$(VERILATOR) --binary -Wall -I$(MODEL_DIR) --top-module tb_model_dpi -Mdir $(@D) \
	  $(MODEL_DIR)/tb_model_dpi.sv $(MODEL_CFILES) -CFLAGS -O1 -j 2 > $(@D)/build.log 2>&1 \
	  || { rm -f $@; echo "BUILD FAILED $@, see $(@D)/build.log"; exit 1; }

model-dpi: build/model/dpi/Vtb_model_dpi
	$< | tee build/model/dpi/run.log
	grep -qx 'PASS model_dpi' build/model/dpi/run.log

# COMMAND-LINE DRIVER
build/model/gq_cli: $(MODEL_CFILES) $(MODEL_DIR)/gq_cli.c $(MODEL_HFILES)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

model-cli: build/model/gq_cli

# WEIGHT SETS ON AN ENVELOPE RECORD
# 400,000 samples of eight cavities are 50,000 evaluations.
MODEL_BUILD ?= default
MODEL_RECORD := build/model/records/quench1
MODEL_SCORES := build/model/records/quench1.$(MODEL_BUILD).scores
MODEL_WEIGHTS := dv/tests/cases/weights_$(MODEL_BUILD)

$(MODEL_RECORD).txt:
	$(MAKE) --no-print-directory -f dv/model/envelope/envelope.mk build/model/gq_envelope
	@mkdir -p $(@D)
	build/model/gq_envelope --scenario quench --seed 1 --cavities 8 --samples 400000 --out $@ \
	  --events $(MODEL_RECORD).events --calib $(MODEL_RECORD).calib

$(MODEL_SCORES): build/model/gq_cli $(MODEL_RECORD).txt $(MODEL_WEIGHTS).txt $(MODEL_WEIGHTS).regs
	build/model/gq_cli --build $(MODEL_BUILD) --weights $(MODEL_WEIGHTS).txt --regs $(MODEL_WEIGHTS).regs \
	  --calib $(MODEL_RECORD).calib --stats $(MODEL_RECORD).txt > $@.part
	mv $@.part $@

model-stats: $(MODEL_SCORES)
	grep '^#' $<

# WEIGHT SETS ON THE SCENARIO RECORDS
# Every weight set runs on every scenario record, which the top-level rules
# generate into build/top/records.
MODEL_SETS := $(patsubst dv/tests/cases/weights_%.txt,%,$(wildcard dv/tests/cases/weights_*.txt))
MODEL_CASES := $(patsubst dv/tests/cases/%.scenario,%,$(wildcard dv/tests/cases/*.scenario))

define model_set_rules
build/model/runs/$(1)/%.scores: build/top/records/%.txt build/model/gq_cli dv/tests/cases/weights_$(1).txt \
  dv/tests/cases/weights_$(1).regs
	@mkdir -p $$(@D)
	build/model/gq_cli --build $(1) --weights dv/tests/cases/weights_$(1).txt \
	  --regs dv/tests/cases/weights_$(1).regs --calib build/top/records/$$*.calib $$< > $$@.part
	mv $$@.part $$@

model-float-$(1): $(foreach case,$(MODEL_CASES),build/model/runs/$(1)/$(case).scores)
	$(MODEL_PYTHON) $(MODEL_DIR)/float_model.py --build $(1) --weights dv/tests/cases/weights_$(1).txt $$^

model-onnx-$(1): $(foreach case,$(MODEL_CASES),build/model/runs/$(1)/$(case).scores)
	$(MODEL_PYTHON) $(MODEL_DIR)/onnx_check.py --build $(1) --weights dv/tests/cases/weights_$(1).txt $$^
endef
$(foreach set,$(MODEL_SETS),$(eval $(call model_set_rules,$(set))))

# Both checks read the same score files, so they stay in one make and run together
# under -j without making a file twice.
model-float: $(addprefix model-float-,$(MODEL_SETS))

model-onnx: $(addprefix model-onnx-,$(MODEL_SETS))

.PHONY: model-selftest model-dpi model-cli model-stats model-float model-onnx \
  $(addprefix model-float-,$(MODEL_SETS)) $(addprefix model-onnx-,$(MODEL_SETS))
