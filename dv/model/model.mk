# C reference model: unit tests, performance runs, sources for DPI builds
MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
MODEL_BUILD := $(BUILD)/model
MODEL_CASES := $(MODEL_DIR)/../tests/cases

CL_MODEL_SRCS := $(MODEL_DIR)/cl_model.c $(MODEL_DIR)/cl_decoder.c $(MODEL_DIR)/cl_nand.c \
                 $(MODEL_DIR)/cl_ladder.c $(MODEL_DIR)/cl_model_dpi.c

MODEL_LIB_SRCS := $(filter-out %/cl_model_dpi.c,$(CL_MODEL_SRCS))
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h) $(MODEL_DIR)/tests/cl_test.h
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra -I$(MODEL_DIR)
MODEL_LIBS := -lz -lm
MODEL_TESTS := crc code lfsr decoder nand valley xor ladder
MODEL_ZS := 512 256

# Performance runs: 10,000 codewords each at the shipped circulant size
MODEL_PERF_Z ?= 512
MODEL_PERF_COUNT ?= 10000
MODEL_PERF_SEED ?= 1
MODEL_PERF_THREADS ?= $(shell nproc 2>/dev/null || echo 1)
MODEL_PERF := $(MODEL_BUILD)/z$(MODEL_PERF_Z)/cl_perf

# The unit tests link one library per size, compiled once
define MODEL_Z_RULES
$(MODEL_BUILD)/z$(1)/lib/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $$(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DCL_Z=$(1) -c -o $$@ $$<

$(MODEL_BUILD)/z$(1)/libcl_model.a: $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/z$(1)/lib/%.o,$(MODEL_LIB_SRCS))
	rm -f $$@
	ar rcs $$@ $$^

$(MODEL_BUILD)/z$(1)/test_%: $(MODEL_DIR)/tests/test_%.c $(MODEL_BUILD)/z$(1)/libcl_model.a $(MODEL_HEADERS)
	@mkdir -p $$(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DCL_Z=$(1) -o $$@ $$< $(MODEL_BUILD)/z$(1)/libcl_model.a $(MODEL_LIBS)

$(MODEL_BUILD)/z$(1)/cl_perf: $(MODEL_DIR)/tools/cl_perf.c $(MODEL_LIB_SRCS) $(MODEL_HEADERS)
	@mkdir -p $$(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -DCL_Z=$(1) -pthread -o $$@ $$< $(MODEL_LIB_SRCS) $(MODEL_LIBS)
endef
$(foreach z,$(MODEL_ZS),$(eval $(call MODEL_Z_RULES,$(z))))

MODEL_TEST_BINS := $(foreach z,$(MODEL_ZS),$(addprefix $(MODEL_BUILD)/z$(z)/test_,$(MODEL_TESTS)))

.PHONY: model-test perf-soft perf-hard

# Every test runs even after a failure; the target fails if any did
model-test: $(MODEL_TEST_BINS)
	@failed=0; \
	for z in $(MODEL_ZS); do \
	  for t in $(MODEL_TESTS); do \
	    echo "model test $$t, Z = $$z"; \
	    $(MODEL_BUILD)/z$$z/test_$$t $(MODEL_CASES)/codewords_z$$z.hex || failed=1; \
	  done; \
	done; \
	exit $$failed

perf-soft: $(MODEL_PERF)
	$(MODEL_PERF) --mode soft3 --ber 0.8 --count $(MODEL_PERF_COUNT) --seed $(MODEL_PERF_SEED) \
	  --threads $(MODEL_PERF_THREADS)

perf-hard: $(MODEL_PERF)
	$(MODEL_PERF) --mode hard --ber 0.35 --count $(MODEL_PERF_COUNT) --seed $(MODEL_PERF_SEED) \
	  --threads $(MODEL_PERF_THREADS)
