#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
# Applies each mutant of the table to its own copy of rtl/ and runs its test.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waived_file=dv/mutants/waived.txt
equivalent_file=dv/mutants/equivalent.txt
open_file=dv/mutants/open.txt
scratch=${MUTANT_SCRATCH:-build/mutants}
limit=${MUTANT_TIMEOUT:-1800}

# waived: at most two, each with a reason; equivalent: proved by eqy; open: survivors still owed a
# test, listed as known issues
declare -A waived=() equivalent=() open=()
read_ids() {
  local -n ids=$1
  local id _
  while read -r id _; do
    [[ -z $id || $id == \#* ]] && continue
    ids[$id]=1
  done < "$2"
}
read_ids waived "$waived_file"
read_ids equivalent "$equivalent_file"
read_ids open "$open_file"
[[ ${#waived[@]} -le 2 ]] || { echo "FAIL mutants: more than two waivers in $waived_file"; exit 1; }

rows=$(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
if [[ $# -gt 0 ]]; then
  rows=$(awk -F'\t' -v wanted=" $* " 'index(wanted, " " $1 " ")' <<< "$rows")
fi
[[ -n $rows ]] || { echo "FAIL mutants: no mutants in $table"; exit 1; }

# a fragment that names rtl/ directly would build the unmutated design and let every mutant survive
direct=$(grep -lE '(^|[[:space:]:=])rtl/' dv/*/rules.mk formal/rules.mk 2> /dev/null || true)
[[ -z $direct ]] || { echo "FAIL mutants: these fragments name rtl/ instead of \$(RTL_DIR): $direct"; exit 1; }

killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line class old new test; do
  copy=$scratch/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  target=$copy/$file

  # the drawn line must still hold the old text
  current=$(sed -n "${line}p" "$target" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "LINE-GONE $id $file:$line"
    broken=$((broken + 1))
    continue
  fi
  OLD=$old NEW=$new perl -i -pe 'if ($. == '"$line"') { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$target"

  # a mutant's top-level testbench is built without optimization, which builds three times faster for runs
  # that last seconds
  timeout "$limit" make --no-print-directory "test-$test" RTL_DIR="$copy/rtl" TEST_BUILD="$copy/test" \
    DV_TOP_OPT=-O0 > "$copy/run.log" 2>&1
  status=$?
  if grep -qE "^FAIL [^:]*: build (error|failed)" "$copy/run.log"; then
    echo "NO-BUILD $id $file:$line, see $copy/run.log"
    broken=$((broken + 1))
  elif [[ $status == 124 ]]; then
    echo "TIMEOUT $id $file:$line after ${limit}s"
    broken=$((broken + 1))
  elif [[ $status == 0 ]] && grep -qx "PASS $test" "$copy/run.log"; then
    if [[ -n ${waived[$id]:-} ]]; then
      echo "SURVIVED $id $file:$line (waived)"
    elif [[ -n ${equivalent[$id]:-} ]]; then
      echo "SURVIVED $id $file:$line (proved equivalent, $equivalent_file)"
    elif [[ -n ${open[$id]:-} ]]; then
      echo "KNOWN-SURVIVED $id $file:$line (listed in $open_file)"
    else
      echo "SURVIVED $id $file:$line $class: $new"
      survived=$((survived + 1))
    fi
  else
    echo "KILLED $id by $test"
    killed=$((killed + 1))
  fi
done <<< "$rows"

echo "$killed killed, $survived survived, $broken did not run"
[[ $survived == 0 && $broken == 0 ]]
