# Unit testbench of cl_xor (Verilator), and the check of the generated K
# against the C model's encoder
BUILD ?= build
Z ?= 512

TB_XOR_DIR := dv/tb/xor
TB_XOR_Z ?= $(Z)
TB_XOR_OUT := $(BUILD)/tb_xor/z$(TB_XOR_Z)
TB_XOR_BIN := $(TB_XOR_OUT)/obj/cl_tb_xor
TB_XOR_SEEDS ?= 1 2 3

TB_XOR_RTL := \
  rtl/pkg/cl_code_pkg_z$(TB_XOR_Z).sv \
  rtl/pkg/cl_pkg.sv \
  rtl/pkg/cl_job_pkg.sv \
  rtl/common/cl_fifo.sv \
  rtl/common/cl_ram_1p.sv \
  rtl/common/cl_secded_enc.sv \
  rtl/common/cl_secded_dec.sv \
  rtl/common/cl_secded_word.sv \
  rtl/common/cl_ram_ecc_group.sv \
  rtl/common/cl_ram_ecc_1p.sv \
  rtl/common/cl_ecc_seen.sv \
  $(sort $(wildcard rtl/xor/*.sv))

TB_XOR_SV := $(TB_XOR_DIR)/cl_tb_xor.vlt $(TB_XOR_DIR)/cl_tb_xor.sv
TB_XOR_DEPS := $(TB_XOR_SV) $(TB_XOR_RTL) $(wildcard dv/tb/common/*.svh)

# The runs take seconds, so the C++ is compiled without optimization
TB_XOR_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_xor --build-jobs 2 +incdir+rtl/common +incdir+dv/tb/common -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

TB_XOR_K_CHECK := $(TB_XOR_OUT)/cl_xor_k_check

# Runs that break the member protocol and must fail the named assertion
TB_XOR_FAIL_RUNS := bad_order:cl_xor_beat_column_order bad_owner:cl_xor_beat_held

.PHONY: tb-xor tb-xor-build

tb-xor-build: $(TB_XOR_BIN)

TB_XOR_COMMAND = verilator $(TB_XOR_VFLAGS) --Mdir $(TB_XOR_OUT)/obj -o cl_tb_xor $(TB_XOR_RTL) $(TB_XOR_SV)

$(TB_XOR_OUT)/command: FORCE
	@$(call write_if_changed,$(TB_XOR_COMMAND),$@)

$(TB_XOR_BIN): $(TB_XOR_OUT)/command $(TB_XOR_DEPS)
	$(call timed,$(TB_XOR_OUT)/build.time) $(TB_XOR_COMMAND) > $(TB_XOR_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_XOR_OUT)/build.log; exit 1; }

$(TB_XOR_K_CHECK): $(TB_XOR_DIR)/cl_xor_k_check.c $(MODEL_BUILD)/z$(TB_XOR_Z)/libcl_model.a $(MODEL_HEADERS)
	mkdir -p $(TB_XOR_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -DCL_Z=$(TB_XOR_Z) -o $@ $< $(MODEL_BUILD)/z$(TB_XOR_Z)/libcl_model.a $(MODEL_LIBS)

tb-xor: $(TB_XOR_BIN) $(TB_XOR_K_CHECK)
	$(TB_XOR_K_CHECK)
	mkdir -p $(TB_XOR_OUT)/run
	for seed in $(TB_XOR_SEEDS); do \
	  log=$(TB_XOR_OUT)/run/seed$$seed.log; \
	  $(TB_XOR_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed > $$log 2>&1 \
	    || { tail -n 40 $$log; echo "tb-xor: seed $$seed failed"; exit 1; }; \
	  grep -h "full rate\|list rate\|random:\|tb_xor:" $$log; \
	done
	for run in $(TB_XOR_FAIL_RUNS); do \
	  test=$${run%%:*}; name=$${run#*:}; log=$(TB_XOR_OUT)/run/$$test.log; \
	  if $(TB_XOR_BIN) +verilator+rand+reset+2 +verilator+seed+1 \
	    +test=$$test +seed=1 > $$log 2>&1; then \
	    tail -n 5 $$log; echo "tb-xor: $$test run ended without failing"; exit 1; \
	  fi; \
	  grep -q "assertion $$name failed" $$log \
	    || { tail -n 5 $$log; echo "tb-xor: $$test run did not fail $$name"; exit 1; }; \
	  echo "tb-xor: $$test caught by $$name"; \
	done
