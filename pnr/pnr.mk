# Layout of each unit with the stock flow on ASAP7 at 384 MHz, and the
# gate-level checks of a unit's netlist, outside CI
PNR_WORK ?= $(abspath ../pnr_runs)
# PNR_UNIT names builds or units of pnr/units.txt, all of them if empty
PNR_UNIT ?=
PNR_LIST = $(shell awk -v only=" $(PNR_UNIT) " '!/^\#/ && NF && (only == "  " \
  || index(only, " " $$1 " ") || index(only, " " $$2 " ")) { print $$1 }' pnr/units.txt)

.PHONY: pnr pnr-report gate-netlist gate-smoke gate-xreset

pnr:
	@status=0; \
	for build in $(PNR_LIST); do \
	  PNR_WORK=$(PNR_WORK) pnr/pnr.sh $$build || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report PNR_UNIT="$(PNR_UNIT)" || status=1; \
	exit $$status

# PNR_REPORT_FORMAT=rst prints the table for the documents
PNR_REPORT_FORMAT ?=

pnr-report:
	python3 pnr/pnr_report.py --units pnr/units.txt --work $(PNR_WORK) \
	  $(if $(filter rst,$(PNR_REPORT_FORMAT)),--rst) $(PNR_UNIT)

# Gate level. Each unit of UNIT is synthesized by the flow at the testbench's
# Z and its netlist takes the place of its RTL in the top, whose own few cells
# stay RTL. UNIT=all names every unit of cl_top.
UNIT ?= cl_vref
GATE_TOP_UNITS := cl_regs cl_sched cl_sense cl_vref cl_soft cl_dmem cl_ldpc cl_ldpc_lanes \
  cl_post cl_xor cl_axi
GATE_UNITS = $(if $(filter all,$(UNIT)),$(GATE_TOP_UNITS),$(UNIT))
GATE_Z ?= 256
GATE_VARIANT := gate_z$(GATE_Z)
gate_netlist = $(abspath $(PNR_WORK))/$(1)/results/asap7/$(1)/$(GATE_VARIANT)/1_2_yosys.v
GATE_FLOW_NETLISTS = $(foreach unit,$(GATE_UNITS),$(call gate_netlist,$(unit)))
GATE_NETLIST ?= $(GATE_FLOW_NETLISTS)
gate_empty :=
gate_comma := ,
GATE_NAME = $(if $(filter all,$(UNIT)),all,$(subst $(gate_empty) $(gate_empty),-,$(strip $(GATE_UNITS))))
GATE_DIR = $(BUILD)/gate/$(GATE_NAME)_z$(GATE_Z)
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
# Verilator takes the flop cells from pnr/gate_flops.sv, Icarus the platform's
GATE_SEQ_CELLS = $(wildcard $(GATE_CELL_DIR)/*SEQ_RVT*.v)
GATE_SIM_CELLS = $(filter-out $(GATE_SEQ_CELLS),$(GATE_CELLS)) pnr/gate_flops.sv
GATE_TESTS ?= smoke:1
GATE_RTL_F := $(if $(filter 256,$(GATE_Z)),rtl/cl_top_z256.f,rtl/cl_top.f)

# The lane groups of both engines share one netlist, synthesized once.
# The engine netlist keeps the parameters of its lane group instances, which
# the lane group netlist does not have, so they are dropped.
GATE_BLACKBOXES_cl_ldpc := cl_ldpc_lanes
# The top's own cells, for the reset check of the whole netlist
GATE_BLACKBOXES_cl_top := $(filter-out cl_ldpc_lanes,$(GATE_TOP_UNITS))
GATE_PARAMS_cl_ldpc_lanes := LANES=64
# Other units are synthesized at their defaults (-), because an empty
# PNR_TOP_PARAMS takes the reduced parameters of the layout build of the same
# name in pnr/units.txt, as for cl_soft.

gate-netlist:
	PNR_WORK=$(PNR_WORK) PNR_Z=$(GATE_Z) PNR_VARIANT=$(GATE_VARIANT) \
	  PNR_TARGET=$(call gate_netlist,$(UNIT)) PNR_TOP_PARAMS=$(or $(GATE_PARAMS_$(UNIT)),-) \
	  SYNTH_BLACKBOXES="$(GATE_BLACKBOXES_$(UNIT))" \
	  pnr/pnr.sh $(UNIT)
	$(if $(GATE_BLACKBOXES_$(UNIT)),python3 syn/strip_black_box_params.py \
	  $(call gate_netlist,$(UNIT)) $(subst $(gate_empty) $(gate_empty),$(gate_comma),$(strip $(GATE_BLACKBOXES_$(UNIT)))))

GATE_ALL_NETLISTS = $(sort $(foreach unit,cl_top $(GATE_TOP_UNITS),$(call gate_netlist,$(unit))))

$(GATE_ALL_NETLISTS): %/1_2_yosys.v:
	$(MAKE) --no-print-directory gate-netlist UNIT=$(notdir $(*D)) GATE_Z=$(GATE_Z)

# Each unit netlist is verilated alone into a library behind a wrapper module
# of the same name (--lib-create), and the testbench takes the wrappers and
# libraries in place of the netlists. A build then needs the memory of its
# largest netlist, not of all of them, and the lane group netlist is built
# once for its eight instances in the engine netlist. GATE_SPLIT=0 puts the
# netlists straight into the testbench build instead.
GATE_SPLIT ?= 1
# A unit's library is kept per Z and shared by the builds that name the unit
GATE_LIB_DIR = $(BUILD)/gate/lib_z$(GATE_Z)
gate_pairs = $(join $(addsuffix :,$(GATE_UNITS)),$(GATE_NETLIST))
gate_unit_netlist = $(patsubst $(1):%,%,$(filter $(1):%,$(gate_pairs)))
gate_lib = $(abspath $(GATE_LIB_DIR)/$(1)/lib$(1).a)
gate_wrapper = $(GATE_LIB_DIR)/$(1)/$(1).sv
gate_inner = $(filter $(GATE_BLACKBOXES_$(1)),$(GATE_UNITS))
GATE_MODELS = $(sort $(wildcard syn/models/*.sv))
GATE_MISSING = $(if $(filter 1,$(GATE_SPLIT)),$(filter-out $(GATE_UNITS), \
  $(foreach unit,$(GATE_UNITS),$(GATE_BLACKBOXES_$(unit)))))
# Units instantiated by another unit netlist stay out of the top's list, and
# a library comes before the libraries it calls when linked
GATE_OUTER = $(filter-out $(foreach unit,$(GATE_UNITS),$(call gate_inner,$(unit))),$(GATE_UNITS))
GATE_LINK = $(foreach unit,$(GATE_OUTER),$(call gate_lib,$(unit)) \
  $(foreach inner,$(call gate_inner,$(unit)),$(call gate_lib,$(inner))))

# The units are verilated without timing, which a library cannot have. Their
# time precision is forced to the testbench's, because every model sets the
# precision of the simulation it joins, and the cells' own 10 ps would make the
# testbench report its times ten times too small. Their C++ is compiled at
# GATE_LIB_OPT, and the Verilator run time library comes from the testbench
# build alone.
GATE_LIB_OPT ?= -O1
gate_lib_command = verilator --cc --lib-create $(1) --top-module $(1) --Mdir $(GATE_LIB_DIR)/$(1) \
  --no-timing --assert --timescale-override 1ns/100ps --output-split-cfuncs 400 --output-groups 0 \
  pnr/gate.vlt $(GATE_MODELS) $(GATE_SIM_CELLS) \
  $(foreach inner,$(call gate_inner,$(1)),$(call gate_wrapper,$(inner))) $(call gate_unit_netlist,$(1))

define gate_lib_rule
$(GATE_LIB_DIR)/$(1)/command: FORCE
	@$$(call write_if_changed,$$(call gate_lib_command,$(1)),$$@)

$(call gate_lib,$(1)): $(GATE_LIB_DIR)/$(1)/command $(call gate_unit_netlist,$(1)) $(GATE_MODELS) \
    $(GATE_SIM_CELLS) pnr/gate.vlt $(foreach inner,$(call gate_inner,$(1)),$(call gate_lib,$(inner)))
	@echo "gate library $(1)"
	/usr/bin/time -f "%e %U %S %M" -o $(GATE_LIB_DIR)/$(1)/verilate.time \
	  $$(call gate_lib_command,$(1)) > $(GATE_LIB_DIR)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(GATE_LIB_DIR)/$(1)/build.log; exit 1; }
	/usr/bin/time -f "%e %U %S %M" -o $(GATE_LIB_DIR)/$(1)/compile.time \
	  $(MAKE) -C $(GATE_LIB_DIR)/$(1) -f V$(1).mk lib$(1).a VM_GLOBAL_FAST= VM_GLOBAL_SLOW= \
	  OPT_FAST=$(GATE_LIB_OPT) OPT_SLOW=-O0 >> $(GATE_LIB_DIR)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(GATE_LIB_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach unit,$(if $(filter 1,$(GATE_SPLIT)),$(GATE_UNITS)),$(eval $(call gate_lib_rule,$(unit))))

GATE_INPUTS = $(if $(filter 1,$(GATE_SPLIT)),$(GATE_LINK),$(GATE_NETLIST))

$(GATE_DIR)/inputs: FORCE
	@$(call write_if_changed,$(GATE_SPLIT) $(GATE_NETLIST),$@)

# One top-level test flips bits in cl_xor's accumulator array by name, so with
# the cl_xor netlist it is built to fail at once (CL_GATE_XOR)
$(GATE_DIR)/files.f: $(GATE_DIR)/inputs $(call rtl_list_files,$(GATE_RTL_F)) $(GATE_INPUTS)
	$(if $(GATE_MISSING),@echo "a unit netlist instantiates $(GATE_MISSING) and UNIT must name it too"; exit 1)
	mkdir -p $(GATE_DIR)
	printf '%s\n' $(call rtl_list_entries,$(GATE_RTL_F)) \
	  | grep -v $(foreach unit,$(GATE_UNITS),-e '/$(unit)\.sv$$') > $@
ifeq ($(GATE_SPLIT),1)
	printf '%s\n' $(foreach unit,$(GATE_OUTER),$(call gate_wrapper,$(unit))) $(GATE_LINK) >> $@
else
	ls $(GATE_MODELS) $(GATE_SIM_CELLS) $(GATE_NETLIST) >> $@
endif
	$(if $(filter cl_xor,$(GATE_UNITS)),echo '+define+CL_GATE_XOR' >> $@)
	echo '--output-groups 0' >> $@

# The netlists make the C++ large and the runs are short, so the netlist
# testbench is compiled without optimization. Verilator would also join the
# C++ into one file per build job, which for a netlist takes several GB in
# each compiler, so the list above turns that off.
GATE_OPT_FAST ?= -O0

gate-smoke: $(GATE_DIR)/files.f
	$(MAKE) --no-print-directory tb-top TB_TOP_BUILD=gate_$(GATE_NAME)_z$(GATE_Z) TB_TOP_Z=$(GATE_Z) \
	  TB_TOP_RTL_F=$(GATE_DIR)/files.f TB_TOP_TESTS="$(GATE_TESTS)" TB_TOP_KNOWN_FAIL= \
	  TB_TOP_OPT_FAST=$(GATE_OPT_FAST) \
	  TB_TOP_LINT_VLT="$(LINT_VLT) pnr/gate.vlt"

# Reset from X in Icarus, on the unit's routed netlist unless told otherwise
# or, for cl_top, on the netlists of the flow's synthesis of the top's own
# cells and of every unit
GATE_XRESET_NETLIST ?= $(if $(filter cl_top,$(UNIT)),$(GATE_ALL_NETLISTS), \
  $(PNR_WORK)/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v)

GATE_XRESET_TIMEOUT ?= 3600

# The netlist's top is the top module of the layout build of that name in
# pnr/units.txt, which for the RAM wrapper builds is not the build's name
GATE_XRESET_TOP ?= $(or $(shell awk -v build=$(UNIT) '$$1 == build { print $$3 }' pnr/units.txt),$(UNIT))

# Strobes checked beside the valid, ready, enable and interrupt outputs
GATE_XRESET_CONTROL_cl_dmem := inject_done_o inject_missed_o abort_ack_o
GATE_XRESET_CONTROL_cl_ldpc := decode_done_o stall_o
GATE_XRESET_CONTROL_cl_post := inject_done_o abort_ack_o
GATE_XRESET_CONTROL_cl_sched := idle_o
GATE_XRESET_CONTROL_cl_sense := abort_ack_o
GATE_XRESET_CONTROL_cl_soft := inject_done_o
GATE_XRESET_CONTROL_cl_xor := inject_done_o abort_ack_o
GATE_XRESET_CONTROL_cl_post_crc := done_o
GATE_XRESET_CONTROL_cl_post_buffer := inject_done_o read_idle_o read_done_o
GATE_XRESET_CONTROL_cl_dmem_bank := inject_done_o
GATE_XRESET_CONTROL_cl_sched_abort := request_o timeout_o open_o sent_o done_request_o
GATE_XRESET_CONTROL_cl_ldpc_out := decode_start_o decode_abort_o pass_read_o init_read_o \
  init_write_o decode_done_o
GATE_XRESET_CONTROL_cl_dmem_dispatch := abort_ack_o bank_loading_o bank_decoding_o
GATE_XRESET_CONTROL_cl_sense_ingest := burst_open_o burst_end_o
GATE_XRESET_CONTROL_cl_ldpc_ctrl := idle_o done_o app_read_o q_pop_o stall_o
GATE_XRESET_CONTROL_cl_post_count := done_o
GATE_XRESET_CONTROL_cl_post_syndrome := done_o
GATE_XRESET_CONTROL_cl_dmem_emem_app := corrected_o uncorrected_o
GATE_XRESET_CONTROL_cl_dmem_emem_q := corrected_o uncorrected_o
GATE_XRESET_CONTROL_cl_dmem_emem_sign := corrected_o uncorrected_o
GATE_XRESET_CONTROL_cl_dmem_emem_min := corrected_o uncorrected_o
GATE_XRESET_CONTROL_cl_dmem_emem_seen := corrected_o uncorrected_o
GATE_XRESET_CONTROL ?= $(GATE_XRESET_CONTROL_$(UNIT))

gate-xreset: $(GATE_XRESET_NETLIST)
	mkdir -p $(BUILD)/gate/$(UNIT)_xreset
	python3 pnr/gate_xreset.py --netlist "$(GATE_XRESET_NETLIST)" --top $(GATE_XRESET_TOP) \
	  --cells "$(GATE_CELLS)" --models syn/models --out $(BUILD)/gate/$(UNIT)_xreset \
	  --control "$(GATE_XRESET_CONTROL)" --timeout $(GATE_XRESET_TIMEOUT)

# The check itself on small netlists: one passes, and an output left X, a
# port without a declaration and a run stopped early each fail for that reason
GATE_XRESET_CASES := dv/tests/cases/xreset
gate_xreset_case = python3 pnr/gate_xreset.py --netlist $(GATE_XRESET_CASES)/cl_xreset_$(1).v \
  --top cl_xreset_$(1) --cells "$(GATE_CELLS)" --models syn/models \
  --out $(BUILD)/gate/xreset_$(1) > $(BUILD)/gate/xreset_$(1).log 2>&1

.PHONY: gate-xreset-selftest
gate-xreset-selftest:
	mkdir -p $(BUILD)/gate
	$(call gate_xreset_case,pass)
	grep -qx 'gate-xreset: 2 of 2 control outputs known after reset' $(BUILD)/gate/xreset_pass.log
	! $(call gate_xreset_case,fail)
	grep -qx 'gate-xreset: unknown control outputs: out_valid_o out_ready_o' $(BUILD)/gate/xreset_fail.log
	! $(call gate_xreset_case,undeclared)
	grep -q 'without a declaration: out_ready_o' $(BUILD)/gate/xreset_undeclared.log
	! $(call gate_xreset_case,early)
	grep -q 'ended before the check' $(BUILD)/gate/xreset_early.log
