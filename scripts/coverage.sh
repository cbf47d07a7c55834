#!/usr/bin/env bash
set -euo pipefail

build_root=${BUILD_ROOT:-build/coverage}
test_list=${TEST_LIST:-dv/tests/tests.list}
exclusions=dv/coverage/exclusions.tsv
run=${RUN:-yes}
target=90

mkdir -p "$build_root"
build_root=$(cd "$build_root" && pwd)
data_dir=$build_root/data
merge_dir=$build_root/merge

# TESTS
# Every test of the list that is not marked known, unless names are given
if (($# > 0)); then
  tests=("$@")
else
  mapfile -t tests < <(awk '!/^#/ && NF >= 3 && $NF != "known" { print $1 }' "$test_list")
fi
if ((${#tests[@]} == 0)); then
  echo "error: no tests to run" >&2
  exit 2
fi

# SCOPE
# Only rtl/ is measured, so the testbench, models and checkers carry no line
# points. Their cover properties are user points and stay in.
vlt=$build_root/scope.vlt
{
  echo '`verilator_config'
  echo 'coverage_off -file "dv/*"'
} >"$vlt"

# EXCLUSIONS
# Applied to the data rather than to the build, so that RUN=no reports a
# finished run again after this table changes.
excluded=$build_root/exclusions.txt
: >"$excluded"
while IFS=$'\t' read -r file lines reason; do
  [[ -z $file || $file == \#* ]] && continue
  if [[ $file != rtl/* || ! -f $file || ! $lines =~ ^[0-9]+(-[0-9]+)?$ || -z $reason ]]; then
    echo "error: $exclusions: bad row '$file $lines $reason'" >&2
    exit 2
  fi
  echo "$file ${lines%-*} ${lines#*-}" >>"$excluded"
done <"$exclusions"

# RUN
status=0
if [[ $run == yes ]]; then
  COVERAGE=yes BUILD_ROOT="$build_root" TEST_LIST="$test_list" \
    VERILATOR_FLAGS="${VERILATOR_FLAGS:-} $vlt" scripts/run_tests.sh "${tests[@]}" || status=1
fi

# MERGE
# Hierarchy names differ between testbenches and every parameter set is a
# module of its own, so each point is renamed to its plain module before the
# merge. Otherwise a line would count once per bench and parameter set.
rename=$'s/(\x01page\x02v_[a-z_]+\\/)([^\x01_]+(_[^\x01_]+)*)(__[^\x01]*)?'
rename+=$'(.*\x01h\x02)[^\x01\']*/\\1\\2\\5\\2/'

# A failed test or a missing data file fails the run, known or not.
rm -rf "$merge_dir"
mkdir -p "$merge_dir"
inputs=()
for name in "${tests[@]}"; do
  result=$(cat "$build_root/logs/$name.result" 2>/dev/null || echo "0s|no result")
  if [[ ${result#*|} != pass ]]; then
    echo "coverage: test $name did not pass (${result#*|})"
    status=1
  fi
  if [[ ! -s $data_dir/$name.dat ]]; then
    echo "coverage: no data file from $name"
    status=1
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
      { print }' "$excluded" - >"$merge_dir/$name.dat"
  inputs+=("$merge_dir/$name.dat")
done
if ((${#inputs[@]} == 0)); then
  echo "coverage: no data to merge"
  exit 1
fi
merged=$build_root/merged.dat
verilator_coverage --write "$merged" "${inputs[@]}"
verilator_coverage --report summary,hier "$merged" >"$build_root/report.txt"
rm -rf "$build_root/annotated"
verilator_coverage --annotate "$build_root/annotated" --annotate-points --annotate-min 1 \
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
  }' "$merged" | sort -t: -k1,1 -k2,2n -k3,3n >"$build_root/misses.txt"
echo "Misses"
cat "$build_root/misses.txt"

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
  }' "$build_root/report.txt") | sort >"$build_root/units.txt"

echo
echo "Tests merged: ${#inputs[@]} of ${#tests[@]}"
# A unit without any always block, such as the top-level wiring, has no points.
units=$(grep -l 'always' rtl/*/*.v | cut -d/ -f2 | sort -u | tr '\n' ' ')
awk -v target="$target" -v expected="$units" '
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
    short = 0
    for (kind in all_total)
      if (all_hit[kind] * 100 < target * all_total[kind]) {
        printf "coverage: %s total under %d%%\n", kind, target
        short = 1
      }
    split(expected, wanted, " ")
    for (i in wanted)
      if (!(wanted[i] in seen)) {
        printf "coverage: no data from rtl/%s\n", wanted[i]
        short = 1
      }
    exit short
  }' "$build_root/units.txt" || status=1

# COVER POINTS
# Every labelled cover property of dv/sva is a cover point of the test plan.
grep -oE '^\s*cover_[a-z0-9_]+\s*:' dv/sva/*.sv |
  sed -E 's/^([^:]+):\s*(cover_[a-z0-9_]+).*/\1 \2/' | sort -u >"$build_root/cover_points.txt"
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
  END { for (key in hits) print key, hits[key] }' "$merged" | sort >"$build_root/cover_hits.txt"
echo
echo "Cover points"
while read -r file label; do
  hits=$(awk -v key="$file $label" '$1 " " $2 == key { print $3 }' "$build_root/cover_hits.txt")
  printf '%-32s %-40s %s\n' "${file##*/}" "$label" "${hits:-not built}"
  if [[ -z $hits || $hits == 0 ]]; then
    echo "coverage: cover point $label of $file never hit"
    status=1
  fi
done <"$build_root/cover_points.txt"

echo
echo "$(wc -l <"$build_root/misses.txt") RTL points never reached, annotated in" \
  "$build_root/annotated"
if ((status != 0)); then
  echo "COVERAGE FAILED"
  exit 1
fi
echo "COVERAGE PASSED"
