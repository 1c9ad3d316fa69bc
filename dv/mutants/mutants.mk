# Mutant table: one seeded draw, then the rows planted in copies of the tree,
# one copy per testbench build
BUILD ?= build

MUTANT_DIR := dv/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv

# Units whose rows run in CI, added as each unit's own tests pass
MUTANT_UNITS ?=
MUTANT_JOBS ?= 1
MUTANT_TIMEOUT ?= 1800
# C++ levels of the planted top-level and engine testbench builds. The catching
# runs are short, so -Og, which builds in about half the time of -O2, costs
# less overall.
MUTANT_TOP_OPT ?= -Og
MUTANT_ENGINE_OPT ?= -Og

.PHONY: mutants-draw mutants

# draw.sh never rewrites a table: on an existing one it only appends rows
# with new ids, up to 15 control and 15 datapath rows in all
mutants-draw:
	$(MUTANT_DIR)/draw.sh --table $(MUTANT_TABLE)

mutants:
	BUILD=$(BUILD) MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_TOP_OPT=$(MUTANT_TOP_OPT) \
	  MUTANT_ENGINE_OPT=$(MUTANT_ENGINE_OPT) $(MUTANT_DIR)/run.sh --table $(MUTANT_TABLE) \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
