# Unit testbench of cl_sched (Verilator)
BUILD ?= build

TB_SCHED_DIR := dv/tb/sched
TB_SCHED_OUT := $(BUILD)/tb_sched
TB_SCHED_BIN := $(TB_SCHED_OUT)/obj/cl_tb_sched
TB_SCHED_TESTS ?= soft_wrap xor_wrap sense_wrap decode_wrap valley_wrap cpl_wrap sense_fill \
  reset_offer watchdog_age desc_hold sense_abort sense_timeout sense_abort_all

# The scheduler does not depend on the circulant size, so the smaller code
# package is enough
TB_SCHED_RTL := \
  rtl/pkg/cl_code_pkg_z256.sv \
  rtl/pkg/cl_pkg.sv \
  rtl/pkg/cl_reg_pkg.sv \
  rtl/pkg/cl_ram_tiling_pkg.sv \
  rtl/pkg/cl_job_pkg.sv \
  $(sort $(wildcard rtl/common/*.sv)) \
  $(sort $(wildcard rtl/sched/*.sv))

TB_SCHED_SV := $(TB_SCHED_DIR)/cl_tb_sched.vlt $(TB_SCHED_DIR)/cl_tb_sched.sv
TB_SCHED_DEPS := $(TB_SCHED_SV) $(TB_SCHED_RTL) $(wildcard dv/tb/common/*.svh)

# The runs take seconds, so the C++ is compiled without optimization
TB_SCHED_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_sched --build-jobs 2 +incdir+rtl/common +incdir+dv/tb/common \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

.PHONY: tb-sched tb-sched-build

tb-sched-build: $(TB_SCHED_BIN)

$(TB_SCHED_BIN): $(TB_SCHED_DEPS)
	mkdir -p $(TB_SCHED_OUT)
	verilator $(TB_SCHED_VFLAGS) --Mdir $(TB_SCHED_OUT)/obj -o cl_tb_sched \
	  $(TB_SCHED_RTL) $(TB_SCHED_SV) > $(TB_SCHED_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_SCHED_OUT)/build.log; exit 1; }

tb-sched: $(TB_SCHED_BIN)
	mkdir -p $(TB_SCHED_OUT)/run
	for test in $(TB_SCHED_TESTS); do \
	  log=$(TB_SCHED_OUT)/run/$$test.log; \
	  $(TB_SCHED_BIN) +verilator+rand+reset+2 +verilator+seed+1 +test=$$test > $$log 2>&1 \
	    || { tail -n 40 $$log; echo "tb-sched: $$test failed"; exit 1; }; \
	  grep -h "tb_sched:" $$log; \
	done
