# ============================================================================
# Makefile : builds and runs the PCS timestamp model self-test
# ============================================================================
BUILD   ?= ../../../build/pts_model
SVDPI   ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
CC      := gcc
CFLAGS  := -O2 -Wall -Wextra -std=c99
SEED    ?= 1

.PHONY: test clean

test: $(BUILD)/test_pts_model
	$(BUILD)/test_pts_model $(SEED)

$(BUILD)/test_pts_model: test_pts_model.c kt_pts_model.c kt_pts_model.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(SVDPI) -o $@ test_pts_model.c kt_pts_model.c -lm

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
