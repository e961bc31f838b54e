#!/usr/bin/env bash
# usage: scripts/coverage_report.sh COV_DIR "TESTS" "KNOWN_ISSUES" GOAL "KNOWN_MISS" EXCLUSIONS BENCH_LIST COVER_LIST
set -euo pipefail

dir=$1
tests=$2
known=" $3 "
goal=$4
known_miss=$5
exclusions=$6
bench_list=$7
cover_list=$8
failed=0

# an entry may hold one % that stands for any text, as in a make pattern
listed() {
  awk -v name="$1" '!/^[[:space:]]*#/ && NF > 1 {
    pattern = $1
    gsub(/[.]/, "[.]", pattern)
    sub(/%/, ".*", pattern)
    if (name ~ "^" pattern "$") found = 1
  } END { exit !found }' "$bench_list"
}

# runs
for name in $tests; do
  run=$dir/run/$name
  bench=$(cat "$run/bench" 2>/dev/null || echo missing)
  code=$(cat "$run/exit_code" 2>/dev/null || echo missing)
  reason=""
  if [ "$code" = missing ]; then
    reason="not run"
  elif [ "$(cat "$dir/$bench/build_code" 2>/dev/null)" = 124 ]; then
    reason="no build, cut off after the build time limit"
  elif [ "$code" = build ]; then
    reason="no build, $(grep -m 1 -E '%Error' "$dir/$bench/build.log" || tail -1 "$dir/$bench/build.log")"
  elif [ "$code" != 0 ]; then
    reason="exit $code, $(grep -m 1 -E '%Error|FAIL|%Fatal' "$run/sim.log" || tail -1 "$run/sim.log")"
  elif ! grep -qE "TEST $name +PASS" "$run/sim.log"; then
    reason="no pass line"
  fi

  if [ -z "$reason" ]; then
    listed "$name" && echo "RUN $name (listed as not covered, remove it from the list)"
  elif listed "$name" || listed "$bench" || [[ $known == *" $name "* ]]; then
    echo "KNOWN $name ($reason)"
  else
    echo "FAIL $name ($reason)"
    failed=1
  fi
done

# build and run times, wall and processor seconds
times() { read -r wall user system < "$1" && awk -v w="$wall" -v c="$user + $system" \
  'BEGIN { split(c, t, " + "); printf "%.0f s wall, %.0f s processor", w, t[1] + t[2] }'; }
for timing in "$dir"/*/build_time; do
  [ -f "$timing" ] || continue
  bench=$(basename "$(dirname "$timing")")
  echo "BUILD $bench $(times "$timing"), exit $(cat "$dir/$bench/build_code")"
done
for name in $tests; do
  if [ -f "$dir/run/$name/run_time" ]; then echo "TIME $name $(times "$dir/run/$name/run_time")"; fi
done
{ cat "$dir"/*/build_time "$dir"/run/*/run_time 2>/dev/null || true; } | awk '{ wall += $1; cpu += $2 + $3 }
  END { printf "builds and runs: %.0f processor seconds (%.0f s wall summed over jobs)\n", cpu, wall }'

# merge
data=$(ls "$dir"/run/*/coverage.dat 2>/dev/null || true)
[ -n "$data" ] || { echo "no coverage data"; exit 1; }
verilator_coverage --write "$dir/merged.dat" $data
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" > /dev/null

# figures per unit
: > "$dir/cover_points.txt"
: > "$dir/uncovered.txt"
awk -v goal="$goal" -v uncovered="$dir/uncovered.txt" -v cover_list="$cover_list" -v cover_report="$dir/cover_points.txt" '
  function add_lines(list, hit,   ranges, bounds, r, x) {
    split(list, ranges, ",")
    for (r in ranges) {
      if (ranges[r] == "") continue
      if (split(ranges[r], bounds, "-") == 1) bounds[2] = bounds[1]
      for (x = bounds[1]; x <= bounds[2]; x++)
        if (!excluded(file, x)) {
          seen[file, x] = 1
          if (hit) covered[file, x] = 1
        }
    }
  }
  function excluded(f, x,   i) {
    for (i = 1; i <= rules; i++)
      if (rule_file[i] == f && x >= rule_first[i] && x <= rule_last[i]) return rule_used[i] = 1
    return 0
  }
  function pct(a, b) { return b ? sprintf("%5.1f%%", 100 * a / b) : "   n/a" }

  FILENAME == ARGV[1] {
    if ($0 ~ /^[[:space:]]*(#|$)/) next
    if (NF < 3) { print "exclusion without a reason: " $0; bad = 1; next }
    split($2, bounds, "-")
    rules++
    rule_file[rules] = $1
    rule_first[rules] = bounds[1]
    rule_last[rules] = (2 in bounds) ? bounds[2] : bounds[1]
    delete bounds
    next
  }

  /^C / {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    delete point
    n = split(key, fields, "\001")
    for (i = 2; i <= n; i++) {
      s = index(fields[i], "\002")
      point[substr(fields[i], 1, s - 1)] = substr(fields[i], s + 1)
    }
    file = point["f"]
    id = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"] point["bin"]
    if (point["t"] == "user" || point["t"] == "covergroup") {
      if (excluded(file, point["l"])) next
      cover[id] += count
      cover_name[id] = (point["t"] == "user") ? point["o"] : point["h"]
      cover_file[id] = file ":" point["l"]
      next
    }
    if (file !~ /^rtl\// || (point["t"] != "line" && point["t"] != "branch")) next
    add_lines(point["l"] "," point["S"], count > 0)
    if (point["t"] == "branch" && !excluded(file, point["l"])) {
      branch[id] += count
      branch_file[id] = file
    }
  }

  END {
    if (bad) exit 2
    for (k in seen) {
      split(k, part, SUBSEP)
      split(part[1], path, "/")
      lines[path[2]]++
      if (k in covered) hit_lines[path[2]]++
      else {
        gap[part[1]] = gap[part[1]] " " part[2]
        gap_count[part[1]]++
      }
    }
    for (k in branch) {
      split(branch_file[k], path, "/")
      branches[path[2]]++
      if (branch[k] > 0) hit_branches[path[2]]++
      else {
        split(k, part, SUBSEP)
        gap_branch[part[1]] = gap_branch[part[1]] " " part[2]
      }
    }

    printf "%-10s %16s %18s\n", "unit", "lines", "branches"
    for (u in lines) units[u] = 1
    for (u in branches) units[u] = 1
    for (u in units) {
      printf "%-10s %7d/%-5d %s %7d/%-5d %s\n", u, hit_lines[u], lines[u], pct(hit_lines[u], lines[u]),
        hit_branches[u], branches[u], pct(hit_branches[u], branches[u]) | "sort"
      all_lines += lines[u]; all_hit_lines += hit_lines[u]
      all_branches += branches[u]; all_hit_branches += hit_branches[u]
    }
    close("sort")
    printf "%-10s %7d/%-5d %s %7d/%-5d %s\n", "total", all_hit_lines, all_lines, pct(all_hit_lines, all_lines),
      all_hit_branches, all_branches, pct(all_hit_branches, all_branches)

    for (f in gap) print f, "lines", gap[f] > uncovered
    for (f in gap_branch) print f, "branches", gap_branch[f] > uncovered
    for (i = 1; i <= rules; i++)
      if (!rule_used[i]) print "exclusion matches no point: " rule_file[i] " " rule_first[i] "-" rule_last[i]

    while ((getline entry < cover_list) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      name = entry
      sub(/[[:space:]].*/, "", name)
      reason = entry
      sub(/^[^[:space:]]+[[:space:]]*/, "", reason)
      if (reason == "") { print "cover point listed without a reason: " name; bad = 1; continue }
      cover_reason[name] = reason
    }
    if (bad) exit 2
    for (k in cover) {
      points++
      name = cover_name[k]
      seen_name[name] = 1
      if (cover[k] > 0) {
        hit_points++
        line = sprintf("HIT    %-44s %8d  %s", name, cover[k], cover_file[k])
        if (name in cover_reason) line = line "  (listed as missed, remove it from the list)"
      } else if (name in cover_reason) {
        listed_points++
        line = sprintf("LISTED %-44s %8s  %s  (%s)", name, "-", cover_file[k], cover_reason[name])
      } else {
        missed_points++
        line = sprintf("MISSED %-44s %8s  %s", name, "-", cover_file[k])
      }
      print line | "sort -k2 > " cover_report
    }
    close("sort -k2 > " cover_report)
    for (name in cover_reason)
      if (!(name in seen_name)) print "listed cover point matches no point: " name
    printf "cover points: %d of %d hit, %d missed and listed, %d missed\n", hit_points, points, listed_points, missed_points

    short = (all_lines && 100 * all_hit_lines < goal * all_lines) ||
            (all_branches && 100 * all_hit_branches < goal * all_branches)
    exit short + 4 * (missed_points > 0)
  }
' "$exclusions" "$dir/merged.dat" && short=0 || short=$?

[ "$short" != 2 ] || exit 1
cover_missed=$(( short / 4 ))
short=$(( short % 4 ))
cat "$dir/cover_points.txt"

# uncovered lines as ranges, files with the most first
awk '{
  n = split($0, item, " ")
  for (i = 3; i <= n; i++) sorted[i - 2] = item[i] + 0
  count = n - 2
  for (i = 2; i <= count; i++)
    for (k = i; k > 1 && sorted[k - 1] > sorted[k]; k--) { t = sorted[k]; sorted[k] = sorted[k - 1]; sorted[k - 1] = t }
  text = ""
  for (i = 1; i <= count; i = k + 1) {
    for (k = i; k < count && sorted[k + 1] <= sorted[k] + 1; k++);
    text = text " " sorted[i] (sorted[k] > sorted[i] ? "-" sorted[k] : "")
  }
  printf "%d %s %s%s\n", count, item[1], item[2], text
}' "$dir/uncovered.txt" | sort -k1,1nr | cut -d " " -f 2- > "$dir/uncovered.sorted"
mv "$dir/uncovered.sorted" "$dir/uncovered.txt"
echo "uncovered lines and branches per file: $dir/uncovered.txt, annotated sources: $dir/annotated"
if [ "$short" = 1 ]; then
  if [ -n "$known_miss" ]; then
    echo "coverage under ${goal}% or a cover point missed, listed miss: $known_miss"
  else
    echo "coverage under ${goal}% or a cover point missed"
    failed=1
  fi
fi

if [ "$cover_missed" = 1 ]; then
  echo "a cover point was missed and is not listed in $cover_list"
  failed=1
fi

[ "$failed" = 0 ] && echo "coverage passed" || { echo "coverage failed"; exit 1; }
