#!/usr/bin/env bash
# Plant the mutant rows of the listed units in copies of the tree and run their tests
set -euo pipefail

# Each row names its own build and run variables, so those of a calling make
# must not reach the builds in the copies
unset MAKEFLAGS MAKEOVERRIDES MFLAGS

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
build=$(realpath -m "${BUILD:-build}")/mutants
limit=1800
jobs=1
group=

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$(realpath "$2"); shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --run) group=$2; item=$3; shift 3 ;;
    *) echo "usage: MUTANT_UNITS=\"UNIT...\" run.sh [--table FILE] [--jobs N] [--timeout SECONDS]" >&2
       exit 2 ;;
  esac
done
[ -f "$table" ] || { echo "run.sh: no table $table" >&2; exit 2; }

rows() {
  awk -F'\t' '!/^#/ && NF == 10 && $1 != "id"' "$table"
}

field() {
  rows | awk -F'\t' -v id="$1" -v n="$2" '$1 == id {print $n}'
}

# Copy of the tree without .git and the build folders, whose testbench builds
# use the runner's job count
copy_tree() {
  local excludes=(--exclude=/.git --exclude=/build)
  case $build/ in
    "$root"/*) excludes+=(--exclude="/$(dirname "${build#"$root"/}")") ;;
  esac
  mkdir -p "$1"
  rsync -a --delete "${excludes[@]}" "$root/" "$1/"
  sed -i -E "s/--build-jobs [0-9]+/--build-jobs $jobs/" "$1"/dv/tb/*/*.mk
}

# C++ levels of the planted builds, given to the build and to every run so
# that both name the same build folder
levels=(TB_TOP_OPT_FAST="${MUTANT_TOP_OPT:--Og}" TB_ENGINE_OPT_FAST="${MUTANT_ENGINE_OPT:--Og}")

# Build target of a test, with the arguments that select the build
run_only='^(TEST|SEED|INIT_SEED|TB_ENGINE_TEST|TB_ENGINE_SEED|TB_TOP_ARGS|TB_ENGINE_ARGS)='

build_key() {
  local target=${1%% *} arg
  printf '%s' "${target%-run}-build"
  for arg in ${1#"$target"}; do
    [[ "$arg" =~ $run_only ]] || printf ' %s' "$arg"
  done
  echo
}

# One run of a test in a planted copy with extra plusargs: pass, fail, timeout
# or crash. The run gets an output folder of its own that links the copy's
# Verilator builds, and make -o keeps it from rebuilding them.
run_test() {
  local out=$1 test=$2 plusargs=$3
  local target=${test%% *} args=() arg top=0 engine=0 obj status=0
  mkdir -p "$out"
  while IFS= read -r obj; do
    mkdir -p "$out/$(dirname "$obj")"
    ln -s "$group/build/$obj" "$out/$obj"
  done < <(cd "$group/build" && find . -type d -name obj -prune -printf '%P\n')

  for arg in ${test#"$target"}; do
    case $arg in
      TB_TOP_ARGS=*) arg="$arg $plusargs"; top=1 ;;
      TB_ENGINE_ARGS=*) arg="$arg $plusargs"; engine=1 ;;
    esac
    args+=("$arg")
  done
  [ "$top" = 1 ] || args+=("TB_TOP_ARGS=$plusargs")
  [ "$engine" = 1 ] || args+=("TB_ENGINE_ARGS=$plusargs")

  timeout --kill-after=30 "$limit" make -C "$group/tree" -o "${target%-run}-build" "$target" \
    "${args[@]}" "${levels[@]}" BUILD="$out" > "$out.log" 2>&1 || status=$?
  if [ "$status" -eq 0 ]; then
    echo pass
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo timeout
  elif grep -Eq '%Fatal|%Error|Assertion failed|[1-9][0-9]* failed|watchdog' "$out.log"; then
    echo fail
  else
    echo crash
  fi
}

# Worker for the job pool: the unselected run of a group's test (base:N,
# +mutant=0) or one row
if [ -n "$group" ]; then
  start=$SECONDS
  case $item in
    base:*)
      test=$(sed -n "${item#base:}p" "$group/tests")
      out=$group/base_${item#base:}
      number=0 ;;
    *)
      test=$(field "$item" 9)
      out=$build/$item
      number=$((10#${item#M})) ;;
  esac
  result=$(run_test "$out" "$test" "+mutant=$number +fail_fast")
  printf '%s\t%s\n' "$result" "$((SECONDS - start))" > "$out.result"
  echo "$item: $result ($test, $((SECONDS - start)) s)"
  exit 0
fi

# Rows of the listed units; waived and equivalent rows are not run
[ -n "${MUTANT_UNITS:-}" ] || { echo "run.sh: no unit listed in MUTANT_UNITS" >&2; exit 2; }
units=" $(echo "$MUTANT_UNITS" | tr ',' ' ' | sed -E 's/(^| )cl_/\1/g; s/([^ ]+)/cl_\1/g') "
selected=()
waived=0
equivalent=0
while IFS=$'\t' read -r id unit _ _ _ _ _ _ _ status; do
  [[ "$units" == *" cl_${unit#cl_} "* ]] || continue
  case $status in
    waived*) waived=$((waived + 1)); echo "$id $unit $status" ;;
    equivalent*) equivalent=$((equivalent + 1)); echo "$id $unit $status" ;;
    *) selected+=("$id") ;;
  esac
done < <(rows)
start=$SECONDS

# One planted copy per testbench build, one group after the other so that
# each build has the job pool to itself
rm -rf "$build"/group_* "$build"/M[0-9]*
for id in "${selected[@]}"; do
  key=$(build_key "$(field "$id" 9)")
  dir=$build/group_$(echo "$key" | tr -c 'A-Za-z0-9\n' '_')
  mkdir -p "$dir"
  echo "$key" > "$dir/key"
  echo "$id" >> "$dir/ids"
done
for group in "$build"/group_*; do
  [ -d "$group" ] || continue
  mapfile -t ids < "$group/ids"
  copy_tree "$group/tree"

  # Every row behind its own selection, with the selection package listed
  # ahead of the RTL
  python3 "$here/mutate.py" plant "$group/tree" "$table" "${ids[@]}" > "$group/plant"
  sed -i 's|^rtl/pkg/cl_pkg.sv$|rtl/common/cl_mutant_pkg.sv\n&|' "$group/tree"/rtl/cl_top*.f
  sed -i 's|^\(TB_ENGINE_RTL := \\\)$|\1\n  rtl/common/cl_mutant_pkg.sv \\|; s|wildcard rtl/common/\*.sv|filter-out %/cl_mutant_pkg.sv,$(wildcard rtl/common/*.sv)|' \
    "$group/tree/dv/tb/engine/tb_engine.mk"
  planted=()
  while IFS=$'\t' read -r id result _ detail; do
    if [ "$result" = planted ]; then
      planted+=("$id")
      [ "$detail" = - ] || echo "$detail" > "$build/$id.moved"
    else
      printf '%s\t-\t%s\n' "$result" "$detail" > "$build/$id.result"
    fi
    [ "$detail" = - ] || echo "$id: $detail"
  done < "$group/plant"
  [ ${#planted[@]} -gt 0 ] || continue

  key=$(cat "$group/key")
  read -r -a args <<< "$key"
  echo "group: $key: ${planted[*]}"
  if ! /usr/bin/time -f "%e %U %S" -o "$group/build.time" make -C "$group/tree" "${args[@]}" \
       "${levels[@]}" BUILD="$group/build" > "$group/build.log" 2>&1; then
    echo "group: $key does not build, see $group/build.log"
    for id in "${planted[@]}"; do
      printf 'build error\t-\t-\n' > "$build/$id.result"
    done
    continue
  fi

  # The unselected runs go first into the pool, because they run their tests
  # to the end and take longest
  for id in "${planted[@]}"; do field "$id" 9; done | sort -u > "$group/tests"
  { seq -f 'base:%g' "$(wc -l < "$group/tests")"; printf '%s\n' "${planted[@]}"; } | \
    xargs -P "$jobs" -I{} env BUILD="$(dirname "$build")" \
      "$here/run.sh" --table "$table" --timeout "$limit" --run "$group" {} || true
  for id in "${planted[@]}"; do
    number=$(grep -nxF -- "$(field "$id" 9)" "$group/tests" | cut -d: -f1)
    cut -f1 "$group/base_$number.result" > "$build/$id.base" 2> /dev/null || true
  done
done

# Result table. A kill counts only when the row's test passes unselected,
# and a build error or a wall-clock time-out is never a kill.
declare -A verdicts=([pass]=survived [fail]=killed [timeout]="timed out" [crash]="run error")
declare -A count=()
moved=0
printf '%-4s %-9s %-38s %-16s %6s  %s\n' id unit line result "time s" test
for id in "${selected[@]}"; do
  result="run error" seconds=- detail=-
  [ ! -f "$build/$id.result" ] || IFS=$'\t' read -r result seconds detail < "$build/$id.result"
  detail=${detail:--}
  result=${verdicts[$result]:-$result}
  case $result in
    killed|survived|"timed out"|"run error")
      [ "$(cat "$build/$id.base" 2> /dev/null)" = pass ] || result="no baseline" ;;
  esac
  count[$result]=$(( ${count[$result]:-0} + 1 ))
  printf '%-4s %-9s %-38s %-16s %6s  %s\n' "$id" "$(field "$id" 2)" \
    "$(field "$id" 3):$(field "$id" 4)" "$result" "$seconds" "$(field "$id" 9)"
  if [ -f "$build/$id.moved" ]; then
    moved=$((moved + 1))
    detail="$(cat "$build/$id.moved"), planted there, so the row must be re-pointed"
  fi
  [ "$detail" = - ] || echo "     $detail"
done
echo "${count[killed]:-0} killed, ${count[survived]:-0} survived, $equivalent equivalent, $waived waived," \
     "${count[timed out]:-0} timed out, ${count[build error]:-0} build errors," \
     "${count[run error]:-0} run errors, ${count[no baseline]:-0} without a passing baseline," \
     "${count[not planted]:-0} not planted, $((moved + ${count[not at its line]:-0})) not at their line," \
     "$((SECONDS - start)) s"

# Every row must be killed at its own line
failed=$(( ${#selected[@]} - ${count[killed]:-0} + moved ))
table_waivers=$(rows | awk -F'\t' '$10 ~ /^waived/' | wc -l)
if [ "$table_waivers" -gt 2 ]; then
  echo "run.sh: $table_waivers rows are waived, at most two are allowed"
  failed=$((failed + 1))
fi
[ "$failed" -eq 0 ]
