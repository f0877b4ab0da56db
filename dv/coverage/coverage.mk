# Line and branch coverage of the RTL, with the test plan's cover points

# Every test binary carries the coverage counters (COV_VFLAGS in the Makefile), and every run
# of make test leaves its coverage.dat beside its run.log. The merge takes those runs and
# starts only the tests that have no result yet, so make test coverage runs each test once.
COV_DIR := build/cov
# Unit tests and the top-level tests of the builds that carry counters
COV_ENTRIES := $(foreach entry,$(TEST_ENTRIES),$(if $(filter $(addsuffix .%,$(filter-out \
  $(COV_BUILDS),$(TOP_BUILDS))),$(firstword $(subst =, ,$(entry)))),,$(entry)))

coverage:
	$(if $(TEST_ENTRIES),,@echo "coverage: no unit.mk or top.mk defines a test" >&2; exit 1)
	@missing=""; for status in $(TEST_STATUS); do [ -f $$status ] || missing="$$missing $$status"; done; \
	  if [ -n "$$missing" ]; then $(MAKE) --no-print-directory -k -j$(JOBS) $$missing || true; fi
	@mkdir -p $(COV_DIR)
	python3 dv/coverage/report.py --dir $(COV_DIR) --exclusions dv/coverage/exclusions.tsv \
	  --cover dv/checkers/gq_cover_chk.sv --known-fail "$(KNOWN_FAIL_IDS)" $(COV_ENTRIES)

.PHONY: coverage
