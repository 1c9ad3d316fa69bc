#!/usr/bin/env bash
# Prove a surviving mutant equivalent with eqy: the row's file against its
# mutated copy, one module as top, with optional parameter overrides.
# usage: equiv.sh ID TOP [-G NAME=VALUE ...]
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
id=$1 top=$2
shift 2
overrides="$*"

IFS=$'\t' read -r _ _ file line _ _ old new _ _ \
  < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "${file:-}" ] || { echo "equiv.sh: no row $id" >&2; exit 2; }

work=$(realpath -m "${BUILD:-build}")/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work/tree/$(dirname "$file")"
cp "$root/$file" "$work/tree/$file"
python3 "$here/mutate.py" apply "$work/tree" "$file" "$line" "$old" "$new"

# Whole file list with its nested lists expanded, and the mutated copy
# standing in for its file in the gate
expand_list() {
  local entry
  while IFS= read -r entry; do
    case $entry in
      "-f "*) expand_list "$root/${entry#-f }" ;;
      *) echo "$entry" ;;
    esac
  done < "$1"
}
expand_list "$root/rtl/cl_top.f" \
  | sed "s|^rtl/|$root/rtl/|; s|^+incdir+rtl/|+incdir+$root/rtl/|" > "$work/gold.f"
sed "s|^$root/$file\$|$work/tree/$file|" "$work/gold.f" > "$work/gate.f"
read_cmd() {
  echo "read_slang -DSYNTHESIS -f $1 --top $top $overrides"
}
{
  echo "[gold]"
  read_cmd "$work/gold.f"
  echo "prep -top $top"
  echo
  echo "[gate]"
  read_cmd "$work/gate.f"
  echo "prep -top $top"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 2"
  echo "engine smtbmc bitwuzla"
} > "$work/$id.eqy"

cd "$work"
eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
grep "Successfully proved designs equivalent" eqy.log
