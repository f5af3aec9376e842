#!/usr/bin/env bash
# usage: coverage_report.sh TEST...
# an exclusion is a line FILE FIRST[-LAST][:ARM] REASON, ARM being a point comment such as else
set -uo pipefail

target=90
known_list=dv/tests/known_failing.list
exclusions=dv/coverage/exclusions
test_dir=build/test
report=build/coverage

fail() {
  echo "coverage failed: $1"
  exit 1
}

rm -rf "$report"
mkdir -p "$report/files"

# results and data of every run
data=()
failed=0
for name in "$@"; do
  result=$(cat "$test_dir/$name.result" 2>/dev/null || echo not-run)
  if [ "$result" != pass ]; then
    if [ -f "$known_list" ] && awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$known_list"; then
      echo "$name: $result, listed in $known_list"
    else
      echo "$name: $result, see $test_dir/$name.log"
      failed=$((failed + 1))
    fi
  fi
  if [ -s "$test_dir/$name.dat" ]; then
    data+=("$test_dir/$name.dat")
  elif [ "$result" = pass ]; then
    echo "$name: passed but wrote no $test_dir/$name.dat"
    failed=$((failed + 1))
  fi
done
[ "$failed" -eq 0 ] || fail "$failed runs failed or left no data"
[ "${#data[@]}" -gt 0 ] || fail "no coverage data"

verilator_coverage --write "$report/merged.dat" "${data[@]}" > "$report/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge, see $report/merge.log"

# rtl points, with waived lines taken out
# A point is counted once per source position, so the instance path and the
# parameter suffix of the module are dropped before the points are merged again.
# Otherwise a point would be counted once per testbench and once per parameter set.
awk -v exclusions="$exclusions" -v excluded_out="$report/excluded.txt" '
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      fields = split(entry, part, /[[:space:]]+/)
      if (fields < 3 || part[2] !~ /^[0-9]+(-[0-9]+)?(:[a-z_]+)?$/) {
        print "bad exclusion, file, lines and a reason are needed: " entry > "/dev/stderr"
        bad = 1
        continue
      }
      count++
      waiver_file[count] = part[1]
      split(part[2], lines, ":")
      waiver_arm[count] = lines[2]
      split(lines[1], range, "-")
      waiver_first[count] = range[1] + 0
      waiver_last[count] = (range[2] == "" ? range[1] : range[2]) + 0
      waiver_text[count] = entry
    }
  }
  /^#/ { print; next }
  {
    key = $0
    if (!match(key, /\001f\002[^\001\047]*/) || !match(key, /\001t\002[^\001\047]*/)) next
    kind = substr(key, RSTART + 3, RLENGTH - 3)
    if (kind != "line" && kind != "branch") next
    match(key, /\001f\002[^\001\047]*/)
    file = substr(key, RSTART + 3, RLENGTH - 3)
    if (file !~ /^rtl\//) next

    gsub(/\001h\002[^\001\047]*/, "", key)
    if (match(key, /\001page\002[^\001\047]*/)) {
      page = substr(key, RSTART, RLENGTH)
      cut = index(page, "__")
      if (cut > 0) key = substr(key, 1, RSTART - 1) substr(page, 1, cut - 1) substr(key, RSTART + RLENGTH)
    }

    match(key, /\001l\002[0-9]+/)
    line = substr(key, RSTART + 3, RLENGTH - 3) + 0
    arm = ""
    if (match(key, /\001o\002[^\001\047]*/)) arm = substr(key, RSTART + 3, RLENGTH - 3)
    point = substr(key, 1, length(key) - length($NF))
    for (waiver = 1; waiver <= count; waiver++) {
      if (waiver_file[waiver] == file && line >= waiver_first[waiver] && line <= waiver_last[waiver] &&
          (waiver_arm[waiver] == "" || waiver_arm[waiver] == arm)) {
        if (!((waiver, point) in excluded)) waiver_hits[waiver]++
        excluded[waiver, point] = 1
        if ($NF > 0) waiver_run[waiver] = 1
        next
      }
    }
    print key
  }
  END {
    for (waiver = 1; waiver <= count; waiver++) {
      printf "%4d  %s\n", waiver_hits[waiver], waiver_text[waiver] > excluded_out
      if (waiver_hits[waiver] == 0) {
        print "exclusion matches no point: " waiver_text[waiver] > "/dev/stderr"
        bad = 1
      } else if (waiver_run[waiver]) {
        print "exclusion covers points that the tests reach: " waiver_text[waiver] > "/dev/stderr"
        bad = 1
      }
    }
    exit bad
  }
' "$report/merged.dat" > "$report/rtl_points.dat" || fail "exclusions in $exclusions do not apply"

verilator_coverage --write "$report/rtl.dat" "$report/rtl_points.dat" > "$report/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge the rtl points, see $report/merge.log"

verilator_coverage --annotate "$report/annotated" --annotate-min 1 --annotate-all \
  "$report/rtl.dat" > "$report/annotate.log" 2>&1 ||
  fail "verilator_coverage could not annotate, see $report/annotate.log"

# cover points by checker module and label, summed over instances and runs
cover_points_of() {
  awk '
    /^#/ || !match($0, /\001t\002[^\001\047]*/) { next }
    {
      kind = substr($0, RSTART + 3, RLENGTH - 3)
      if (kind == "line" || kind == "branch") next
      module = ""
      if (match($0, /\001page\002[^\001\047]*/)) module = substr($0, RSTART + 6, RLENGTH - 6)
      sub(/^v_[a-z]*\//, "", module)
      cut = index(module, "__")
      if (cut > 0) module = substr(module, 1, cut - 1)
      label = ""
      if (match($0, /\001o\002[^\001\047]*/)) label = substr($0, RSTART + 3, RLENGTH - 3)
      count[module "." label] += $NF
    }
    END { for (name in count) print name, count[name] }' "$1" | sort
}

cover_points_of "$report/merged.dat" > "$report/cover_points.txt"
for name in "$@"; do
  [ -s "$test_dir/$name.dat" ] || continue
  cover_points_of "$test_dir/$name.dat" | awk -v run="$name" '$2 > 0 { print $1, run }'
done > "$report/cover_runs.txt"

# hit and total of a type from verilator_coverage --report summary
summary_of() {
  verilator_coverage --report summary "$1" 2> /dev/null | awk -v kind="$2" '
    $1 == kind && match($0, /\( *[0-9]+\/ *[0-9]+\)/) {
      split(substr($0, RSTART + 1, RLENGTH - 2), value, "/")
      print value[1] + 0, value[2] + 0
      found = 1
    }
    END { exit !found }'
}

# percentages are cut, not rounded, so that 89.96 is never shown as 90.0
percent() {
  awk -v hit="$1" -v total="$2" 'BEGIN { if (total == 0) print "-"; else printf "%.1f%%", int(1000 * hit / total) / 10 }'
}

# lines of the unhit points
uncovered_of() {
  awk '$NF == 0 && match($0, /\001l\002[0-9]+/) { print substr($0, RSTART + 3, RLENGTH - 3) }' "$1" |
    sort -nu | head -n 8 | paste -sd ' ' -
}

printf '%-26s %18s %18s  %s\n' file lines branches "first uncovered lines"
while read -r source; do
  name=$(basename "$source")
  awk -v file="$source" '/^#/ || index($0, "\001f\002" file "\001") { print }' \
    "$report/rtl.dat" > "$report/files/$name.dat"
  if ! grep -q "^C " "$report/files/$name.dat"; then
    printf '%-26s %18s %18s\n' "$name" "no points" ""
    continue
  fi
  lines=$(summary_of "$report/files/$name.dat" line) || fail "no line summary for $source"
  branches=$(summary_of "$report/files/$name.dat" branch) || fail "no branch summary for $source"
  read -r line_hit line_total <<< "$lines"
  read -r branch_hit branch_total <<< "$branches"
  uncovered=$(uncovered_of "$report/files/$name.dat")
  printf '%-26s %7s %10s %7s %10s  %s\n' "$name" \
    "$(percent "$line_hit" "$line_total")" "($line_hit/$line_total)" \
    "$(percent "$branch_hit" "$branch_total")" "($branch_hit/$branch_total)" "$uncovered"
done < <(grep -h '^rtl/.*\.sv$' rtl/gzws_r.f rtl/gzws_c.f | sort -u)

lines=$(summary_of "$report/rtl.dat" line) || fail "no line summary"
branches=$(summary_of "$report/rtl.dat" branch) || fail "no branch summary"
read -r line_hit line_total <<< "$lines"
read -r branch_hit branch_total <<< "$branches"
[ "$line_total" -gt 0 ] && [ "$branch_total" -gt 0 ] || fail "no rtl points in the data"
printf '%-26s %7s %10s %7s %10s\n' total \
  "$(percent "$line_hit" "$line_total")" "($line_hit/$line_total)" \
  "$(percent "$branch_hit" "$branch_total")" "($branch_hit/$branch_total)"

echo
if [ -s "$report/excluded.txt" ]; then
  echo "points excluded by $exclusions:"
  cat "$report/excluded.txt"
else
  echo "no exclusions"
fi
echo "annotated sources in $report/annotated"
echo "lines count the statement blocks of procedural code, so a continuous assignment carries no line point"
echo "branches count the if, else, case and ?: arms, the ?: of continuous assignments included"
echo

echo "cover points, with the hit count and the first runs that hit each:"
awk -v runs="$report/cover_runs.txt" '
  BEGIN {
    while ((getline entry < runs) > 0) {
      split(entry, part, " ")
      hits[part[1]]++
      if (hits[part[1]] <= 3) list[part[1]] = list[part[1]] (hits[part[1]] > 1 ? " " : "") part[2]
    }
  }
  {
    more = hits[$1] > 3 ? sprintf(" and %d more", hits[$1] - 3) : ""
    printf "  %-50s %9d  %s%s\n", $1, $2, list[$1], more
  }' "$report/cover_points.txt"
cover_total=$(wc -l < "$report/cover_points.txt")
cover_hit=$(awk '$2 > 0' "$report/cover_points.txt" | wc -l)
if [ "$cover_hit" -lt "$cover_total" ]; then
  echo "cover points missed:"
  awk '$2 == 0 { print "  " $1 }' "$report/cover_points.txt"
fi
echo

figure() {
  awk -v name="$1" -v hit="$2" -v total="$3" -v target="$target" 'BEGIN {
    printf "FIGURE %s=%.1f%% target=%d%% %s\n", name, int(1000 * hit / total) / 10, target,
      (100 * hit >= target * total ? "MET" : "MISSED")
  }'
}
figure coverage_lines "$line_hit" "$line_total"
figure coverage_branches "$branch_hit" "$branch_total"

if [ "$cover_total" -gt 0 ] && [ "$cover_hit" -eq "$cover_total" ]; then
  echo "FIGURE cover_points=$cover_hit/$cover_total target=all MET"
else
  echo "FIGURE cover_points=$cover_hit/$cover_total target=all MISSED"
fi
