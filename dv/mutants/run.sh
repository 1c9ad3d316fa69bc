#!/usr/bin/env bash
# Plant mutant rows in copies of the tree and run their catching tests
set -euo pipefail

# Each test names its own build and run variables. Variables given to a make
# that calls this script would reach the testbench builds of the copies, so
# they are dropped.
unset MAKEFLAGS MAKEOVERRIDES MFLAGS

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
build=$(realpath -m "${BUILD:-build}")/mutants
limit=${MUTANT_TIMEOUT:-1800}
# A run stops at its first failed check; the top-level testbench of a copy is
# compiled at a lower level, because its build costs more than the short runs
fail_fast=${MUTANT_FAIL_FAST-+fail_fast}
opt=${MUTANT_OPT:--O1}
jobs=1
record=0
separate=0
mode=ids
ids=()

usage() {
  echo "usage: run.sh [--table FILE] [--jobs N] [--timeout SECONDS] [--record] [--separate]" \
       "(ID... | --unit UNIT | --ready)" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$(realpath "$2"); shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --record) record=1; shift ;;
    --separate) separate=1; shift ;;
    --unit) mode=unit; unit=$2; shift 2 ;;
    --ready) mode=ready; shift ;;
    --one) mode=one; ids=("$2"); shift 2 ;;
    --group-run) mode=group_run; group=$2; ids=("$3"); shift 3 ;;
    -*) usage ;;
    *) ids+=("$1"); shift ;;
  esac
done
[ "$mode" != ids ] || [ ${#ids[@]} -gt 0 ] || usage
[ -f "$table" ] || { echo "run.sh: no table $table" >&2; exit 2; }

# Table rows without comments and header
rows() {
  awk -F'\t' '!/^#/ && NF == 10 && $1 != "id"' "$table"
}

field() {
  rows | awk -F'\t' -v id="$1" -v n="$2" '$1 == id {print $n}'
}

# Copy of the repository; the build folder is left out when it sits inside.
# The testbench makefiles ask Verilator for every core, so the copy asks for
# the runner's job count instead.
copy_tree() {
  local excludes=(--exclude=/.git --exclude=/build)
  case $build/ in
    "$root"/*) excludes+=(--exclude="/${build#"$root"/}") ;;
  esac
  mkdir -p "$1"
  rsync -a --delete "${excludes[@]}" "$root/" "$1/"
  sed -i -E "s/--build-jobs [0-9]+/--build-jobs $jobs/" "$1"/dv/tb/*/*.mk
}

# Arguments of a test that only change the run; the others select the build
run_only='^(TEST|SEED|INIT_SEED|TB_ENGINE_TEST|TB_ENGINE_SEED|TB_TOP_ARGS|TB_ENGINE_ARGS)='

build_key() {
  local test=$1 target arg
  target=${test%% *}
  printf '%s' "${target%-run}-build"
  for arg in ${test#"$target"}; do
    [[ "$arg" =~ $run_only ]] || printf ' %s' "$arg"
  done
  echo
}

# Build a test's testbench in a tree: ok, build or tool. A build counts as
# failed by the source only when Verilator reports on it, so a compiler killed
# for memory is a tool failure.
build_test() {
  local tree=$1 out=$2 log=$3 test=$4
  local key args
  key=$(build_key "$test")
  read -r -a args <<< "$key"
  if make -C "$tree" "${args[@]}" TB_TOP_OPT_FAST="$opt" BUILD="$out" > "$log" 2>&1; then
    echo ok
  elif grep -E '^%(Error|Warning)' "$log" | grep -Evq "exited with|Command Failed"; then
    echo build
  else
    echo tool
  fi
}

# Run a built test with extra plusargs: pass, fail, timeout or crash. The
# build target is taken as made (make -o), so a run never rebuilds.
run_built() {
  local tree=$1 out=$2 log=$3 test=$4 plusargs=${5:-}
  local target=${test%% *} args=() arg top=0 engine=0
  for arg in ${test#"$target"}; do
    case $arg in
      TB_TOP_ARGS=*) arg="$arg $plusargs"; top=1 ;;
      TB_ENGINE_ARGS=*) arg="$arg $plusargs"; engine=1 ;;
    esac
    args+=("$arg")
  done
  [ "$top" = 1 ] || args+=("TB_TOP_ARGS=$plusargs")
  [ "$engine" = 1 ] || args+=("TB_ENGINE_ARGS=$plusargs")
  local status=0
  timeout --kill-after=30 "$limit" make -C "$tree" -o "${target%-run}-build" "$target" \
    "${args[@]}" BUILD="$out" > "$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ]; then
    echo pass
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo timeout
  elif grep -Eq '%Fatal|%Error|Assertion failed|[1-9][0-9]* failed|watchdog' "$log"; then
    echo fail
  else
    echo crash
  fi
}

# Result of a mutant run as the table words it, with a detail for the report
classify() {
  case $1 in
    pass) echo survived ;;
    fail) echo killed ;;
    build) echo "build error" ;;
    timeout) echo timeout ;;
    tool) echo "run error	build stopped outside Verilator, " ;;
    crash) echo "run error	test ended without a failure message, " ;;
  esac
}

# Unchanged copy for the separate runs: every test of the selection, skipped
# when this tree has already passed it. A kill counts only when its test
# passes here.
run_baseline() {
  local base=$build/base hash test name result
  hash=$(cd "$base/tree" && find . -type f ! -path './dv/mutants/*' -print0 | sort -z \
         | xargs -0 sha1sum | sha1sum)
  hash=${hash%% *}
  : > "$base/results"
  while IFS= read -r test; do
    name=$(echo "$test" | tr -c 'A-Za-z0-9_=\n' '_')
    if [ "$(cat "$base/$name.pass" 2> /dev/null)" = "$hash" ]; then
      result=pass
    else
      result=$(build_test "$base/tree" "$base/build" "$base/$name.build.log" "$test")
      [ "$result" != ok ] ||
        result=$(run_built "$base/tree" "$base/build" "$base/$name.log" "$test" "$fail_fast")
      [ "$result" != pass ] || echo "$hash" > "$base/$name.pass"
    fi
    printf '%s\t%s\n' "$test" "$result" >> "$base/results"
    echo "baseline: $test: $result"
  done < "$base/tests"
}

# One mutant alone in $build/<id>: copy without build/ and .git, plant after
# an exact check of the old text, build, run, classify
run_one() {
  local id=$1 unit file line class operator old new test status
  IFS=$'\t' read -r id unit file line class operator old new test status \
    < <(rows | awk -F'\t' -v id="$1" '$1 == id')
  local dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  copy_tree "$dir/tree"

  local result detail="" moved start=$SECONDS outcome
  if ! python3 "$here/mutate.py" apply "$dir/tree" "$file" "$line" "$old" "$new" \
       > "$dir/apply.log" 2>&1; then
    result="line gone"
    detail="old text not found in $file"
  else
    moved=$(sed -n 's/.* is now line \([0-9]*\)$/\1/p' "$dir/apply.log")
    outcome=$(build_test "$dir/tree" "$dir/build" "$dir/build.log" "$test")
    [ "$outcome" != ok ] ||
      outcome=$(run_built "$dir/tree" "$dir/build" "$dir/run.log" "$test" "$fail_fast")
    IFS=$'\t' read -r result detail <<< "$(classify "$outcome")"
    detail="${moved:+line moved to $moved, }${detail:-}$((SECONDS - start)) s"
    rm -rf "$dir/build"
  fi
  printf '%s\t%s\n' "$result" "$detail" > "$dir/result"
  printf '%-4s %-9s %s:%s %s (%s%s)\n' "$id" "$unit" "$file" "$line" "$result" "$test" \
    "${detail:+, $detail}"
}

# Output folder of one run that borrows the group's Verilator builds
link_build() {
  local obj
  mkdir -p "$1"
  while IFS= read -r obj; do
    mkdir -p "$1/$(dirname "$obj")"
    ln -s "$group/build/$obj" "$1/$obj"
  done < <(cd "$group/build" && find . -type d -name obj -prune -printf '%P\n')
}

# One mutant of a planted group: its own output folder borrows the group's
# Verilator build and runs the row's test with +mutant=<number>
run_grouped() {
  local id=$1 unit file line class operator old new test status
  IFS=$'\t' read -r id unit file line class operator old new test status \
    < <(rows | awk -F'\t' -v id="$1" '$1 == id')
  local dir=$build/$id start=$SECONDS result detail planted
  rm -rf "$dir"
  link_build "$dir/build"
  IFS=$'\t' read -r result detail <<< \
    "$(classify "$(run_built "$group/tree" "$dir/build" "$dir/run.log" "$test" \
                  "+mutant=$((10#${id#M})) $fail_fast")")"
  planted=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' "$group/plant")
  [ "$planted" = "$line" ] || detail="line moved to $planted, ${detail:-}"
  detail="${detail:-}$((SECONDS - start)) s"
  printf '%s\t%s\n' "$result" "$detail" > "$dir/result"
  printf '%-4s %-9s %s:%s %s (%s, %s)\n' "$id" "$unit" "$file" "$line" "$result" "$test" "$detail"
}

# Every row of one build in one copy of the tree, each behind its own
# selection. The copy is built once; the unselected build (+mutant=0) must
# pass each of the group's tests for a kill to count. A group that does not
# build falls back to one copy per row, where a build error is the row's own.
run_group() {
  local dir=$1 key id test result number
  shift
  copy_tree "$dir/tree"
  python3 "$here/mutate.py" plant "$dir/tree" "$table" "$@" > "$dir/plant"
  sed -i 's|^rtl/pkg/cl_pkg.sv$|rtl/common/cl_mutant_pkg.sv\n&|' "$dir/tree"/rtl/cl_top*.f
  sed -i 's|^\(TB_ENGINE_RTL := \\\)$|\1\n  rtl/common/cl_mutant_pkg.sv \\|; s|wildcard rtl/common/\*.sv|filter-out %/cl_mutant_pkg.sv,$(wildcard rtl/common/*.sv)|' \
    "$dir/tree/dv/tb/engine/tb_engine.mk"

  local planted=() fallback=()
  while IFS=$'\t' read -r id result detail; do
    case $result in
      planted) planted+=("$id") ;;
      "line gone")
        mkdir -p "$build/$id"
        printf 'line gone\t%s\n' "$detail" > "$build/$id/result"
        echo "$id: old text not found ($detail); not a kill and not a pass, re-check the row" ;;
      *) fallback+=("$id") ;;
    esac
  done < "$dir/plant"
  : > "$dir/fallback"
  [ ${#fallback[@]} -eq 0 ] || printf '%s\n' "${fallback[@]}" > "$dir/fallback"
  [ ${#planted[@]} -gt 0 ] || return 0

  key=$(head -n 1 "$dir/key")
  echo "group: $key: ${planted[*]}"
  result=$(build_test "$dir/tree" "$dir/build" "$dir/build.log" "$(field "${planted[0]}" 9)")
  case $result in
    build)
      echo "group: $key does not build with its guards, rows run one by one"
      printf '%s\n' "${planted[@]}" >> "$dir/fallback"
      return 0 ;;
    tool)
      for id in "${planted[@]}"; do
        mkdir -p "$build/$id"
        printf 'run error\tgroup build stopped outside Verilator\n' > "$build/$id/result"
      done
      return 0 ;;
  esac

  # The unselected runs go first into the same pool as the rows, because they
  # run their tests to the end and are the longest
  for id in "${planted[@]}"; do field "$id" 9; done | sort -u > "$dir/base.tests"
  rm -f "$dir"/base_*.result
  { seq -f 'base:%g' "$(wc -l < "$dir/base.tests")"; printf '%s\n' "${planted[@]}"; } | \
    xargs -P "$jobs" -I{} env BUILD="$(dirname "$build")" MUTANT_TIMEOUT="$limit" \
      "$here/run.sh" --table "$table" --jobs "$jobs" --group-run "$dir" {} || true
  for id in "${planted[@]}"; do
    mkdir -p "$build/$id"
    test=$(field "$id" 9)
    number=$(grep -nxF -- "$test" "$dir/base.tests" | cut -d: -f1)
    cat "$dir/base_$number.result" 2> /dev/null > "$build/$id.base" || true
  done
}

# Unselected run of a group's test number N (+mutant=0)
run_group_base() {
  local number=$1 test result
  test=$(sed -n "${number}p" "$group/base.tests")
  rm -rf "$group/base_$number"
  link_build "$group/base_$number"
  result=$(run_built "$group/tree" "$group/base_$number" "$group/base_$number.log" "$test" \
           "+mutant=0 $fail_fast")
  echo "$result" > "$group/base_$number.result"
  echo "baseline: $test: $result"
}

case $mode in
  one)
    if [ "${ids[0]}" = base ]; then run_baseline; else run_one "${ids[0]}"; fi
    exit 0 ;;
  group_run)
    case ${ids[0]} in
      base:*) run_group_base "${ids[0]#base:}" ;;
      *) run_grouped "${ids[0]}" ;;
    esac
    exit 0 ;;
esac

# Row selection; waived and equivalent rows are not run
case $mode in
  unit) units=" cl_${unit#cl_} " ;;
  ready) units=" $(echo "${MUTANT_UNITS:-}" | tr ',' ' ' \
                   | sed -E 's/(^| )cl_/\1/g; s/([^ ]+)/cl_\1/g') " ;;
esac
if [ "$mode" = ids ]; then
  for id in "${ids[@]}"; do
    rows | cut -f1 | grep -qx "$id" || { echo "run.sh: no row $id in $table" >&2; exit 2; }
  done
fi
if [ "$mode" = ready ] && [ -z "${MUTANT_UNITS:-}" ]; then
  echo "run.sh: no unit listed in MUTANT_UNITS"
fi
selected=()
waived=0
while IFS=$'\t' read -r id unit file line class operator old new test status; do
  case $mode in
    ids) [[ " ${ids[*]} " == *" $id "* ]] || continue ;;
    *) [[ "$units" == *" cl_${unit#cl_} "* ]] || continue ;;
  esac
  case $status in
    waived*|equivalent*) waived=$((waived + 1)); echo "$id $unit $status" ;;
    *) selected+=("$id") ;;
  esac
done < <(rows)
table_waivers=$(rows | awk -F'\t' '$10 ~ /^waived/' | wc -l)
start=$SECONDS
for id in "${selected[@]}"; do rm -rf "$build/$id" "$build/$id.base"; done

# Planted groups, one per testbench build, one after the other so that each
# build has the job pool to itself
separate_ids=()
if [ ${#selected[@]} -gt 0 ] && [ "$separate" = 0 ]; then
  rm -rf "$build"/group_*
  for id in "${selected[@]}"; do
    key=$(build_key "$(field "$id" 9)")
    dir=$build/group_$(echo "$key" | tr -c 'A-Za-z0-9\n' '_')
    mkdir -p "$dir"
    echo "$key" > "$dir/key"
    echo "$id" >> "$dir/ids"
  done
  for dir in "$build"/group_*; do
    mapfile -t group_ids < "$dir/ids"
    run_group "$dir" "${group_ids[@]}"
    mapfile -t -O ${#separate_ids[@]} separate_ids < "$dir/fallback"
  done
elif [ ${#selected[@]} -gt 0 ]; then
  separate_ids=("${selected[@]}")
fi

# Rows planted alone; baseline and mutants share the job pool, baseline first
if [ ${#separate_ids[@]} -gt 0 ]; then
  copy_tree "$build/base/tree"
  for id in "${separate_ids[@]}"; do field "$id" 9; done | sort -u > "$build/base/tests"
  printf '%s\n' base "${separate_ids[@]}" | \
    xargs -P "$jobs" -I{} env BUILD="$(dirname "$build")" MUTANT_TIMEOUT="$limit" \
      "$here/run.sh" --table "$table" --jobs "$jobs" --one {} || true
  while IFS=$'\t' read -r test result; do
    for id in "${separate_ids[@]}"; do
      [ "$(field "$id" 9)" != "$test" ] || echo "$result" > "$build/$id.base"
    done
  done < "$build/base/results"
fi

# Summary
declare -A count=([killed]=0 [survived]=0 [timeout]=0 [build_error]=0 [line_gone]=0
                  [run_error]=0 [no_baseline]=0)
for id in "${selected[@]}"; do
  result=run_error
  detail=""
  [ -f "$build/$id/result" ] && IFS=$'\t' read -r result detail < "$build/$id/result"
  result=${result// /_}
  test=$(field "$id" 9)
  if [ "$result" != line_gone ] && [ "$(cat "$build/$id.base" 2> /dev/null)" != pass ]; then
    echo "$id: ${result//_/ }, but $test has no passing run on the unchanged tree"
    result=no_baseline
  fi
  count[$result]=$((count[$result] + 1))
  case $result in
    build_error) echo "$id: build error, so the row leaves the table" ;;
    line_gone) echo "$id: old text not found in $(field "$id" 3), so the row must be re-checked" \
                    "(neither a kill nor a pass)" ;;
  esac
  if [ "$record" = 1 ]; then
    line=$(echo "$detail" | sed -n 's/^line moved to \([0-9]*\),.*/\1/p')
    case $result in
      killed|survived|build_error|line_gone)
        python3 "$here/mutate.py" record "$table" "$id" "${result/_/ }" ${line:+--line "$line"} ;;
    esac
  fi
done

echo "${count[killed]} killed, ${count[survived]} survived, $waived waived," \
     "${count[timeout]} timed out, ${count[build_error]} build errors," \
     "${count[line_gone]} lines gone, ${count[run_error]} run errors," \
     "${count[no_baseline]} without baseline, $((SECONDS - start)) s"

failed=$((count[survived] + count[timeout] + count[build_error] + count[line_gone]
          + count[run_error] + count[no_baseline]))
if [ "$table_waivers" -gt 2 ]; then
  echo "run.sh: $table_waivers rows are waived, at most two are allowed"
  failed=$((failed + 1))
fi
[ "$failed" -eq 0 ]
