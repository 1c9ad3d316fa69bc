# Unit testbench of cl_vref (Verilator, DPI to the C model)
BUILD ?= build
Z ?= 512

TB_VREF_DIR := dv/tb/vref
TB_VREF_Z ?= $(Z)
TB_VREF_OUT := $(BUILD)/tb_vref/z$(TB_VREF_Z)
TB_VREF_BIN := $(TB_VREF_OUT)/obj/cl_tb_vref
TB_VREF_SEED ?= 1

TB_VREF_RTL := \
  rtl/pkg/cl_code_pkg_z$(TB_VREF_Z).sv \
  rtl/pkg/cl_pkg.sv \
  $(sort $(wildcard rtl/common/*.sv)) \
  $(sort $(wildcard rtl/vref/*.sv))

TB_VREF_SV := $(TB_VREF_DIR)/cl_tb_vref.vlt $(TB_VREF_DIR)/cl_tb_vref.sv
TB_VREF_C := $(abspath dv/model/cl_model.c $(TB_VREF_DIR)/cl_tb_vref.c)
TB_VREF_DEPS := $(TB_VREF_SV) $(TB_VREF_RTL) $(TB_VREF_C) $(wildcard dv/model/*.h)

TB_VREF_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_vref --build-jobs 2 +incdir+rtl/common \
  -CFLAGS "-O2 -DCL_Z=$(TB_VREF_Z) -I$(abspath dv/model)"

# The stale and missing runs must stop at the search's freshness assertion
TB_VREF_FAIL_RUNS := stale missing
TB_VREF_ASSERT := assertion cl_vref_search_count_fresh failed

.PHONY: tb-vref tb-vref-build

tb-vref-build: $(TB_VREF_BIN)

$(TB_VREF_BIN): $(TB_VREF_DEPS)
	mkdir -p $(TB_VREF_OUT)
	verilator $(TB_VREF_VFLAGS) --Mdir $(TB_VREF_OUT)/obj -o cl_tb_vref \
	  $(TB_VREF_RTL) $(TB_VREF_SV) $(TB_VREF_C) > $(TB_VREF_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_VREF_OUT)/build.log; exit 1; }

tb-vref: $(TB_VREF_BIN)
	mkdir -p $(TB_VREF_OUT)/run
	$(TB_VREF_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_VREF_SEED) \
	  +test=all +seed=$(TB_VREF_SEED) > $(TB_VREF_OUT)/run/all.log 2>&1 \
	  || { tail -n 40 $(TB_VREF_OUT)/run/all.log; exit 1; }
	tail -n 2 $(TB_VREF_OUT)/run/all.log
	for run in $(TB_VREF_FAIL_RUNS); do \
	  if $(TB_VREF_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_VREF_SEED) \
	    +test=$$run +seed=$(TB_VREF_SEED) > $(TB_VREF_OUT)/run/$$run.log 2>&1; then \
	    tail -n 5 $(TB_VREF_OUT)/run/$$run.log; echo "tb-vref: $$run run ended without the assertion"; exit 1; \
	  fi; \
	  grep -q "$(TB_VREF_ASSERT)" $(TB_VREF_OUT)/run/$$run.log \
	    || { tail -n 5 $(TB_VREF_OUT)/run/$$run.log; echo "tb-vref: $$run run failed elsewhere"; exit 1; }; \
	  echo "tb-vref: $$run count caught by the assertion"; \
	done
