# ============================================================================
# Makefile : builds and runs the reference model self-test
# ============================================================================
BUILD   ?= ../../build/model
SVDPI   ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
CC      := gcc
CFLAGS  := -O2 -Wall -Wextra -std=c99
SEED    ?= 1

.PHONY: test clean

test: $(BUILD)/test_model
	$(BUILD)/test_model $(BUILD)/test_model.pcap $(SEED)

$(BUILD)/test_model: test_model.c kt_model.c kt_model.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(SVDPI) -o $@ test_model.c kt_model.c

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
