#!/usr/bin/env bash
set -euo pipefail

# Merges the coverage data that scripts/run_tests.sh wrote with COVERAGE=yes
# and checks it against the targets.
# Usage: scripts/coverage.sh BUILD_ROOT TEST...
if (($# < 2)); then
  echo "usage: $0 BUILD_ROOT TEST..." >&2
  exit 2
fi
build_root=$(cd "$1" && pwd)
shift
tests=("$@")
exclusions=dv/coverage/exclusions.tsv
target=90

data_dir=$build_root/data
out_dir=$build_root/coverage
merge_dir=$out_dir/merge
rm -rf "$out_dir"
mkdir -p "$merge_dir"
report=$out_dir/summary.txt
: >"$report"
status=0

fail() {
  echo "coverage: $*" | tee -a "$report"
  status=1
}

# EXCLUSIONS
# A row names its first line by number and by a piece of its text, so a row
# that an RTL edit moved fails here instead of excluding the wrong lines.
excluded=$out_dir/exclusions.txt
: >"$excluded"
row=0
while IFS=$'\t' read -r file lines text reason; do
  row=$((row + 1))
  [[ -z $file || $file == \#* ]] && continue
  if [[ $file != rtl/* || ! -f $file || ! $lines =~ ^[0-9]+(-[0-9]+)?$ || -z $text ||
    -z $reason ]]; then
    echo "error: $exclusions:$row: a row needs a file of rtl/, lines, text and a reason" >&2
    exit 2
  fi
  first=${lines%-*}
  if [[ $(sed -n "${first}p" "$file") != *"$text"* ]]; then
    echo "error: $exclusions:$row: line $first of $file no longer holds '$text'" >&2
    exit 2
  fi
  echo "$file $first ${lines#*-}" >>"$excluded"
done <"$exclusions"

# MERGE
# Hierarchy names differ between testbenches and every parameter set is a
# module of its own, so each point is renamed to its plain module before the
# merge. Otherwise a line would count once per bench and parameter set.
rename=$'s/(\x01page\x02v_[a-z_]+\\/)([^\x01_]+(_[^\x01_]+)*)(__[^\x01]*)?'
rename+=$'(.*\x01h\x02)[^\x01\']*/\\1\\2\\5\\2/'

inputs=()
for name in "${tests[@]}"; do
  if [[ ! -s $data_dir/$name.dat ]]; then
    fail "no data file from $name"
    continue
  fi
  sed -E "$rename" "$data_dir/$name.dat" |
    awk -F"'" -v rules="$excluded" '
      FILENAME == rules {
        split($0, rule, " ")
        file[++n] = rule[1]
        low[n] = rule[2]
        high[n] = rule[3]
        next
      }
      /^C / {
        f = $2; sub(/.*\001f\002/, "", f); sub(/\001.*/, "", f)
        l = $2; sub(/.*\001l\002/, "", l); sub(/\001.*/, "", l)
        for (i = 1; i <= n; i++) if (f == file[i] && l + 0 >= low[i] && l + 0 <= high[i]) next
      }
      { print }' "$excluded" - >"$merge_dir/$name.dat" &
  inputs+=("$merge_dir/$name.dat")
  (($(jobs -r | wc -l) < ${JOBS:-$(nproc)})) || wait -n
done
wait
if ((${#inputs[@]} == 0)); then
  fail "no data to merge"
  exit 1
fi
merged=$out_dir/merged.dat
verilator_coverage --write "$merged" "${inputs[@]}"
rm -rf "$merge_dir"
verilator_coverage --report summary,hier "$merged" >"$out_dir/report.txt"
verilator_coverage --annotate "$out_dir/annotated" --annotate-points --annotate-min 1 \
  "$merged" >/dev/null

# MISSES
# Points of rtl/ never reached, as file:line:column type and arm
awk -F"'" '
  /^C / {
    n = split($2, fields, "\001")
    delete value
    for (i = 2; i <= n; i++) {
      split(fields[i], pair, "\002")
      value[pair[1]] = pair[2]
    }
    if (value["f"] ~ /^rtl\// && value["t"] ~ /^(line|branch)$/ && $3 + 0 == 0)
      printf "%s:%s:%s %s %s\n", value["f"], value["l"], value["n"], value["t"], value["o"]
  }' "$merged" | sort -t: -k1,1 -k2,2n -k3,3n >"$out_dir/misses.txt"

# LINE AND BRANCH PER UNIT
# The design unit summary names modules. One module per file maps each to
# its unit directory under rtl/.
declare -A unit_of
for file in rtl/*/*.v; do
  module=${file##*/}
  unit=${file#rtl/}
  unit_of[${module%.v}]=${unit%%/*}
done
while read -r module kind hit total; do
  module=${module%%__*}
  if [[ -n ${unit_of[$module]+set} ]]; then
    echo "${unit_of[$module]} $kind $hit $total"
  fi
done < <(awk '
  /^Design Unit Coverage Summary/ { inside = 1; next }
  inside && /^  [^ ]/ { module = $1 }
  inside && /^    (line|branch) / {
    split($0, counts, /[(\/)]/)
    printf "%s %s %d %d\n", module, $1, counts[2], counts[3]
  }' "$out_dir/report.txt") | sort >"$out_dir/units.txt"

# A unit without any always block, such as the top-level wiring, has no points.
units=$(grep -l 'always' rtl/*/*.v | cut -d/ -f2 | sort -u | tr '\n' ' ')
awk -v target="$target" -v expected="$units" -v totals="$out_dir/totals.txt" '
  function percent(h, t) { return t ? sprintf("%5.1f%%", 100 * h / t) : "    -" }
  !($1 in seen) { seen[$1] = 1; units[++n] = $1 }
  { hit[$1, $2] += $3; total[$1, $2] += $4; all_hit[$2] += $3; all_total[$2] += $4 }
  END {
    printf "%-8s %18s %18s\n", "Unit", "Lines", "Branches"
    for (i = 1; i <= n; i++) {
      u = units[i]
      printf "%-8s %6d/%-6d %s %6d/%-6d %s\n", u, hit[u, "line"], total[u, "line"],
        percent(hit[u, "line"], total[u, "line"]), hit[u, "branch"], total[u, "branch"],
        percent(hit[u, "branch"], total[u, "branch"])
    }
    printf "%-8s %6d/%-6d %s %6d/%-6d %s\n", "total", all_hit["line"], all_total["line"],
      percent(all_hit["line"], all_total["line"]), all_hit["branch"], all_total["branch"],
      percent(all_hit["branch"], all_total["branch"])
    printf "lines %d/%d (%.1f %%), branches %d/%d (%.1f %%)\n", all_hit["line"],
      all_total["line"], all_total["line"] ? 100 * all_hit["line"] / all_total["line"] : 0,
      all_hit["branch"], all_total["branch"],
      all_total["branch"] ? 100 * all_hit["branch"] / all_total["branch"] : 0 >totals
    short = 0
    for (kind in all_total)
      if (all_hit[kind] * 100 < target * all_total[kind]) {
        printf "coverage: %s total under %d%%\n", kind, target
        short = 1
      }
    if (!all_total["line"] || !all_total["branch"]) {
      print "coverage: no line or branch points in rtl/"
      short = 1
    }
    split(expected, wanted, " ")
    for (i in wanted)
      if (!(wanted[i] in seen)) {
        printf "coverage: no data from rtl/%s\n", wanted[i]
        short = 1
      }
    exit short
  }' "$out_dir/units.txt" | tee -a "$report" || status=1

# COVER POINTS
# Every labelled cover property of dv/sva is a cover point of the test plan.
grep -oE '^\s*cover_[a-z0-9_]+\s*:' dv/sva/*.sv |
  sed -E 's/^([^:]+):\s*(cover_[a-z0-9_]+).*/\1 \2/' | sort -u >"$out_dir/cover_points.txt"
awk -F"'" '
  /^C / {
    n = split($2, fields, "\001")
    delete value
    for (i = 2; i <= n; i++) {
      split(fields[i], pair, "\002")
      value[pair[1]] = pair[2]
    }
    if (value["t"] == "user") hits[value["f"] " " value["o"]] += $3
  }
  END { for (key in hits) print key, hits[key] }' "$merged" | sort >"$out_dir/cover_hits.txt"
points=0 points_hit=0
while read -r file label; do
  hits=$(awk -v key="$file $label" '$1 " " $2 == key { print $3 }' "$out_dir/cover_hits.txt")
  printf '%-32s %-40s %s\n' "${file##*/}" "$label" "${hits:-not built}" >>"$out_dir/cover_points_hit.txt"
  points=$((points + 1))
  if [[ -z $hits || $hits == 0 ]]; then
    fail "cover point $label of $file never hit"
  else
    points_hit=$((points_hit + 1))
  fi
done <"$out_dir/cover_points.txt"
((points > 0)) || fail "no cover points found in dv/sva"

verdict=passed
((status == 0)) || verdict=FAILED
echo "coverage $verdict: $(cat "$out_dir/totals.txt"), $points_hit of $points cover points hit," \
  "$(wc -l <"$out_dir/misses.txt") RTL points missed, ${#inputs[@]} tests merged, report in" \
  "$out_dir" | tee -a "$report"
exit "$status"
