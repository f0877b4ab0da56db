ENVELOPE_BIN := build/model/gq_envelope
ENVELOPE_SOURCES := dv/model/envelope/gq_envelope.c
ENVELOPE_CC ?= gcc
ENVELOPE_CFLAGS := -O2 -std=c99 -Wall -Wextra

$(ENVELOPE_BIN): $(ENVELOPE_SOURCES) dv/model/envelope/envelope.mk
	@mkdir -p $(dir $@)
	$(ENVELOPE_CC) $(ENVELOPE_CFLAGS) -o $@ $(ENVELOPE_SOURCES) -lm

.PHONY: envelope-selftest
envelope-selftest: $(ENVELOPE_BIN)
	$(ENVELOPE_BIN) --selftest
