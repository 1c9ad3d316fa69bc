# Top-level testbench of cl_top (Verilator, DPI to the C model)
BUILD ?= build
Z ?= 512

TB_TOP_DIR := dv/tb/top
# Build without XOR or without the history table, each in its own folder
TB_TOP_BUILD ?= default
TB_TOP_DEFINES_default :=
TB_TOP_DEFINES_no_xor := +define+CL_NO_XOR
TB_TOP_DEFINES_no_history := +define+CL_NO_HISTORY
# TB_TOP_MACROS=1 puts the RAM wrappers on the ASAP7 macro models, whose read
# data is random outside the cycle after a read
TB_TOP_MACROS ?= 0
TB_TOP_MODELS := $(if $(filter 1,$(TB_TOP_MACROS)),$(sort $(wildcard syn/models/*.sv)))
TB_TOP_DEFINES := $(TB_TOP_DEFINES_$(TB_TOP_BUILD)) \
  $(if $(TB_TOP_MODELS),+define+CL_ASAP7_MACROS --x-assign unique --x-initial unique $(TB_TOP_MODELS))
TB_TOP_Z ?= $(Z)
# C++ optimization of the testbench build; the run-once code takes OPT_SLOW
TB_TOP_OPT_FAST ?= -O2
TB_TOP_OPT_SLOW ?= -O0
# One folder per build, size and C++ level (default_z512_O1), so that builds
# never share objects. Anything else on the command line rebuilds in place.
TB_TOP_OUT := $(BUILD)/tb_top/$(TB_TOP_BUILD)$(if $(TB_TOP_MODELS),_macros)_z$(TB_TOP_Z)_$(subst -,,$(TB_TOP_OPT_FAST))
TB_TOP_RTL_F ?= $(if $(filter 256,$(TB_TOP_Z)),rtl/cl_top_z256.f,rtl/cl_top.f)
TB_TOP_BIN := $(TB_TOP_OUT)/obj/cl_tb_top
TB_TOP_LINT_VLT ?= $(or $(LINT_VLT),rtl/lint/verilator.vlt)
# RTL sources and the headers of the include folders, so an RTL change rebuilds
TB_TOP_RTL_ENTRIES = $(call rtl_list_entries,$(TB_TOP_RTL_F))
TB_TOP_RTL_SRCS = $(filter %.sv,$(TB_TOP_RTL_ENTRIES)) \
  $(foreach d,$(patsubst +incdir+%,%,$(filter +incdir+%,$(TB_TOP_RTL_ENTRIES))),$(wildcard $(d)/*.svh))

TB_TOP_SV := \
  $(TB_TOP_DIR)/cl_tb_top.vlt \
  $(TB_TOP_DIR)/cl_tb_pkg.sv \
  $(TB_TOP_DIR)/cl_tb_axil.sv \
  $(TB_TOP_DIR)/cl_tb_axi_mem.sv \
  $(TB_TOP_DIR)/cl_tb_sense.sv \
  $(TB_TOP_DIR)/cl_tb_top.sv
TB_TOP_DEPS := $(TB_TOP_SV) $(TB_TOP_DIR)/cl_tb_tests.svh $(TB_TOP_DIR)/cl_tb_tests_cov.svh \
  $(TB_TOP_DIR)/cl_tb_tests_stress.svh $(TB_TOP_DIR)/cl_tb_tests_status.svh $(TB_TOP_DIR)/cl_tb_tests_log.svh \
  $(TB_TOP_DIR)/cl_tb_tests_abort_port.svh $(TB_TOP_DIR)/cl_tb_tests_stall.svh \
  $(TB_TOP_DIR)/cl_tb_tests_xor_abort.svh \
  $(TB_TOP_DIR)/cl_tb_dpi.c $(TB_TOP_MODELS)
TB_TOP_C := $(abspath $(TB_TOP_DIR)/cl_tb_dpi.c $(CL_MODEL_SRCS))

TB_TOP_VFLAGS = --binary --timing --assert -Wall --timescale 1ns/100ps \
  --top-module cl_tb_top -O2 --build-jobs 2 --output-split-cfuncs 400 +incdir+$(TB_TOP_DIR) $(TB_TOP_DEFINES) \
  -CFLAGS "-DCL_Z=$(TB_TOP_Z) -I$(abspath dv/model)" -LDFLAGS "-lz -lm" \
  -MAKEFLAGS "OPT_FAST=$(TB_TOP_OPT_FAST) OPT_SLOW=$(TB_TOP_OPT_SLOW)"

# CI list, test:seed, in two parts by circulant size, the longer runs first so
# that make -j does not end on a long run; +jobs scales the job count of the
# larger tests. make tb-top-ci runs each part at its own size, make tb-top the
# whole list at TB_TOP_Z.

# Bit-exact count at the shipped size (300 completions)
TB_TOP_TESTS_Z512 := random:1
# Loads and data out that fail or stop, at two AXI beats a column
TB_TOP_TESTS_Z512 += abort:1 memory:1 errors:1
# Slot loads, two beats a column
TB_TOP_TESTS_Z512 += soft:1
# Latency target
TB_TOP_TESTS_Z512 += latency:1
# BUILD reads back the shipped size
TB_TOP_TESTS_Z512 += regs:1

# The rest, at Z = 256
TB_TOP_TESTS_Z256 := random:2 random_stops:3 watchdog:1 stall_abort:1 retry_long_sense:1 xor:1 valley:1 \
  abort_edges:1 reset_edges:1 hard_retry:1 abort_slots:1 ring_full:1 reset_mid:1 soft_slots:1 \
  soft_errors:1 soft_hold:1 xor_hold:1 soft_wrong:1 erased:1 staging_hold:1 staging_failed_sense:1 \
  staging_failed_sense_clean:1 soft_first:1 stale_generation:1 errlog:1 smoke:1
# Aborts and expiries with the sense port stalled, and stripe list errors on one beat
TB_TOP_TESTS_Z256 += abort_port:1 list_error:1
# XOR stripes aborted and expired with the sense port stalled
TB_TOP_TESTS_Z256 += xor_abort:1 xor_abort:2

TB_TOP_TESTS := $(TB_TOP_TESTS_Z512) $(TB_TOP_TESTS_Z256)
TB_TOP_ARGS ?=

# Runs outside the CI list, because the list may grow by only about three CPU
# minutes (make tb-top-extra runs them)
TB_TOP_EXTRA_TESTS := storm:1 storm:2 abort_erased:1 status_counts:1 abort_reuse:1

# Runs that fail today and stay in the list, each with its line in the
# README's known issues. They are run and reported but do not stop the build;
# one that passes says so, and should then leave this list.
TB_TOP_KNOWN_FAIL ?=
# Wall-clock limit of one run, so a run stuck outside the testbench's own cycle
# watchdog ends as a failure. A listed run gets less, because it is not
# expected to pass and must not hold up the rest of CI.
TB_TOP_RUN_TIMEOUT ?= 1800
TB_TOP_KNOWN_TIMEOUT ?= 600

TEST ?= smoke
SEED ?= 1
INIT_SEED ?= $(SEED)

# Reduced builds at Z = 256, a short list each
TB_TOP_OPTION_BUILDS := no_xor no_history
TB_TOP_OPTION_TESTS := smoke:1 hard_retry:1 retry_exhausted:1 errors:1

.PHONY: tb-top tb-top-build tb-top-run tb-top-options tb-top-extra \
  $(addprefix tb-top-option-,$(TB_TOP_OPTION_BUILDS))

tb-top-extra:
	$(MAKE) --no-print-directory tb-top TB_TOP_TESTS="$(TB_TOP_EXTRA_TESTS)"

# Seed sweep of the random and stress tests, outside CI. Every run goes even
# when another fails, and a table of all of them follows. Runs with
# TB_TOP_ARGS (+jobs=300, say) get a folder of their own.
SEEDS ?= 2 3 4 5 6 7 8
TB_TOP_SEEDS_Z ?= 256
# Longest first, for make -j
TB_TOP_SEEDS_TESTS ?= random random_stops stall_abort watchdog storm valley xor abort_erased \
  ring_full abort_edges reset_edges soft_slots reset_mid abort_reuse abort_slots soft_errors \
  erased status_counts xor_abort abort list_error
TB_TOP_SEEDS_RUNS = $(foreach t,$(TB_TOP_SEEDS_TESTS),$(addprefix $(t):,$(SEEDS)))
# Sweep runs that fail today, each with its line in the README's known issues
TB_TOP_SEEDS_KNOWN_FAIL ?=
tb_top_empty :=
tb_top_space := $(tb_top_empty) $(tb_top_empty)
TB_TOP_SEEDS_NAME = seeds$(subst =,,$(subst $(tb_top_space),,$(subst +,_,$(strip $(TB_TOP_ARGS)))))
TB_TOP_SEEDS_VARS = TB_TOP_Z=$(TB_TOP_SEEDS_Z) TB_TOP_RUN_NAME=$(TB_TOP_SEEDS_NAME) \
  TB_TOP_TESTS="$(TB_TOP_SEEDS_RUNS)" TB_TOP_KNOWN_FAIL="$(strip $(TB_TOP_KNOWN_FAIL) $(TB_TOP_SEEDS_KNOWN_FAIL))"

.PHONY: tb-top-seeds tb-top-seeds-table

tb-top-seeds:
	@$(MAKE) --no-print-directory -k tb-top $(TB_TOP_SEEDS_VARS); status=$$?; \
	$(MAKE) --no-print-directory tb-top-seeds-table $(TB_TOP_SEEDS_VARS); exit $$status

# One line per run from its log and stamp
tb-top-seeds-table:
	@printf '%-16s %4s  %-8s %11s %9s %8s %6s %10s %10s\n' test seed result completions bit-exact \
	  checks failed cycles budget
	@for run in $(TB_TOP_TESTS); do \
	  test=$${run%:*}; seed=$${run##*:}; stem=$(TB_TOP_RUN_DIR)/$${test}_$$seed; \
	  if [ -f $$stem.pass ]; then result=$$(awk '{ print ($$1 == "known") ? "known" : $$1 }' $$stem.pass); \
	  elif [ -f $$stem.log ]; then result=failed; else result="not run"; fi; \
	  set -- $$( { [ -f $$stem.log ] && cat $$stem.log; } | awk -v head="$$test seed $$seed:" \
	    'BEGIN { c = b = p = f = y = g = "-" } \
	     /^summary: .* completions read/ { c = $$5 } /^bit-exact:/ { b = $$2 } \
	     index($$0, head) == 1 && / passed, .* failed$$/ { p = $$(NF - 3); f = $$(NF - 1) } \
	     /^cycles: / { y = $$2; g = $$NF } END { print c, b, p, f, y, g }'); \
	  printf '%-16s %4s  %-8s %11s %9s %8s %6s %10s %10s\n' $$test $$seed "$$result" "$$@"; \
	done

# One target per build, so that make -j builds them side by side
tb-top-options: $(addprefix tb-top-option-,$(TB_TOP_OPTION_BUILDS))

$(addprefix tb-top-option-,$(TB_TOP_OPTION_BUILDS)): tb-top-option-%:
	@echo "tb-top build $*"
	@$(MAKE) --no-print-directory tb-top TB_TOP_BUILD=$* TB_TOP_Z=256 TB_TOP_TESTS="$(TB_TOP_OPTION_TESTS)"

tb-top-build: $(TB_TOP_BIN)

TB_TOP_COMMAND = verilator $(TB_TOP_VFLAGS) --Mdir $(TB_TOP_OUT)/obj -o cl_tb_top \
  $(TB_TOP_LINT_VLT) -f $(TB_TOP_RTL_F) $(TB_TOP_SV) $(TB_TOP_C)

$(TB_TOP_OUT)/command: FORCE
	@$(call write_if_changed,$(TB_TOP_COMMAND),$@)

$(TB_TOP_BIN): $(TB_TOP_OUT)/command $(TB_TOP_DEPS) $(CL_MODEL_SRCS) $(call rtl_list_files,$(TB_TOP_RTL_F)) \
    $(TB_TOP_RTL_SRCS) $(TB_TOP_LINT_VLT)
	$(call timed,$(TB_TOP_OUT)/build.time) $(TB_TOP_COMMAND) > $(TB_TOP_OUT)/build.log 2>&1 \
	  || { tail -n 60 $(TB_TOP_OUT)/build.log; exit 1; }

tb-top-run: tb-top-build
	mkdir -p $(TB_TOP_OUT)/run
	$(TB_TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$(INIT_SEED) +test=$(TEST) +seed=$(SEED) \
	  $(TB_TOP_ARGS) 2>&1 | tee $(TB_TOP_OUT)/run/$(TEST)_$(SEED).log

# One run from its stamp's name (test_seed) on binary $(1) with extra arguments
# $(2), its log and times beside the stamp
define tb_top_run
@mkdir -p $(@D)
@stem="$*"; test="$${stem%_*}"; seed="$${stem##*_}"; \
echo "tb-top run $$test seed $$seed"; \
case " $(subst :,_,$(TB_TOP_KNOWN_FAIL)) " in *" $$stem "*) known=1;; *) known=0;; esac; \
limit=$(TB_TOP_RUN_TIMEOUT); [ $$known = 0 ] || limit=$(TB_TOP_KNOWN_TIMEOUT); \
if $(call timed,$(@D)/$*.time) timeout $$limit $(1) +verilator+rand+reset+2 +verilator+seed+$$seed \
    +test=$$test +seed=$$seed $(TB_TOP_ARGS) $(2) > $(@D)/$*.log 2>&1; then \
  result="passed"; \
  [ $$known = 0 ] || echo "$$stem: listed as a known issue but passed; take it off TB_TOP_KNOWN_FAIL"; \
elif [ $$known = 1 ]; then \
  result="known issue: failed as listed"; \
  echo "$$stem: $$result"; tail -n 5 $(@D)/$*.log; \
else \
  tail -n 40 $(@D)/$*.log; exit 1; \
fi; \
grep -h "^latency:\|^bit-exact:" $(@D)/$*.log || true; \
grep -h "passed, .* failed" $(@D)/$*.log | tail -n 1 || true; \
echo "$$result" > $@
endef

# Runs passed and the bit-exact total over the stamps $(2)
define tb_top_summary
@echo "$(1): $$(grep -l '^passed$$' $(2) | wc -l) of $(words $(2)) runs passed"
@grep -H '^known issue' $(2) || true
@cat $(2:.pass=.log) | awk '/^bit-exact:/ { for (i = 1; i <= NF; i++) if ($$i ~ /^[0-9]+;?$$/) sum[i] += $$i; line = $$0 } \
  END { n = split(line, word, " "); out = ""; for (i = 1; i <= n; i++) out = out " " ((i in sum) ? sum[i] (word[i] ~ /;$$/ ? ";" : "") : word[i]); \
  print "$(1) total" out }'
endef

# One stamp per run so make -j runs them side by side. Runs with other
# arguments take their own folder (TB_TOP_RUN_NAME), so no stamp stands for them.
TB_TOP_RUN_NAME ?= run
TB_TOP_RUN_DIR = $(TB_TOP_OUT)/$(TB_TOP_RUN_NAME)
TB_TOP_STAMPS := $(foreach t,$(TB_TOP_TESTS),$(TB_TOP_RUN_DIR)/$(subst :,_,$(t)).pass)

tb-top: $(TB_TOP_STAMPS)
	$(call tb_top_summary,tb-top,$(TB_TOP_STAMPS))

$(TB_TOP_RUN_DIR)/%.pass: $(TB_TOP_BIN)
	$(call tb_top_run,$(TB_TOP_BIN))
