# Unit testbench of cl_vref (Verilator, DPI to the C model)
BUILD ?= build
Z ?= 512

TB_VREF_DIR := dv/tb/vref
TB_VREF_Z ?= $(Z)
# TB_VREF_MACROS=1 builds the count table from the ASAP7 macro models, whose
# read data is random outside the cycle after a read
TB_VREF_MACROS ?= 0
TB_VREF_OUT := $(BUILD)/tb_vref/z$(TB_VREF_Z)$(if $(filter 1,$(TB_VREF_MACROS)),_macros)
TB_VREF_BIN := $(TB_VREF_OUT)/obj/cl_tb_vref
TB_VREF_SEED ?= 1

TB_VREF_RTL := \
  rtl/pkg/cl_code_pkg_z$(TB_VREF_Z).sv \
  rtl/pkg/cl_pkg.sv \
  rtl/pkg/cl_ram_tiling_pkg.sv \
  $(sort $(wildcard rtl/common/*.sv)) \
  $(if $(filter 1,$(TB_VREF_MACROS)),$(sort $(wildcard syn/models/*.sv))) \
  $(sort $(wildcard rtl/vref/*.sv))

TB_VREF_SV := $(TB_VREF_DIR)/cl_tb_vref.vlt $(TB_VREF_DIR)/cl_tb_vref.sv
TB_VREF_C := $(abspath dv/model/cl_model.c $(TB_VREF_DIR)/cl_tb_vref.c)
TB_VREF_DEPS := $(TB_VREF_SV) $(TB_VREF_RTL) $(TB_VREF_C) $(wildcard dv/model/*.h) $(wildcard dv/tb/common/*.svh)

# -O1, because for these short runs -O2 costs more build time than it saves,
# and at -O0 the runs cost more than the build saves
TB_VREF_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_vref --build-jobs 2 +incdir+rtl/common +incdir+dv/tb/common \
  $(if $(filter 1,$(TB_VREF_MACROS)),+define+CL_ASAP7_MACROS --x-assign unique --x-initial unique) \
  -CFLAGS "-DCL_Z=$(TB_VREF_Z) -I$(abspath dv/model)" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

# The stale and missing runs must fail both the request check against the
# shadow of the table and the search's check of every word it reads
TB_VREF_FAIL_RUNS := stale missing
TB_VREF_ASSERTS := cl_vref_sweep_complete cl_vref_search_count_fresh

.PHONY: tb-vref tb-vref-build

tb-vref-build: $(TB_VREF_BIN)

TB_VREF_COMMAND = verilator $(TB_VREF_VFLAGS) --Mdir $(TB_VREF_OUT)/obj -o cl_tb_vref \
  $(TB_VREF_RTL) $(TB_VREF_SV) $(TB_VREF_C)

$(TB_VREF_OUT)/command: FORCE
	@$(call write_if_changed,$(TB_VREF_COMMAND),$@)

$(TB_VREF_BIN): $(TB_VREF_OUT)/command $(TB_VREF_DEPS)
	$(call timed,$(TB_VREF_OUT)/build.time) $(TB_VREF_COMMAND) > $(TB_VREF_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_VREF_OUT)/build.log; exit 1; }

tb-vref: $(TB_VREF_BIN)
	mkdir -p $(TB_VREF_OUT)/run
	$(TB_VREF_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_VREF_SEED) \
	  +test=all +seed=$(TB_VREF_SEED) > $(TB_VREF_OUT)/run/all.log 2>&1 \
	  || { tail -n 40 $(TB_VREF_OUT)/run/all.log; exit 1; }
	tail -n 2 $(TB_VREF_OUT)/run/all.log
	for run in $(TB_VREF_FAIL_RUNS); do \
	  log=$(TB_VREF_OUT)/run/$$run.log; \
	  if $(TB_VREF_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_VREF_SEED) \
	    +verilator+error+limit+2 +test=$$run +seed=$(TB_VREF_SEED) > $$log 2>&1; then \
	    tail -n 5 $$log; echo "tb-vref: $$run run ended without failing"; exit 1; \
	  fi; \
	  for name in $(TB_VREF_ASSERTS); do \
	    grep -q "assertion $$name failed" $$log \
	      || { tail -n 5 $$log; echo "tb-vref: $$run run did not fail $$name"; exit 1; }; \
	  done; \
	  echo "tb-vref: $$run count caught by $(TB_VREF_ASSERTS)"; \
	done
