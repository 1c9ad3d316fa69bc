# Carlingford-LDPC build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
Z ?= 512
VENV := $(BUILD)/venv
PYTHON := $(VENV)/bin/python

RTL_F := rtl/cl_top.f
RTL_F_Z256 := rtl/cl_top_z256.f

# A file list with its nested -f lists expanded, and the list files it reads
rtl_list_entries = $(foreach entry,$(shell sed 's/^-f  */-f:/' $(1)),$(if $(filter -f:%,$(entry)),$(call rtl_list_entries,$(entry:-f:%=%)),$(entry)))
rtl_list_files = $(1) $(foreach list,$(shell sed -n 's/^-f  *//p' $(1)),$(call rtl_list_files,$(list)))
LINT_VLT := rtl/lint/verilator.vlt

# A build's command line goes into a file beside it, rewritten only when it
# changes, so that a build made with other flags is rebuilt and never reused
write_if_changed = mkdir -p $(dir $(2)); echo '$(1)' | cmp -s - $(2) || echo '$(1)' > $(2)

# Wall, user and system seconds of a build, kept beside it
timed = /usr/bin/time -f "%e %U %S" -o $(1)

# Shipped build first; the reduced builds are linted and tested, never shipped
BUILDS := default no_history no_xor
DEFINES_default :=
DEFINES_no_history := +define+CL_NO_HISTORY
DEFINES_no_xor := +define+CL_NO_XOR
SLANG_DEFINES_default :=
SLANG_DEFINES_no_history := -DCL_NO_HISTORY
SLANG_DEFINES_no_xor := -DCL_NO_XOR

# Top-level testbench C++ level. At -O1 the Z = 512 build takes about 9
# minutes of CPU time, against 31 for its CI list.
TB_TOP_OPT_FAST ?= -O1

include dv/model/model.mk
include dv/tb/engine/tb_engine.mk
include dv/tb/top/tb_top.mk
include dv/tb/vref/tb_vref.mk
include dv/tb/xor/tb_xor.mk
include dv/tb/sched/tb_sched.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include syn/synth.mk
include pnr/pnr.mk

.PHONY: FORCE help setup lint lint-verilator lint-slang $(addprefix lint-verilator-,$(BUILDS)) \
  $(addprefix lint-slang-,$(BUILDS)) elab test tb-top-ci tb-top-reduced code-check ci clean

help:
	@echo "targets: lint elab test ci | model-test code-check tb-engine tb-vref tb-xor tb-sched tb-top tb-top-ci tb-top-options | perf-soft perf-hard | formal coverage | mutants | synth"

setup: $(VENV)/.ready

$(VENV)/.ready:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet numpy galois
	touch $@

lint: lint-verilator lint-slang

# One target per build, so that make -j lints them side by side
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-slang: $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "verilator lint: $*"
	verilator --lint-only -Wall $(LINT_VLT) -f $(RTL_F) --top-module cl_top $(DEFINES_$*)

# slang runs its extra warnings as errors. A unique case keeps its default arm
# so an illegal state still has a defined next state, so that one is off.
$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "slang lint: $*"
	slang --quiet -Wextra -Wno-case-redundant-default -Werror -f $(RTL_F) --top cl_top $(SLANG_DEFINES_$*)

# Whole design through Yosys: no latch, no combinational loop, no undriven or
# multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "\
	  read_slang -DSYNTHESIS -f $(RTL_F) --top cl_top; \
	  hierarchy -check -top cl_top; proc; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  stat -top cl_top" 
	@grep -q "End of script" $(BUILD)/elab/yosys.log
	@echo "elab: clean"

code-check: setup
	$(PYTHON) dv/code/cl_code_design.py --z 512 --out-sv rtl/pkg/cl_code_pkg_z512.sv \
	  --out-c dv/model/cl_code_z512.h --cases dv/tests/cases/codewords_z512.hex --check
	$(PYTHON) dv/code/cl_code_design.py --z 256 --out-sv rtl/pkg/cl_code_pkg_z256.sv \
	  --out-c dv/model/cl_code_z256.h --cases dv/tests/cases/codewords_z256.hex --check

# The two C-model performance runs of 10,000 codewords each add about a
# minute and a half of CPU time
test: code-check model-test tb-engine tb-vref tb-xor tb-sched tb-top-ci tb-top-reduced \
  perf-soft perf-hard

# The CI list of the top-level testbench at both sizes. The Z = 256 part runs
# on the coverage build, which make ci needs anyway, so it costs no build of
# its own. A run that the coverage list holds too is taken from the coverage
# stage rather than run twice, unless it is listed as a known issue.
TB_TOP_CI_OUT := $(BUILD)/tb_top/ci_z256
TB_TOP_CI_SHARED := $(filter-out $(TB_TOP_KNOWN_FAIL),$(filter $(COV_TESTS),$(TB_TOP_TESTS_Z256)))
tb_top_ci_stamps = $(foreach t,$(2),$(1)/$(subst :,_,$(t)).pass)
TB_TOP_CI_Z512_STAMPS := $(call tb_top_ci_stamps,$(TB_TOP_OUT)/run,$(TB_TOP_TESTS_Z512))
TB_TOP_CI_Z256_STAMPS := $(call tb_top_ci_stamps,$(TB_TOP_CI_OUT),$(TB_TOP_TESTS_Z256))

tb-top-ci: $(TB_TOP_CI_Z512_STAMPS) $(TB_TOP_CI_Z256_STAMPS)
	$(call tb_top_summary,tb-top Z = 512,$(TB_TOP_CI_Z512_STAMPS))
	$(call tb_top_summary,tb-top Z = 256,$(TB_TOP_CI_Z256_STAMPS))

$(call tb_top_ci_stamps,$(TB_TOP_CI_OUT),$(filter-out $(TB_TOP_CI_SHARED),$(TB_TOP_TESTS_Z256))): \
    $(TB_TOP_CI_OUT)/%.pass: $(COV_BIN)
	$(call tb_top_run,$(COV_BIN),+verilator+coverage+file+$(@D)/$*.dat)

$(call tb_top_ci_stamps,$(TB_TOP_CI_OUT),$(TB_TOP_CI_SHARED)): $(TB_TOP_CI_OUT)/%.pass: $(COV_OUT)/run/%.pass
	@mkdir -p $(@D)
	cp $(COV_OUT)/run/$*.log $(@D)/$*.log
	@grep -h "^bit-exact:" $(@D)/$*.log || true
	echo passed > $@

# The builds without XOR and without the history table run their short list
# at Z = 256 in make test. Their testbench C++ is compiled at -Og, which builds
# in about two thirds of the time of -O1 and runs these tests about a sixth
# slower. At -O0 the build is no faster and the runs take six times as long.
TB_TOP_REDUCED_OPT := -Og

tb-top-reduced:
	$(MAKE) --no-print-directory tb-top-options TB_TOP_OPT_FAST=$(TB_TOP_REDUCED_OPT)

# Mutant rows that run in CI, by unit, once the unit's own tests pass. The
# rows of one testbench build share one planted copy, so CI builds the Z = 256
# top-level and engine testbenches once each for all of them. The stage runs
# after the others with as many jobs as make was given (two without -j).
MUTANT_UNITS_CI := axi common descr dmem ldpc post regs sched sense soft top
MUTANT_JOBS_CI = $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),2)
MUTANT_TIMEOUT_CI := 600

# make -j starts the longest chains first: the Z = 512 top-level build and its
# runs, the coverage build with the Z = 256 top-level runs, the Z = 512 engine
# testbench build and its runs, and elab
ci: tb-top-ci tb-engine coverage elab lint test formal
	$(MAKE) mutants MUTANT_UNITS="$(MUTANT_UNITS_CI)" MUTANT_JOBS=$(MUTANT_JOBS_CI) \
	  MUTANT_TIMEOUT=$(MUTANT_TIMEOUT_CI)

clean:
	rm -rf $(BUILD)

FORCE:
