#!/usr/bin/env bash
# usage: report.sh OUT_DIR EXCLUSIONS LINE_PERCENT BRANCH_PERCENT DATA...
# PROTECTED_BINS holds patterns of functional bins that no exclusion may match.
set -euo pipefail
export LC_ALL=C

out=$1
exclusions=$2
line_target=$3
arm_target=$4
shift 4

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

command -v verilator_coverage > /dev/null || fail "verilator_coverage is not installed"
[[ -f $exclusions ]] || fail "exclusion list $exclusions is missing"
(($# > 0)) || fail "no coverage data"

rm -rf "$out/filtered" "$out/functional"
mkdir -p "$out/filtered" "$out/functional"

# resolve the exclusion list into line ranges
ranges=$out/excluded_ranges.txt
bin_patterns=$out/excluded_bins.txt
: > "$ranges"
: > "$bin_patterns"
while read -r pattern region reason; do
  [[ -z $pattern || $pattern == \#* ]] && continue
  [[ -n $reason ]] || fail "exclusion '$pattern $region' has no reason"
  files=$(compgen -G "$pattern") || fail "exclusion '$pattern' matches no file"
  found=0
  for file in $files; do
    case $region in
      sva | sim)
        [[ $region == sva ]] && guard=LNH_NO_SVA || guard=SYNTHESIS
        # nested conditionals inside a block end at their own `endif
        found_here=$(awk -v file="$file" -v guard="$guard" '
          depth == 0 && $1 == "`ifndef" && $2 == guard { depth = 1; first = NR; next }
          depth > 0 && $1 ~ /^`if(n?def)?$/ { depth++ }
          depth > 0 && $1 == "`endif" { if (--depth == 0) print file, first, NR }' "$file" | tee -a "$ranges" | wc -l)
        found=$((found + found_here))
        ;;
      function:*)
        found_here=$(awk -v file="$file" -v name="${region#function:}" '
          $1 == "function" && index($0, " " name "(") { first = NR }
          first && $1 == "endfunction" { print file, first, NR; first = 0 }' "$file" | tee -a "$ranges" | wc -l)
        found=$((found + found_here))
        ;;
      [0-9]*-[0-9]*)
        echo "$file ${region%-*} ${region#*-}" >> "$ranges"
        found=$((found + 1))
        ;;
      bin:*)
        printf '%s\t%s\n' "$file" "${region#bin:}" >> "$bin_patterns"
        found=$((found + 1))
        ;;
      *) fail "exclusion '$pattern' has an unknown region '$region'" ;;
    esac
  done
  ((found > 0)) || fail "exclusion '$pattern $region' matches no block"
done < "$exclusions"

# keep the points of rtl/ outside the excluded ranges
for data in "$@"; do
  [[ -s $data ]] || fail "coverage data $data is missing"
  awk -v ranges="$ranges" '
    BEGIN {
      while ((getline entry < ranges) > 0) {
        split(entry, field, " ")
        count[field[1]]++
        first[field[1], count[field[1]]] = field[2]
        last[field[1], count[field[1]]] = field[3]
      }
    }
    !/^C / { print; print > functional; next }
    /\001t\002(covergroup|user)\001/ { print > functional; next }
    {
      if (!match($0, /\001f\002[^\001]*/)) { print "unparsed coverage line: " $0 > "/dev/stderr"; exit 1 }
      file = substr($0, RSTART + 3, RLENGTH - 3)
      if (!match($0, /\001l\002[0-9]+/)) { print "unparsed coverage line: " $0 > "/dev/stderr"; exit 1 }
      line = substr($0, RSTART + 3, RLENGTH - 3) + 0
      if (file !~ /^rtl\//) next
      for (i = 1; i <= count[file]; i++) {
        if (line >= first[file, i] && line <= last[file, i]) { excluded++; next }
      }
      print
    }
    END { print excluded + 0 > "/dev/stderr" }' functional="$out/functional/$(basename "$data")" "$data" \
    > "$out/filtered/$(basename "$data")" \
    2> "$out/filtered/$(basename "$data" .dat).excluded" || fail "could not filter $data"
done

# merge with the standard tool
verilator_coverage --write "$out/merged.dat" "$out"/filtered/*.dat > "$out/merge.log" 2>&1 \
  || fail "verilator_coverage --write failed, see $out/merge.log"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 \
  || fail "verilator_coverage --write-info failed, see $out/merge.log"
verilator_coverage --report summary "$out/merged.dat" > "$out/summary.txt" 2>> "$out/merge.log" \
  || fail "verilator_coverage --report failed, see $out/merge.log"
grep -q '^SF:rtl/' "$out/merged.info" || fail "the merged data holds no RTL file"

# functional bins, every covergroup bin and cover statement named by its hierarchy
verilator_coverage --write "$out/functional.dat" "$out"/functional/*.dat >> "$out/merge.log" 2>&1 \
  || fail "verilator_coverage --write of the functional points failed, see $out/merge.log"
awk -v patterns="$bin_patterns" -v protected="${PROTECTED_BINS:-}" '
  BEGIN {
    protected_count = split(protected, protected_glob, " ")
    while ((getline entry < patterns) > 0) {
      split(entry, field, "\t")
      count++
      file_glob[count] = field[1]
      name_glob[count] = field[2]
    }
  }
  function glob(pattern) {
    gsub(/[.+^$(){}|\[\]\\]/, "\\\\&", pattern)
    gsub(/\*/, ".*", pattern)
    gsub(/\?/, ".", pattern)
    return "^" pattern "$"
  }
  /^#/ { next }
  !/^C / { print "unparsed functional point: " $0 > "/dev/stderr"; exit 1 }
  {
    if (!match($0, /\001h\002[^\001\047]*/)) { print "unparsed functional point: " $0 > "/dev/stderr"; exit 1 }
    name = substr($0, RSTART + 3, RLENGTH - 3)
    if (!match($0, /\001f\002[^\001\047]*/)) { print "unparsed functional point: " $0 > "/dev/stderr"; exit 1 }
    file = substr($0, RSTART + 3, RLENGTH - 3)
    if ($NF !~ /^[0-9]+$/) { print "unparsed functional point: " $0 > "/dev/stderr"; exit 1 }
    kind = /\001t\002user\001/ ? "cover" : "bin"
    # a cover statement is one bin over every instance and testbench that holds it, like a branch arm
    if (kind == "cover") {
      if (!match($0, /\001o\002[^\001\047]*/)) { print "unparsed functional point: " $0 > "/dev/stderr"; exit 1 }
      name = file ":" substr($0, RSTART + 3, RLENGTH - 3)
    }
    hits[name] += $NF
    kinds[name] = kind
    for (i = 1; i <= count; i++) {
      if (file ~ glob(file_glob[i]) && name ~ glob(name_glob[i])) { excluded[name] = 1; used[i] = 1 }
    }
  }
  END {
    for (i = 1; i <= count; i++) {
      if (!(i in used)) { print "exclusion " name_glob[i] " matches no functional point" > "/dev/stderr"; exit 1 }
    }
    for (name in excluded) {
      for (i = 1; i <= protected_count; i++) {
        if (name ~ glob(protected_glob[i])) { print "bin " name " may not be excluded" > "/dev/stderr"; exit 1 }
      }
    }
    for (name in hits) {
      state = (name in excluded) ? "excluded" : (hits[name] > 0 ? "hit" : "missed")
      print kinds[name], state, hits[name], name
    }
  }' "$out/functional.dat" | sort -k4,4 > "$out/bins.txt" || fail "could not read the functional points"
[[ -s $out/bins.txt ]] || fail "the data holds no functional point"

# lines from the lcov records, branch arms by source position
awk '
  /^SF:/ { file = substr($0, 4); files[file] = 1; next }
  /^DA:/ { split(substr($0, 4), field, ","); lines[file]++; if (field[2] > 0) lines_hit[file]++ }
  END { for (file in files) print file, lines[file] + 0, lines_hit[file] + 0 }' "$out/merged.info" \
  | sort -k1,1 > "$out/lines.txt"
awk '
  /^C / && /\001t\002branch\001/ {
    match($0, /\001f\002[^\001]*/); file = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\001l\002[^\001]*/); line = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\001n\002[^\001]*/); column = substr($0, RSTART + 3, RLENGTH - 3)
    match($0, /\001o\002[^\001]*/); arm = substr($0, RSTART + 3, RLENGTH - 3)
    key = file SUBSEP line SUBSEP column SUBSEP arm
    owner[key] = file
    if ($NF > 0) hit[key] = 1
  }
  END {
    for (key in owner) { arms[owner[key]]++; if (key in hit) arms_hit[owner[key]]++ }
    for (file in arms) print file, arms[file], arms_hit[file] + 0
  }' "$out/merged.dat" | sort -k1,1 > "$out/branches.txt"

join -a 1 -e 0 -o 0,1.2,1.3,2.2,2.3 "$out/lines.txt" "$out/branches.txt" > "$out/files.txt"

percent() {
  awk -v hit="$1" -v total="$2" 'BEGIN { if (total == 0) print "-"; else printf "%.1f", 100 * hit / total }'
}

read -r lines lines_hit arms arms_hit < <(awk '{ a += $2; b += $3; c += $4; d += $5 } END { print a, b, c, d }' \
  "$out/files.txt")
line_percent=$(percent "$lines_hit" "$lines")
arm_percent=$(percent "$arms_hit" "$arms")
excluded=$(cat "$out"/filtered/*.excluded | awk '{ total += $1 } END { print total + 0 }')
read -r bins bins_hit bins_excluded < <(awk '{ total++; if ($2 == "hit") hit++; if ($2 == "excluded") skip++ }
  END { print total + 0, hit + 0, skip + 0 }' "$out/bins.txt")
bins_missed=$((bins - bins_hit - bins_excluded))

{
  echo "Line and branch coverage of rtl/, merged from $# runs"
  echo
  printf '%-36s %16s %8s %16s %8s\n' file lines % "branch arms" %
  sort -t ' ' -k1,1 "$out/files.txt" | while read -r file total hit arm_total arm_hit; do
    printf '%-36s %16s %8s %16s %8s\n' "$file" "$hit/$total" "$(percent "$hit" "$total")" \
      "$arm_hit/$arm_total" "$(percent "$arm_hit" "$arm_total")"
  done
  printf '%-36s %16s %8s %16s %8s\n' total "$lines_hit/$lines" "$line_percent" "$arms_hit/$arms" "$arm_percent"
  echo
  echo "Functional coverage: $bins_hit of $((bins - bins_excluded)) bins and cover statements hit, $bins_excluded excluded"
  echo
  printf '%-6s %-9s %10s  %s\n' kind state hits name
  awk '{ printf "%-6s %-9s %10s  %s\n", $1, $2, $3, $4 }' "$out/bins.txt"
  echo
  echo "Least covered files by lines"
  echo
  awk '{ printf "%s %.3f %d %d\n", $1, ($2 ? $3 / $2 : 1), $2, $3 }' "$out/files.txt" | sort -k2,2n -k1,1 | head -10 \
    | while read -r file _ total hit; do
      printf '%-36s %8s\n' "$file" "$(percent "$hit" "$total")"
    done
  echo
  echo "Files without coverage points"
  echo
  for file in rtl/*/*.sv; do
    grep -q "^$file " "$out/files.txt" || echo "$file"
  done
  echo
  echo "Runs merged"
  echo
  for data in "$@"; do basename "$data" .dat; done
  if [[ -s $out/known_failing.txt ]]; then
    echo
    echo "Known failing runs, which write no coverage data"
    echo
    cat "$out/known_failing.txt"
  fi
  echo
  echo "$excluded points excluded by $exclusions, ranges in $ranges"
  echo
  echo "verilator_coverage --report summary, points per instance context before the merge by position"
  cat "$out/summary.txt"
} > "$out/report.txt"

# the target is met only when lines and branch arms reach theirs, every bin not excluded is hit and every run passed
figures="$line_percent% of lines, $arm_percent% of branch arms, $bins_hit of $((bins - bins_excluded)) functional bins"
if [[ -n ${FAILED_RUNS:-} ]]; then
  result="FAIL coverage: $figures, runs failed: $FAILED_RUNS"
elif ! awk -v a="$lines_hit" -v b="$lines" -v c="$arms_hit" -v d="$arms" -v t="$line_target" -v u="$arm_target" \
  'BEGIN { exit !(b > 0 && d > 0 && 100 * a >= t * b && 100 * c >= u * d) }'; then
  result="FAIL coverage: $figures, targets $line_target% of lines and $arm_target% of branch arms"
elif ((bins_missed > 0)); then
  result="FAIL coverage: $figures, $bins_missed not hit and not excluded"
else
  result="PASS coverage: $figures"
fi
printf '\n%s\n' "$result" >> "$out/report.txt"
echo "$result"
[[ $result == PASS* ]]
