# Line and branch coverage of the RTL, with the test plan's cover points

COV_DIR := build/cov
COV_VFLAGS := --coverage-line --coverage-user
COV_TOP_TESTS := $(filter default:%,$(TOP_TESTS))

# Unit testbenches that reach RTL the top-level tests leave idle. The
# parameter variants add little and wregs takes minutes to build.
COV_UNITS := $(filter crc32 ctrl front hist mac32 pm ram regs reset_sync secded tmr wstore, \
  $(UNIT_TESTS))

cov_top_dir = $(COV_DIR)/top/$(call top_field,$(1),2)$(if $(call top_field,$(1),3),.$(call top_field,$(1),3))
COV_ENTRIES := $(strip $(foreach name,$(COV_UNITS),$(name)=$(COV_DIR)/unit/$(name)) \
  $(foreach pair,$(COV_TOP_TESTS),$(call top_id,$(pair))=$(call cov_top_dir,$(pair))))
COV_STATUS := $(foreach entry,$(COV_ENTRIES),$(call entry_dir,$(entry))/status)

# BUILDS
$(COV_DIR)/top/Vtb_top: rtl/gq_top.f $(TOP_RECORDS) FORCE
	@$(call verilate,$@,tb_top,$(COV_VFLAGS) -f rtl/build_default.f $(TOP_VFLAGS) $(TOP_FILES) \
	  $(TOP_CFILES))

define cov_unit_rules
$(COV_DIR)/unit/$(1)/V$$($(1)_TOP): FORCE
	@$$(call verilate,$$@,$$($(1)_TOP),$(COV_VFLAGS) $$($(1)_VFLAGS) $$($(1)_FILES) $$($(1)_CFILES))

$(COV_DIR)/unit/$(1)/status: $(COV_DIR)/unit/$(1)/V$$($(1)_TOP) FORCE
	@rm -f $$(@D)/coverage.dat
	@$$(call run_test,$$<,$$(@D),+verilator+seed+1 +verilator+coverage+file+$$(@D)/coverage.dat,$(1))
endef
$(foreach name,$(COV_UNITS),$(eval $(call cov_unit_rules,$(name))))

# RUNS
define cov_top_rules
$(call cov_top_dir,$(1))/status: $(COV_DIR)/top/Vtb_top FORCE
	@rm -f $$(@D)/coverage.dat
	@$$(call run_test,$$<,$$(@D),+test=$(call top_field,$(1),2) +verilator+seed+$(call top_seed,$(1)) \
	  +verilator+coverage+file+$$(@D)/coverage.dat,$(call top_field,$(1),2))
endef
$(foreach pair,$(COV_TOP_TESTS),$(eval $(call cov_top_rules,$(pair))))

# MERGE AND REPORT
# One build or run at a time, because each Verilator build already uses two jobs.
coverage:
	$(if $(COV_TOP_TESTS),,@echo "coverage: top.mk defines no test of the default build" >&2; exit 1)
	@rm -f $(COV_STATUS)
	@$(MAKE) --no-print-directory -k $(COV_STATUS) || true
	python3 dv/coverage/report.py --dir $(COV_DIR) --exclusions dv/coverage/exclusions.tsv \
	  --cover dv/checkers/gq_cover_chk.sv --known-fail "$(KNOWN_FAIL_IDS)" $(COV_ENTRIES)

.PHONY: coverage
