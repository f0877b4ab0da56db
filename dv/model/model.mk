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

model-float: $(MODEL_SCORES)
	$(MODEL_PYTHON) $(MODEL_DIR)/float_model.py --build $(MODEL_BUILD) --weights $(MODEL_WEIGHTS).txt $<

model-onnx: $(MODEL_SCORES)
	$(MODEL_PYTHON) $(MODEL_DIR)/onnx_check.py --build $(MODEL_BUILD) --weights $(MODEL_WEIGHTS).txt $<

.PHONY: model-selftest model-dpi model-cli model-stats model-float model-onnx
