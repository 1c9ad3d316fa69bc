# Line and branch coverage of the RTL from the top-level tests, at Z = 256
COV_DIR := dv/coverage
COV_OUT := $(BUILD)/coverage
COV_Z := 256
COV_RTL_F := rtl/cl_top_z256.f
COV_BIN := $(COV_OUT)/obj/cl_tb_top
COV_MIN ?= 90
COV_OPT_FAST ?= -O1

# The CI list of tb-top and the directed tests of cl_tb_tests_cov.svh; run with
# make -j2, one test a job
COV_OWN_TESTS := cov_xor:1 cov_stops:1 cov_memory:1
COV_TESTS ?= $(TB_TOP_TESTS) $(COV_OWN_TESTS)
COV_RUN_TIMEOUT ?= 1200
COV_RTL_ENTRIES = $(call rtl_list_entries,$(COV_RTL_F))
COV_RTL_SRCS = $(filter %.sv,$(COV_RTL_ENTRIES)) \
  $(foreach d,$(patsubst +incdir+%,%,$(filter +incdir+%,$(COV_RTL_ENTRIES))),$(wildcard $(d)/*.svh))

COV_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_top -O2 --build-jobs 2 --output-split-cfuncs 400 +incdir+$(TB_TOP_DIR) \
  --coverage-line -CFLAGS "-DCL_Z=$(COV_Z) -I$(abspath dv/model)" -LDFLAGS "-lz -lm" \
  -MAKEFLAGS "OPT_FAST=$(COV_OPT_FAST) OPT_SLOW=-O0"

COV_STAMPS := $(foreach t,$(COV_TESTS),$(COV_OUT)/run/$(subst :,_,$(t)).pass)

.PHONY: coverage coverage-build coverage-runs

coverage: $(COV_OUT)/summary.txt
	@cat $(COV_OUT)/summary.txt
	PYTHONDONTWRITEBYTECODE=1 python3 $(COV_DIR)/cov_report.py --check --min $(COV_MIN) --summary $(COV_OUT)/summary.txt

coverage-build: $(COV_BIN)

coverage-runs: $(COV_STAMPS)

$(COV_BIN): $(TB_TOP_DEPS) $(CL_MODEL_SRCS) $(call rtl_list_files,$(COV_RTL_F)) $(COV_RTL_SRCS) $(TB_TOP_LINT_VLT) $(COV_DIR)/coverage.vlt
	mkdir -p $(COV_OUT)
	rm -rf $(COV_OUT)/run
	verilator $(COV_VFLAGS) --Mdir $(COV_OUT)/obj -o cl_tb_top \
	  $(TB_TOP_LINT_VLT) $(COV_DIR)/coverage.vlt -f $(COV_RTL_F) $(TB_TOP_SV) $(TB_TOP_C) \
	  > $(COV_OUT)/build.log 2>&1 || { tail -n 60 $(COV_OUT)/build.log; exit 1; }

# A run passes only with its pass line and its own coverage file
$(COV_OUT)/run/%.pass: $(COV_BIN)
	mkdir -p $(COV_OUT)/run
	rm -f $(COV_OUT)/run/$*.dat
	stem="$*"; test="$${stem%_*}"; seed="$${stem##*_}"; \
	timeout $(COV_RUN_TIMEOUT) $(COV_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$test +seed=$$seed \
	  +verilator+coverage+file+$(COV_OUT)/run/$*.dat > $(COV_OUT)/run/$*.log 2>&1 \
	  || { tail -n 40 $(COV_OUT)/run/$*.log; exit 1; }
	grep -q " passed, 0 failed" $(COV_OUT)/run/$*.log || { tail -n 20 $(COV_OUT)/run/$*.log; exit 1; }
	test -s $(COV_OUT)/run/$*.dat || { echo "coverage: no data from $*"; exit 1; }
	touch $@

$(COV_OUT)/merged.dat: $(COV_STAMPS)
	verilator_coverage --write $@ $(COV_STAMPS:.pass=.dat)

$(COV_OUT)/summary.txt: $(COV_OUT)/merged.dat $(COV_DIR)/cov_report.py $(COV_DIR)/exclusions.txt \
  $(COV_DIR)/cover_points.txt
	rm -rf $(COV_OUT)/annotated
	verilator_coverage --annotate $(COV_OUT)/annotated --annotate-all --annotate-min 1 \
	  $(COV_OUT)/merged.dat > $(COV_OUT)/annotate.log
	PYTHONDONTWRITEBYTECODE=1 python3 $(COV_DIR)/cov_report.py --dat $(COV_OUT)/merged.dat --exclusions $(COV_DIR)/exclusions.txt \
	  --cover-points $(COV_DIR)/cover_points.txt --rtl-f $(COV_RTL_F) \
	  --uncovered $(COV_OUT)/uncovered.txt --out $@
