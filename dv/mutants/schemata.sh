#!/usr/bin/env bash
# usage: dv/mutants/schemata.sh RESULTS_DIR TEST...
# Runs the rows of the listed tests that dv/mutants/schemata.py places in a schemata on one build of it, and
# leaves ID.log and ID.rc for each in RESULTS_DIR, as the per-row rule of the Makefile does. The other rows of
# these tests are left to that rule.
set -uo pipefail
cd "$(dirname "$0")/../.."

results=$1
shift
tests=$*
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
scratch=${MUTANT_SCRATCH:-build/mutants}
# the first run of a test also builds its testbench, which on a loaded two-core machine can take longer than
# the limit of a run
limit=${MUTANT_BUILD_TIMEOUT:-7200}
folder=$scratch/schemata/${tests// /+}
mkdir -p "$results"

if ! python3 dv/mutants/schemata.py "$table" "$folder" $tests; then
  echo "FAIL mutants: dv/mutants/schemata.py did not write the schemata of $tests"
  exit 1
fi
ids=$(awk -F'\t' '$2 == "schemata" { print $1 }' "$folder/rows.tsv")

# The schemata must build and pass each test with no row chosen. Otherwise its rows run on their own copies.
export MUTANT_SCHEMATA=$folder
# A top-level schemata runs each test to the end with no row chosen and again for every surviving row, so it is
# built at -O1, where a copy of rtl/ builds for one run and stays at -O0.
export MUTANT_SCHEMATA_OPT=${MUTANT_SCHEMATA_OPT:--O1}
for test in $tests; do
  timeout "$limit" make --no-print-directory "test-$test" RTL_DIR="$folder/rtl" TEST_BUILD="$folder/test" \
    DV_TOP_OPT="$MUTANT_SCHEMATA_OPT" MUTANT_ARGS=+mutant=M0 > "$folder/$test.log" 2>&1
  status=$?
  if [[ $status != 0 ]] || ! grep -qx "PASS $test" "$folder/$test.log"; then
    echo "note: the schemata of ${tests// /+} fails $test with no row chosen (see $folder/$test.log), so its rows run on their own copies"
    MUTANT_SCHEMATA=
    break
  fi
done

for id in $ids; do
  dv/mutants/run.sh "$id" > "$results/$id.log" 2>&1
  echo $? > "$results/$id.rc"
done
