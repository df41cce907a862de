#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
# Applies each mutant of the table to its own copy of rtl/ and runs its test. With MUTANT_SCHEMATA set to a
# folder that dv/mutants/schemata.sh has built, a row placed there is first run on that build.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waived_file=dv/mutants/waived.txt
equivalent_file=dv/mutants/equivalent.txt
open_file=dv/mutants/open.txt
scratch=${MUTANT_SCRATCH:-build/mutants}
limit=${MUTANT_TIMEOUT:-1800}
schemata=${MUTANT_SCHEMATA:-}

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
declare -A simulator_kills=()
read_ids simulator_kills dv/mutants/simulator_kills.txt
[[ ${#waived[@]} -le 2 ]] || { echo "FAIL mutants: more than two waivers in $waived_file"; exit 1; }

rows=$(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
if [[ $# -gt 0 ]]; then
  rows=$(awk -F'\t' -v wanted=" $* " 'index(wanted, " " $1 " ")' <<< "$rows")
fi
[[ -n $rows ]] || { echo "FAIL mutants: no mutants in $table"; exit 1; }

# a fragment that names rtl/ directly would build the unmutated design and let every mutant survive
direct=$(grep -lE '(^|[[:space:]:=])rtl/' dv/*/rules.mk formal/rules.mk 2> /dev/null || true)
[[ -z $direct ]] || { echo "FAIL mutants: these fragments name rtl/ instead of \$(RTL_DIR): $direct"; exit 1; }

listed() {
  [[ -n ${waived[$1]:-} || -n ${equivalent[$1]:-} || -n ${open[$1]:-} ]]
}

# A schemata result is taken only where it agrees with the lists: a kill of an unlisted row or of a row of
# simulator_kills.txt, or a survival of a listed one. Any other outcome, and a time-out, is decided on the
# row's own copy.
on_schemata() {
  local id=$1 file=$2 line=$3 test=$4 current status
  grep -qxP "$id\tschemata" "$schemata/rows.tsv" 2> /dev/null || return 1
  current=$(sed -n "${line}p" "$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  [[ $current == "$5" ]] || return 1
  timeout "$limit" make --no-print-directory "test-$test" RTL_DIR="$schemata/rtl" TEST_BUILD="$schemata/test" \
    DV_TOP_OPT="${MUTANT_SCHEMATA_OPT:--O1}" MUTANT_ARGS="+mutant=$id" > "$schemata/$id.log" 2>&1
  status=$?
  if [[ $status == 124 ]] || grep -qE "^FAIL [^:]*: build (error|failed)" "$schemata/$id.log"; then
    return 1
  elif [[ $status == 0 ]] && grep -qx "PASS $test" "$schemata/$id.log"; then
    listed "$id" || return 1
    [[ -z ${simulator_kills[$id]:-} ]] || return 1
    outcome=survived
  else
    listed "$id" && [[ -z ${simulator_kills[$id]:-} ]] && return 1
    outcome=killed
  fi
}

killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line class old new test; do
  outcome=
  if [[ -n $schemata ]] && on_schemata "$id" "$file" "$line" "$test" "$old"; then
    if [[ $outcome == killed ]]; then
      echo "KILLED $id by $test"
      killed=$((killed + 1))
    elif [[ -n ${waived[$id]:-} ]]; then
      echo "SURVIVED $id $file:$line (waived)"
    elif [[ -n ${equivalent[$id]:-} ]]; then
      echo "SURVIVED $id $file:$line (proved equivalent, $equivalent_file)"
    else
      echo "KNOWN-SURVIVED $id $file:$line (listed in $open_file)"
    fi
    continue
  fi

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
