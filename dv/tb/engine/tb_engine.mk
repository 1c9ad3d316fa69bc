# Unit testbench of cl_dmem and cl_ldpc (Verilator, DPI to the C model)
BUILD ?= build
Z ?= 512

TB_ENGINE_DIR := dv/tb/engine
TB_ENGINE_Z ?= $(Z)
TB_ENGINE_OUT := $(BUILD)/tb_engine/z$(TB_ENGINE_Z)
TB_ENGINE_BIN := $(TB_ENGINE_OUT)/obj/cl_tb_engine

TB_ENGINE_RTL := \
  rtl/pkg/cl_code_pkg_z$(TB_ENGINE_Z).sv \
  rtl/pkg/cl_pkg.sv \
  rtl/pkg/cl_ldpc_pkg.sv \
  $(sort $(wildcard rtl/common/*.sv)) \
  $(sort $(wildcard rtl/dmem/*.sv)) \
  $(sort $(wildcard rtl/ldpc/*.sv))

TB_ENGINE_SV := \
  $(TB_ENGINE_DIR)/cl_tb_engine.vlt \
  dv/tb/common/cl_model_dpi_pkg.sv \
  $(TB_ENGINE_DIR)/cl_tb_engine_pkg.sv \
  $(TB_ENGINE_DIR)/cl_tb_engine.sv
TB_ENGINE_DEPS := $(TB_ENGINE_SV) $(TB_ENGINE_DIR)/cl_tb_engine_env.svh \
  $(TB_ENGINE_DIR)/cl_tb_engine_tests.svh $(TB_ENGINE_RTL) $(CL_MODEL_SRCS) $(wildcard dv/model/*.h) \
  $(wildcard dv/tb/common/*.svh)
TB_ENGINE_C := $(abspath $(CL_MODEL_SRCS))

TB_ENGINE_CFLAGS := -DCL_Z=$(TB_ENGINE_Z) -I$(abspath dv/model)
# The run-once code (constructors, reset) is compiled without optimization,
# because an optimizing build of it costs minutes and saves nothing. The rest
# is compiled at -O1, because at -O2 the Z = 512 build takes half as long
# again and its CI runs are no faster.
TB_ENGINE_OPT_FAST ?= -O1
TB_ENGINE_OPT_SLOW ?= -O0

TB_ENGINE_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_engine --build-jobs 2 --output-split-cfuncs 400 \
  +incdir+rtl/common +incdir+dv/tb/common +incdir+$(TB_ENGINE_DIR) \
  -CFLAGS "$(TB_ENGINE_CFLAGS)" -LDFLAGS "-lz -lm" \
  -MAKEFLAGS "OPT_FAST=$(TB_ENGINE_OPT_FAST) OPT_SLOW=$(TB_ENGINE_OPT_SLOW)"

# CI list, test:seed; TB_ENGINE_ARGS can add +count=N (random, wrong, perf) or +verbose
TB_ENGINE_RUNS := random:1 random:2 limit:1 wrong:1 saturate:1 early_stop:1 stop_rule:1 abort:1 erased:1 \
  load_error:1 perf:1 ecc:1
TB_ENGINE_ARGS ?=

TB_ENGINE_TEST ?= random
TB_ENGINE_SEED ?= 1

.PHONY: tb-engine tb-engine-build tb-engine-run

tb-engine-build: $(TB_ENGINE_BIN)

TB_ENGINE_COMMAND = verilator $(TB_ENGINE_VFLAGS) --Mdir $(TB_ENGINE_OUT)/obj -o cl_tb_engine \
  $(TB_ENGINE_RTL) $(TB_ENGINE_SV) $(TB_ENGINE_C)

$(TB_ENGINE_OUT)/command: FORCE
	@$(call write_if_changed,$(TB_ENGINE_COMMAND),$@)

$(TB_ENGINE_BIN): $(TB_ENGINE_OUT)/command $(TB_ENGINE_DEPS)
	$(call timed,$(TB_ENGINE_OUT)/build.time) $(TB_ENGINE_COMMAND) > $(TB_ENGINE_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_ENGINE_OUT)/build.log; exit 1; }

tb-engine-run: tb-engine-build
	mkdir -p $(TB_ENGINE_OUT)/run
	$(TB_ENGINE_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_ENGINE_SEED) \
	  +test=$(TB_ENGINE_TEST) +seed=$(TB_ENGINE_SEED) $(TB_ENGINE_ARGS) \
	  2>&1 | tee $(TB_ENGINE_OUT)/run/$(TB_ENGINE_TEST)_$(TB_ENGINE_SEED).log

# One stamp per CI run so make -j runs them side by side
TB_ENGINE_STAMPS := $(foreach r,$(TB_ENGINE_RUNS),$(TB_ENGINE_OUT)/run/$(subst :,_,$(r)).pass)

tb-engine: $(TB_ENGINE_STAMPS)
	@echo "tb-engine: $(words $(TB_ENGINE_STAMPS)) runs passed"

$(TB_ENGINE_OUT)/run/%.pass: $(TB_ENGINE_BIN)
	mkdir -p $(TB_ENGINE_OUT)/run
	test="$$(echo $* | sed 's/_[0-9]*$$//')"; seed="$$(echo $* | sed 's/.*_//')"; \
	$(call timed,$(TB_ENGINE_OUT)/run/$*.time) $(TB_ENGINE_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed \
	  +test=$$test +seed=$$seed $(TB_ENGINE_ARGS) > $(TB_ENGINE_OUT)/run/$*.log 2>&1 \
	  || { tail -n 40 $(TB_ENGINE_OUT)/run/$*.log; exit 1; }
	grep -E "passed, [0-9]+ failed|^cycles per" $(TB_ENGINE_OUT)/run/$*.log
	touch $@
