# Mutant table: one seeded draw, then the rows planted in copies of the tree,
# one copy per testbench build (run.sh --separate plants one copy per row)
BUILD ?= build

MUTANT_DIR := dv/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv

# Units whose rows run in CI, added as each unit's own tests pass
MUTANT_UNITS ?=
MUTANT_JOBS ?= 1
MUTANT_TIMEOUT ?= 1800
# --record writes the results into the table
MUTANT_FLAGS ?=

.PHONY: mutants-draw mutants

# draw.sh never rewrites a table: on an existing one it only appends rows
# with new ids, up to 15 control and 15 datapath rows in all
mutants-draw:
	$(MUTANT_DIR)/draw.sh --table $(MUTANT_TABLE)

mutants:
	BUILD=$(BUILD) MUTANT_UNITS="$(MUTANT_UNITS)" $(MUTANT_DIR)/run.sh --table $(MUTANT_TABLE) \
	  --ready --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) $(MUTANT_FLAGS)
