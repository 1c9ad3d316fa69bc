#!/usr/bin/env bash
# Draw mutant lines from rtl/ into a new or existing mutant table
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
seed=${MUTANT_SEED:-carlingford-mutants-1}
control=15
datapath=15

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --root) root=$(cd "$2" && pwd); shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --control) control=$2; shift 2 ;;
    --datapath) datapath=$2; shift 2 ;;
    *) echo "usage: draw.sh [--table FILE] [--root DIR] [--seed S] [--control N] [--datapath N]" >&2
       exit 2 ;;
  esac
done

# Catching test of each unit, as make target and arguments
tests=(
  "cl_dmem=tb-engine-run TB_ENGINE_Z=256 TB_ENGINE_TEST=random TB_ENGINE_SEED=1"
  "cl_ldpc=tb-engine-run TB_ENGINE_Z=256 TB_ENGINE_TEST=random TB_ENGINE_SEED=1"
  "cl_regs=tb-top-run TB_TOP_Z=256 TEST=regs SEED=1"
  "*=tb-top-run TB_TOP_Z=256 TEST=random SEED=1"
)

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines, the class rule and the operator list are in mutate.py. The
# pick takes one line per unit first, then lines in drawn order until each
# class holds its count, and gives each line the first of its fault sites in
# the second shuffle. Lines already in the table, or that left it, are skipped.
python3 "$here/mutate.py" candidates "$root" > "$work/lines"
python3 "$here/mutate.py" sites "$root" > "$work/sites"
shuf --random-source=<(yes "$seed") "$work/lines" > "$work/lines.drawn"
shuf --random-source=<(yes "$seed") "$work/sites" > "$work/sites.drawn"

python3 "$here/mutate.py" pick "$root" --table "$table" --lines "$work/lines.drawn" \
  --sites "$work/sites.drawn" --control "$control" --datapath "$datapath" \
  "${tests[@]/#/--test=}" > "$work/rows"

if [ ! -s "$work/rows" ]; then
  echo "draw.sh: $table already holds $control control and $datapath datapath rows"
  exit 0
fi

# An existing table is never rewritten, only appended to
if [ ! -e "$table" ]; then
  cat > "$table" << 'EOF'
# Mutants of the Carlingford-LDPC RTL
#
# Every row is a deliberate test bug. dv/mutants/run.sh plants it in a copy of
# the tree under the build folder to measure the testbenches, and it is never
# applied to the product RTL. The rows of one testbench build share a copy,
# each behind a selection (plusarg +mutant=N) that exists only in that copy,
# so one build serves them all. A row leaves the table only when it does not
# build or its line is gone, and it is then kept as a "# left" comment so that
# no later draw picks its line again. A later draw only appends rows.
#
# test: the catching test, the quickest CI test found to kill the row when
# the rows moved into make ci (a hung design is caught by the cycle watchdog)
# status: not run, killed, survived, waived: <reason>, equivalent: <proof>
id	unit	file	line	class	operator	old	new	test	status
EOF
fi
echo "# draw with seed $seed from $(wc -l < "$work/lines") candidate lines" >> "$table"
cat "$work/rows" >> "$table"

echo "draw.sh: $(wc -l < "$work/rows") rows added to $table"
cut -f2,5 "$work/rows" | sort | uniq -c
