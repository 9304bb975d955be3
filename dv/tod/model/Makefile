# ============================================================================
# Makefile : builds and runs the time-of-day model self-test and loop figures
# ============================================================================
BUILD   ?= ../../../build/tod_model
SVDPI   ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
CC      := gcc
CFLAGS  := -O2 -Wall -Wextra -std=c99
SEED    ?= 1

.PHONY: test loop clean

test: $(BUILD)/test_tod_model
	$(BUILD)/test_tod_model $(SEED)

$(BUILD)/test_tod_model: test_tod_model.c kt_tod_model.c kt_tod_model.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(SVDPI) -o $@ test_tod_model.c kt_tod_model.c

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
