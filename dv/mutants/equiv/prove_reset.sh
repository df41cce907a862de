#!/usr/bin/env bash
# usage: dv/mutants/equiv/prove_reset.sh ID, after dv/mutants/run.sh ID made the mutated copy
# Runs the SymbiYosys job ID.sby, which holds the original and the mutated module side by side from reset.
set -uo pipefail
cd "$(dirname "$0")/../../.."

id=${1:?usage: dv/mutants/equiv/prove_reset.sh ID}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=build/equiv/$id

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "FAIL equiv-$id: no row in $table"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"
copy=build/mutants/$id/$file
[[ -f $copy ]] || { echo "FAIL equiv-$id: $copy is missing, run dv/mutants/run.sh $id first"; exit 1; }

# the copy must differ from rtl/ in the drawn line only, and hold the new text there
trim() { sed -n "${2}p" "$1" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'; }
[[ $(trim "$file" "$line") == "$old" ]] || { echo "FAIL equiv-$id: $file:$line no longer holds the old text"; exit 1; }
[[ $(trim "$copy" "$line") == "$new" ]] || { echo "FAIL equiv-$id: $copy:$line does not hold the new text"; exit 1; }
cmp -s <(sed "${line}d" "$file") <(sed "${line}d" "$copy") \
  || { echo "FAIL equiv-$id: $copy differs from $file outside line $line"; exit 1; }

# the mutated module is renamed so that both can be elaborated together
module=$(basename "$file" .sv)
rm -rf "$work"
mkdir -p "$work"
sed -E "s/^module $module( |\$)/module ${module}_mutant\1/" "$copy" > "$work/${module}_mutant.sv"
[[ $(grep -cE "^module ${module}_mutant( |\$)" "$work/${module}_mutant.sv") == 1 ]] \
  || { echo "FAIL equiv-$id: could not rename module $module in $copy"; exit 1; }

depth=$(sed -n 's/^depth *//p' "dv/mutants/equiv/$id.sby")
# a hang past the timeout of the .sby file fails as well
(cd dv/mutants/equiv && timeout 1200 sby -f -d "../../../$work/sby" "$id.sby") > "$work/sby.log" 2>&1
status=$(head -n 1 "$work/sby/status" 2> /dev/null | cut -d ' ' -f 1)
if [[ $status == PASS ]] && grep -q 'induction: Status returned by engine for induction: pass' "$work/sby.log"; then
  echo "PASS equiv-$id: the assertions of the miter hold from reset, k-induction closed at depth $depth"
else
  echo "FAIL equiv-$id: ${status:-no status}, see $work/sby.log"
  exit 1
fi
