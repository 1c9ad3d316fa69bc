# One build of a unit on ASAP7, given by pnr/pnr.sh from pnr/units.txt
PNR_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

PNR_BUILD ?= cl_vref
PNR_TOP ?= $(PNR_BUILD)
PNR_Z ?= 512
PNR_PARAMS ?=
PNR_DEFINES ?=
PNR_UTILIZATION ?= 40
PNR_DENSITY ?= 0.60
PNR_FILE_LIST ?= $(PNR_REPO)/rtl/$(if $(filter 256,$(PNR_Z)),cl_top_z256.f,cl_top.f)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BUILD)

# Sources from the project's file list and the lists it nests, whose paths
# start at the repository, macros behind the RAM wrappers
pnr_list = $(foreach entry,$(shell sed 's/^-f  */-f:/' $(1)),$(if $(filter -f:%,$(entry)),$(call pnr_list,$(PNR_REPO)/$(entry:-f:%=%)),$(entry)))
export VERILOG_FILES = $(addprefix $(PNR_REPO)/,$(filter %.sv,$(call pnr_list,$(PNR_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl/common
export VERILOG_DEFINES = -DCL_ASAP7_MACROS $(addprefix -D,$(PNR_DEFINES))
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(PNR_REPO)/pnr/cl_pnr.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The code's constant tables are read as ROMs of up to 128 x Z bits, which the
# flow's memory check counts like RAMs. Writable arrays go to macros by the
# RAM wrappers' own rule, except the output queue of cl_post_buffer (24 x 256
# bits at Z = 256), which is written in flops outside the wrappers.
export SYNTH_MEMORY_MAX_BITS = 65536
export ADDER_MAP_FILE =

PNR_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY = $(PNR_DENSITY)
export MACRO_PLACE_HALO = 2 2

# cl_xor's small RAM macros are placed by hand in columns. The flow's placer
# left rows between them that the power grid could not reach (PDN-0179) or
# that were too short for detailed placement.
ifeq ($(PNR_BUILD),cl_xor)
export MACRO_PLACEMENT_TCL = $(PNR_REPO)/pnr/macro_columns.tcl
endif

# Every macro gets a clock buffer of its own beside its two clock pins. A
# macro clock pin is 25 fF, about fifty flop clock pins, and at the default of
# up to four pins to a buffer over up to 56 um the clock reached cl_axi's
# macros 360 to 390 ps after the edge. The tree before repair is kept so that
# its latencies can be measured.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 5
export CTS_SNAPSHOTS = 1
# Hold is repaired with 20 ps to spare, because the tree's delays still move
# by about 10 ps between global and detailed routing (cl_post_count), and the
# port clock follows them at sign-off
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(PNR_REPO)/pnr/cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_REPO)/pnr/grt.tcl

# Worst slack of each corner into the final metrics
export POST_FINAL_REPORT_TCL = $(PNR_REPO)/pnr/corners.tcl
