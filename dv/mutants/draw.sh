#!/usr/bin/env bash
# usage: dv/mutants/draw.sh UNIT COUNT TEST CLASS [only]
# Draws COUNT lines of rtl/*/lnh_UNIT.sv and rtl/*/lnh_UNIT_*.sv (with "only", of lnh_UNIT.sv alone) of one
# class (control or data) and appends one mutant per line to dv/mutants/mutants.tsv, checked by make test-TEST.
# Lines that already have a row are not drawn again. With MUTANT_SINCE set to a revision, only lines added or
# changed since that revision (git diff -U0) are drawn.
# seed_bytes was made with: yes "lanin-hub mutant draw, fixed seed text for shuf" | head -c 16384
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
count=$2
test=$3
want=$4
scope=${5:-}
[[ $want == control || $want == data ]] || { echo "draw: class must be control or data" >&2; exit 1; }
control_pattern='(valid|ready|state|count|ptr|pointer|req|grant|take|start|stop|flush|running|expired|rst|_en|en_i|we_i|re_i|if \()'
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
since=${MUTANT_SINCE:-}
if [[ $scope == only ]]; then
  files=$(ls rtl/*/lnh_"$unit".sv 2> /dev/null || true)
else
  files=$(ls rtl/*/lnh_"$unit".sv rtl/*/lnh_"$unit"_*.sv 2> /dev/null || true)
fi
[[ -n $files ]] || { echo "draw: no RTL files for unit $unit" >&2; exit 1; }

# lines added or changed since the revision, as FILE<tab>LINE
changed=
if [[ -n $since ]]; then
  git rev-parse --verify --quiet "$since^{commit}" > /dev/null || { echo "draw: no revision $since" >&2; exit 1; }
  changed=$(for file in $files; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split($3, range, ",")
        start = substr(range[1], 2) + 0
        length_ = (2 in range) ? range[2] + 0 : 1
        for (line = start; line < start + length_; line++) print file "\t" line
      }'
  done)
  [[ -n $changed ]] || { echo "draw: no lines of unit $unit changed since $since" >&2; exit 1; }
fi

# candidate lines: logic only, no comments, declarations or assertion blocks
candidates=$(for file in $files; do
  awk -v file="$file" '
    /^`ifndef LNH_NO_SVA/ { sva = 1 }
    sva && /^`endif/ { sva = 0; next }
    sva { next }
    { text = $0; sub(/\/\/.*/, "", text); gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == "" || text ~ /^(for \(genvar|module|endmodule|input|output|logic|parameter|localparam|typedef|import|package|endpackage|function|endfunction|task|endtask|genvar|`|\)|end|begin|else begin|end else begin|always|assign [a-z_]+ = [a-z_]+;$)/ { next }
    text ~ /( == | != | && | \|\| | [+-] |1'\''b[01]|'\''0|if \(| \? | >= | < | > | & | \| |[0-9]'\''d[0-9])/ { print file "\t" NR "\t" text }
  ' "$file"
done | awk -F'\t' -v table="$table" '
    BEGIN { while ((getline row < table) > 0) { split(row, field, "\t"); drawn[field[3] "\t" field[4]] = 1 } }
    !(($1 "\t" $2) in drawn)
  ' | CHANGED=$changed awk -F'\t' -v since="$since" '
    BEGIN { count = split(ENVIRON["CHANGED"], entry, "\n"); for (i = 1; i <= count; i++) wanted[entry[i]] = 1 }
    since == "" || (($1 "\t" $2) in wanted)
  ' | awk -F'\t' -v want="$want" -v pattern="$control_pattern" '($3 ~ pattern) == (want == "control")' \
  | shuf --random-source=dv/mutants/seed_bytes -n "$count")

next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

# the first operator of this fixed list that applies to the line is used
while IFS=$'\t' read -r file line text; do
  [[ -n $file ]] || continue
  new=$(perl -e '
    $_ = $ARGV[0];
    s/ == / != / and print and exit;
    s/ != / == / and print and exit;
    s/ && / || / and print and exit;
    s/ \|\| / && / and print and exit;
    s/ \+ / - / and print and exit;
    s/ - / + / and print and exit;
    s/if \((.*)\) begin/if (!($1)) begin/ and print and exit;
    s/ \? ([^:]+) : ([^;]+);/ ? $2 : $1;/ and print and exit;
    s/1\x27b1/1\x27b0/ and print and exit;
    s/1\x27b0/1\x27b1/ and print and exit;
    s/\x270/\x271/ and print and exit;
    s/ >= / > / and print and exit;
    s/ < / <= / and print and exit;
    s/ > / >= / and print and exit;
    s/ & / | / and print and exit;
    s/ \| / & / and print and exit;
    s/([0-9]+)\x27d([0-9]+)/$1 . "\x27d" . ($2 + 1)/e and print and exit;
  ' "$text")
  if [[ -z $new || $new == "$text" ]]; then
    echo "draw: no operator fits $file:$line, skipped" >&2
    continue
  fi
  class=$want
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" "$text" "$new" "$test" >> "$table"
  echo "M$(printf %03d "$next_id") $file:$line $class"
  next_id=$((next_id + 1))
done <<< "$candidates"
