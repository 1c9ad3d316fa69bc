# Line and branch coverage of the RTL from the top-level tests, at Z = 256
COV_DIR := dv/coverage
COV_OUT := $(BUILD)/coverage
COV_Z := 256
COV_RTL_F := rtl/cl_top_z256.f
COV_BIN := $(COV_OUT)/obj/cl_tb_top
COV_MIN ?= 90
COV_OPT_FAST ?= -O1

# The runs of the CI list that reach a line or branch arm that no other run
# reaches, the tests that hold cover points, the directed tests of
# cl_tb_tests_cov.svh, and soft_errors, which with soft_slots alone reaches two
# branch arms of cl_sense_plan, longest first. The other runs of the CI list add
# no record to the merged data on this tree (make coverage-sole with
# COV_TESTS='$(COV_TESTS_ALL)' shows what each run alone reaches).
COV_OWN_TESTS := cov_xor:1 cov_stops:1 cov_memory:1 staging_wrong_job:1
COV_TESTS ?= random:2 random_stops:3 abort:1 xor:1 cov_xor:1 cov_stops:1 memory:1 \
  soft_errors:1 soft_hold:1 cov_memory:1 staging_wrong_job:1 regs:1
COV_TESTS_ALL = $(TB_TOP_TESTS) $(COV_OWN_TESTS)
COV_RUN_TIMEOUT ?= 1200
# Runs that fail today, each with its line in the README's known issues. Their
# checks still run and print, and their coverage is merged.
COV_KNOWN_FAIL ?=
COV_RTL_ENTRIES = $(call rtl_list_entries,$(COV_RTL_F))
COV_RTL_SRCS = $(filter %.sv,$(COV_RTL_ENTRIES)) \
  $(foreach d,$(patsubst +incdir+%,%,$(filter +incdir+%,$(COV_RTL_ENTRIES))),$(wildcard $(d)/*.svh))

COV_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_top -O2 --build-jobs 2 --output-split-cfuncs 400 +incdir+$(TB_TOP_DIR) \
  --coverage-line -CFLAGS "-DCL_Z=$(COV_Z) -I$(abspath dv/model)" -LDFLAGS "-lz -lm" \
  -MAKEFLAGS "OPT_FAST=$(COV_OPT_FAST) OPT_SLOW=-O0"

COV_STAMPS := $(foreach t,$(COV_TESTS),$(COV_OUT)/run/$(subst :,_,$(t)).pass)

.PHONY: coverage coverage-build coverage-runs

coverage-build: $(COV_BIN)

coverage-runs: $(COV_STAMPS)

COV_COMMAND = verilator $(COV_VFLAGS) --Mdir $(COV_OUT)/obj -o cl_tb_top \
  $(TB_TOP_LINT_VLT) $(COV_DIR)/coverage.vlt -f $(COV_RTL_F) $(TB_TOP_SV) $(TB_TOP_C)

$(COV_OUT)/command: FORCE
	@$(call write_if_changed,$(COV_COMMAND),$@)

$(COV_BIN): $(COV_OUT)/command $(TB_TOP_DEPS) $(CL_MODEL_SRCS) $(call rtl_list_files,$(COV_RTL_F)) $(COV_RTL_SRCS) \
    $(TB_TOP_LINT_VLT) $(COV_DIR)/coverage.vlt
	rm -rf $(COV_OUT)/run
	$(call timed,$(COV_OUT)/build.time) $(COV_COMMAND) > $(COV_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(COV_OUT)/build.log; exit 1; }

# A run passes only with its pass line and its own coverage file
$(COV_OUT)/run/%.pass: $(COV_BIN)
	mkdir -p $(COV_OUT)/run
	rm -f $(COV_OUT)/run/$*.dat
	stem="$*"; test="$${stem%_*}"; seed="$${stem##*_}"; \
	/usr/bin/time -f "%e %U %S" -o $(COV_OUT)/run/$*.time timeout $(COV_RUN_TIMEOUT) $(COV_BIN) \
	  +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$test +seed=$$seed $(COV_ARGS_$*) \
	  +verilator+coverage+file+$(COV_OUT)/run/$*.dat $(if $(filter $*,$(subst :,_,$(COV_KNOWN_FAIL))),+known_issue) \
	  > $(COV_OUT)/run/$*.log 2>&1 || { tail -n 40 $(COV_OUT)/run/$*.log; exit 1; }
	$(if $(filter $*,$(subst :,_,$(COV_KNOWN_FAIL))),grep -h "FAIL\|listed as a known issue" $(COV_OUT)/run/$*.log; \
	  echo "$*: known issue; its coverage is still merged",grep -q " passed, 0 failed" $(COV_OUT)/run/$*.log \
	  || { tail -n 20 $(COV_OUT)/run/$*.log; exit 1; })
	test -s $(COV_OUT)/run/$*.dat || { echo "coverage: no data from $*"; exit 1; }
	touch $@

# The listed runs merged, and from verilator_coverage's lcov files every line
# under a point (DA records) and every branch arm (BRDA records). The annotated
# copy is for reading only. Each call merges again, so a changed list counts.
coverage: $(COV_STAMPS)
	rm -rf $(COV_OUT)/annotated $(COV_OUT)/summary.txt
	verilator_coverage --write $(COV_OUT)/merged.dat $(COV_STAMPS:.pass=.dat)
	verilator_coverage --write-info $(COV_OUT)/lines.info $(COV_OUT)/merged.dat > /dev/null
	verilator_coverage --write-info $(COV_OUT)/branches.info --filter-type branch \
	  $(COV_OUT)/merged.dat > /dev/null
	verilator_coverage --annotate $(COV_OUT)/annotated --annotate-all --annotate-min 1 \
	  $(COV_OUT)/merged.dat > /dev/null
	PYTHONDONTWRITEBYTECODE=1 python3 $(COV_DIR)/cov_report.py --min $(COV_MIN) \
	  --lines $(COV_OUT)/lines.info --branches $(COV_OUT)/branches.info --rtl-f $(COV_RTL_F) \
	  --exclusions $(COV_DIR)/exclusions.txt --cover-points $(COV_DIR)/cover_points.txt \
	  --uncovered $(COV_OUT)/uncovered.txt --summary $(COV_OUT)/summary.txt > /dev/null \
	  || { cat $(COV_OUT)/summary.txt 2>/dev/null; rm -f $(COV_OUT)/summary.txt; exit 1; }
	awk '{ cpu += $$2 + $$3 } END { printf "CPU time: %.0f s, the build and %d runs\n", cpu, NR - 1 }' \
	  $(COV_OUT)/build.time $(COV_STAMPS:.pass=.time) >> $(COV_OUT)/summary.txt
	@grep -q "^total line" $(COV_OUT)/summary.txt && grep -q "^Cover points of the test plan" \
	  $(COV_OUT)/summary.txt || { echo "coverage: the summary lacks its totals or cover points"; exit 1; }
	@cat $(COV_OUT)/summary.txt

# Per run, the records that it alone reaches among the listed runs, and what
# those runs, the cover point owners and COV_OWN_TESTS together miss
# (make coverage-sole COV_TESTS='$(COV_TESTS_ALL)')
COV_SOLE_RUNS := $(foreach t,$(COV_TESTS),$(subst :,_,$(t)))

.PHONY: coverage-sole

$(COV_OUT)/sole/%.lines.info: $(COV_OUT)/run/%.pass
	mkdir -p $(COV_OUT)/sole
	verilator_coverage --write-info $@ $(COV_OUT)/run/$*.dat > /dev/null
	verilator_coverage --write-info $(COV_OUT)/sole/$*.branches.info --filter-type branch \
	  $(COV_OUT)/run/$*.dat > /dev/null

coverage-sole: coverage $(foreach r,$(COV_SOLE_RUNS),$(COV_OUT)/sole/$(r).lines.info)
	PYTHONDONTWRITEBYTECODE=1 python3 $(COV_DIR)/cov_report.py --min 0 \
	  --lines $(COV_OUT)/lines.info --branches $(COV_OUT)/branches.info --rtl-f $(COV_RTL_F) \
	  --exclusions $(COV_DIR)/exclusions.txt --cover-points $(COV_DIR)/cover_points.txt \
	  --uncovered $(COV_OUT)/sole/uncovered.txt --summary $(COV_OUT)/sole/summary.txt \
	  $(foreach r,$(COV_SOLE_RUNS),--run $(r) $(COV_OUT)/sole/$(r).lines.info \
	  $(COV_OUT)/sole/$(r).branches.info) --owner $(subst :,_,$(COV_OWN_TESTS)) \
	  --sole $(COV_OUT)/sole/records.txt > /dev/null
	@cat $(COV_OUT)/sole/records.txt
