#!/usr/bin/env bash
# usage: dv/mutants/equiv/prove.sh ID
# Makes the mutated copy of row ID with run.sh, then runs the row's proof and its neighbour jobs.
set -uo pipefail
cd "$(dirname "$0")/../../.."

id=${1:?usage: dv/mutants/equiv/prove.sh ID}
limit=${PROOF_TIMEOUT:-3600}
equiv=dv/mutants/equiv
log=build/equiv/$id.run.log

listed_in() { grep -qE "^$id( |\$)" "dv/mutants/$1"; }
if listed_in equivalent.txt && listed_in simulator_kills.txt; then
  expect="KILLED $id by "
  note=", killed in simulation only, see simulator_kills.txt"
elif listed_in equivalent.txt; then
  expect="SURVIVED $id .*\(proved equivalent"
  note=
elif listed_in waived.txt; then
  expect="SURVIVED $id .*\(waived\)"
  note=", row waived in waived.txt, proves the unit only"
elif listed_in open.txt; then
  expect="KNOWN-SURVIVED $id "
  note=", row open in open.txt, proves the unit only"
else
  echo "FAIL $id: $equiv holds a proof of a row that none of equivalent.txt, waived.txt and open.txt lists"
  exit 1
fi
if [[ -f $equiv/$id.eqy && -f $equiv/$id.sby ]] || [[ ! -f $equiv/$id.eqy && ! -f $equiv/$id.sby ]]; then
  echo "FAIL $id: needs exactly one of $equiv/$id.eqy and $equiv/$id.sby"
  exit 1
fi

# the copy, made the documented way, which also checks that the row still survives its test
mkdir -p build/equiv
MUTANT_SCRATCH=build/mutants MUTANT_SCHEMATA= dv/mutants/run.sh "$id" > "$log" 2>&1
grep -qE "^$expect" "$log" || { echo "FAIL $id: run.sh did not report the row as listed, see $log"; exit 1; }

if [[ -f $equiv/$id.eqy ]]; then
  (cd $equiv && timeout "$limit" eqy -d "../../../build/eqy/$id" -f "$id.eqy") > "build/equiv/$id.eqy.log" 2>&1
  status=$?
  if [[ $status != 0 ]] || ! grep -q 'Successfully proved designs equivalent' "build/equiv/$id.eqy.log"; then
    echo "FAIL $id: eqy exited with $status, see build/equiv/$id.eqy.log"
    exit 1
  fi
  proofs="$id.eqy"
else
  result=$(dv/mutants/equiv/prove_reset.sh "$id")
  [[ $result == PASS* ]] || { echo "FAIL $id: ${result#FAIL equiv-$id: }"; exit 1; }
  proofs="$id.sby"
fi

# jobs that prove the rule of the neighbour that a proof assumes
for job in "$equiv/${id}"_*.sby; do
  [[ -f $job ]] || continue
  name=$(basename "$job" .sby)
  (cd $equiv && timeout "$limit" sby -f -d "../../../build/equiv/$name" "$name.sby") > "build/equiv/$name.log" 2>&1
  status=$(head -n 1 "build/equiv/$name/status" 2> /dev/null | cut -d ' ' -f 1)
  [[ $status == PASS ]] || { echo "FAIL $id: $name.sby gave ${status:-no status}, see build/equiv/$name.log"; exit 1; }
  proofs+=", $name.sby"
done

echo "PASS $id ($proofs$note)"
