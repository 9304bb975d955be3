# ============================================================================
# Makefile : time-of-day model self-test and servo loop figures
# ============================================================================
BUILD   ?= ../../../build/tod_model
SVDPI   ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
CC      := gcc
CFLAGS  := -O2 -Wall -Wextra -std=c99
SEED    ?= 1
RUNS    ?= 200

.PHONY: test self-test loop clean

# One recipe, so the loop figures run after a passing self-test and their
# summary line is the last one
test: $(BUILD)/test_tod_model $(BUILD)/loop_tod
	$(BUILD)/test_tod_model $(SEED)
	$(BUILD)/loop_tod $(SEED) $(RUNS)

self-test: $(BUILD)/test_tod_model
	$(BUILD)/test_tod_model $(SEED)

loop: $(BUILD)/loop_tod
	$(BUILD)/loop_tod $(SEED) $(RUNS)

$(BUILD)/test_tod_model: test_tod_model.c kt_tod_model.c kt_tod_model.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(SVDPI) -o $@ test_tod_model.c kt_tod_model.c

$(BUILD)/loop_tod: loop_tod.c kt_tod_model.c kt_tod_model.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(SVDPI) -o $@ loop_tod.c kt_tod_model.c

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
