#!/usr/bin/env bash
# usage: coverage_report.sh TEST...
# an exclusion is a line FILE FIRST[-LAST][:ARM] REASON, ARM being a point comment such as else
set -uo pipefail
. "$(dirname "$0")/run_results.sh"

target=90
exclusions=dv/coverage/exclusions
test_dir=build/test
report=build/coverage

fail() {
  echo "coverage failed: $1"
  exit 1
}

rm -rf "$report"
mkdir -p "$report"

# results and data of every run
data=()
for name in "$@"; do
  count_run "$name"
  if [ "$counted" = known ]; then
    echo "$name: $note"
  elif [ "$counted" = failed ]; then
    echo "$name: $note, see $test_dir/$name.log"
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

# Every point is counted once per source position and module, so the parameter suffix of
# its module is dropped and its instance path is replaced before verilator_coverage merges
# the points again. The path becomes the file name for a line or branch of the rtl, so that
# the hierarchy report gives the figures of each file, and cover for a cover point. The
# function lines of a header count in every rtl module that includes it, and the copies in
# checkers are dropped with the rest of the checkers. The report reads a dot in a path as a
# level of the hierarchy, so the dot of a header's suffix becomes an underscore.
modules=$(basename -a -s .sv rtl/*.sv | paste -sd ' ' -)
awk -v exclusions="$exclusions" -v excluded_out="$report/excluded.txt" -v modules="$modules" '
  function field(name) {
    return match(key, "\001" name "\002[^\001\047]*") ? substr(key, RSTART + length(name) + 2, RLENGTH - length(name) - 2) : ""
  }
  BEGIN {
    split(modules, module_list, " ")
    for (number in module_list) rtl_module[module_list[number]] = 1
    while ((getline entry < exclusions) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      if (split(entry, part, /[[:space:]]+/) < 3 || part[2] !~ /^[0-9]+(-[0-9]+)?(:[a-z_]+)?$/) {
        print "bad exclusion, file, lines and a reason are needed: " entry > "/dev/stderr"
        bad = 1
        continue
      }
      count++
      waiver_file[count] = part[1]
      waiver_first[count] = part[2] + 0
      waiver_last[count] = part[2] ~ /^[0-9]+-/ ? substr(part[2], index(part[2], "-") + 1) + 0 : part[2] + 0
      waiver_arm[count] = part[2] ~ /:/ ? substr(part[2], index(part[2], ":") + 1) : ""
      waiver_text[count] = entry
    }
  }
  /^#/ { print; next }
  {
    key = $0
    type = field("t")
    file = field("f")
    line = field("l") + 0
    arm = field("o")
    page = field("page")
    rtl = type == "line" || type == "branch"
    if (type == "" || file == "" || rtl && file !~ /^rtl\//) next
    if (index(page, "__") > 0) page = substr(page, 1, index(page, "__") - 1)
    if (rtl && file ~ /\.svh$/ && !(substr(page, index(page, "/") + 1) in rtl_module)) next
    sub(/\001page\002[^\001\047]*/, "\001page\002" page, key)
    name = rtl ? file : "cover"
    gsub(/^.*\/|\.sv$/, "", name)
    gsub(/\./, "_", name)
    sub(/\001h\002[^\001\047]*/, "\001h\002" name, key)
    point = substr(key, 1, length(key) - length($NF))
    for (waiver = 1; rtl && waiver <= count; waiver++) {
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
' "$report/merged.dat" > "$report/points.dat" || fail "exclusions in $exclusions do not apply"

verilator_coverage --write "$report/counted.dat" "$report/points.dat" > "$report/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge the points, see $report/merge.log"
verilator_coverage --annotate "$report/annotated" --annotate-min 1 --annotate-all \
  "$report/counted.dat" > "$report/annotate.log" 2>&1 ||
  fail "verilator_coverage could not annotate, see $report/annotate.log"
verilator_coverage --report summary,hier "$report/counted.dat" > "$report/summary.txt" 2>&1 ||
  fail "verilator_coverage could not report, see $report/summary.txt"

# hit and total of each type, for all points and for each file
declare -A hit total
while read -r name type count all; do
  hit[$name $type]=$count
  total[$name $type]=$all
done < <(awk '
  /^Coverage Summary:/ { name = "all"; next }
  /^Hierarchy Coverage Summary:/ { name = ""; next }
  /^Design Unit Coverage Summary:/ { exit }
  /^  [^ ]/ && name != "all" { name = $1; next }
  name != "" && match($0, /\( *[0-9]+\/ *[0-9]+\)/) {
    split(substr($0, RSTART + 1, RLENGTH - 2), value, "/")
    print name, $1, value[1] + 0, value[2] + 0
  }' "$report/summary.txt")
[ "${total[all line]:-0}" -gt 0 ] && [ "${total[all branch]:-0}" -gt 0 ] ||
  fail "no rtl line or branch points in $report/summary.txt"
grep -q '^Hierarchy Coverage Summary:' "$report/summary.txt" || fail "no hierarchy report in $report/summary.txt"

# percentages are cut, not rounded, so that 89.96 is never shown as 90.0
column() {
  awk -v hit="${hit[$1 $2]:-0}" -v total="${total[$1 $2]:-0}" 'BEGIN {
    printf "%7s %10s", total == 0 ? "-" : sprintf("%.1f%%", int(1000 * hit / total) / 10), "(" hit "/" total ")" }'
}

printf '%-26s %18s %18s  %s\n' file lines branches "first uncovered lines"
declare -A shown
while read -r source; do
  file=$(basename "$source")
  name=${file%.sv}
  name=${name//./_}
  shown[$name]=1
  if [ -z "${total[$name line]:-}${total[$name branch]:-}" ]; then
    printf '%-26s %18s %18s\n' "$file" "no points" ""
    continue
  fi
  uncovered=$(awk 'FNR > 1 && /^[%~]/ && ++count <= 8 { print FNR - 1 }' "$report/annotated/$file" | paste -sd ' ' -) ||
    fail "no annotated $file in $report/annotated"
  printf '%-26s %s %s  %s\n' "$file" "$(column "$name" line)" "$(column "$name" branch)" "$uncovered"
done < <(grep -h '^rtl/.*\.sv$' rtl/gzws.f rtl/gzws_lsu.f | sort -u; ls rtl/*.svh)
printf '%-26s %s %s\n' total "$(column all line)" "$(column all branch)"

# a line or branch point outside the files of the table would count in the total alone
for key in "${!total[@]}"; do
  name=${key% *}
  case ${key##* } in
    line | branch) [ "$name" = all ] || [ -n "${shown[$name]:-}" ] || fail "points of $name have no row" ;;
  esac
done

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

# cover points by checker module and label, with the first runs that hit each
awk -v prefix="$test_dir/" '
  FNR == 1 {
    run = substr(FILENAME, length(prefix) + 1)
    sub(/\.dat$/, "", run)
  }
  match($0, /\001page\002v_user\/[^\001\047]*/) {
    name = substr($0, RSTART + 13, RLENGTH - 13)
    if (index(name, "__") > 0) name = substr(name, 1, index(name, "__") - 1)
    name = name "." (match($0, /\001o\002[^\001\047]*/) ? substr($0, RSTART + 3, RLENGTH - 3) : "")
    count[name] += $NF
    if ($NF > 0 && !((name, run) in seen)) {
      seen[name, run] = 1
      if (++runs[name] <= 3) list[name] = list[name] (runs[name] > 1 ? " " : "") run
    }
  }
  END {
    for (name in count) print name, count[name], list[name] (runs[name] > 3 ? " and " runs[name] - 3 " more" : "")
  }' "${data[@]}" | sort > "$report/cover_points.txt"
echo "cover points, with the hit count and the first runs that hit each:"
awk '{ printf "  %-50s %9d  %s\n", $1, $2, substr($0, length($1 " " $2 " ") + 1) }' "$report/cover_points.txt"
if [ "${hit[all user]:-0}" -lt "${total[all user]:-0}" ]; then
  echo "cover points missed:"
  awk '$2 == 0 { print "  " $1 }' "$report/cover_points.txt"
fi
echo

# a figure below its target fails the report
status=0
figure() {
  awk -v name="$1" -v hit="${hit[all $2]:-0}" -v total="${total[all $2]:-0}" -v target="$3" 'BEGIN {
    met = total > 0 && (target == "all" ? hit == total : 100 * hit >= target * total)
    if (target == "all") printf "FIGURE %s=%d/%d target=all %s\n", name, hit, total, met ? "MET" : "MISSED"
    else printf "FIGURE %s=%.1f%% target=%d%% %s\n", name, int(1000 * hit / total) / 10, target, met ? "MET" : "MISSED"
    exit !met
  }' || status=1
}
figure coverage_lines line "$target"
figure coverage_branches branch "$target"
figure cover_points user all
exit $status
