#!/usr/bin/env bash
set -euo pipefail

filelist=$1
shift
out_dir=build/elab
mkdir -p "$out_dir"

for top in "$@"; do
  # The hierarchy is kept for the per-unit flop count. Latches are looked for
  # after proc, loops and drivers after flatten so that paths through module
  # ports are seen.
  script="read_slang -f $filelist syn/ml_macro_stubs.v --top $top --keep-hierarchy
hierarchy -check -top $top
proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
tee -q -o $out_dir/$top.units stat -width
flatten
check -assert
tee -q -o $out_dir/$top.stat stat -width"

  echo "elab: yosys -q -l $out_dir/$top.log -p '${script//$'\n'/; }'"
  if ! yosys -q -l "$out_dir/$top.log" -p "$script" >/dev/null 2>&1; then
    grep -E '^(ERROR|Warning)|error:' "$out_dir/$top.log" |
      sed -E 's/ \[[0-9]+\]:$/:/' | sort | uniq -c | head -n 30
    echo "elab failed: $top, see $out_dir/$top.log"
    exit 1
  fi

  # FLOPS PER UNIT
  # Every module instance is named after its path, so its flops are charged
  # to the unit instance on that path.
  awk '
    /^=== design hierarchy ===/ {
      unit = ""
      next
    }
    /^=== / {
      path = $2
      sub(/^[^$]*\$/, "", path)
      unit = "top"
      if (match(path, /u_band\.u_[a-z]+/)) unit = substr(path, RSTART + 9, RLENGTH - 9)
      else if (match(path, /^[a-z_]+\.u_[a-z_]+/)) {
        unit = substr(path, RSTART, RLENGTH)
        sub(/^[a-z_]+\.u_/, "", unit)
        if (unit == "core_reset") unit = "top"
      }
      next
    }
    /^ +[0-9]+ +\$[a-z_]*dff[a-z]*_[0-9]+$/ && unit != "" {
      width = $2
      sub(/.*_/, "", width)
      flops[unit] += $1 * width
    }
    END {
      for (name in flops) printf "  %-10s %6d flop bits\n", name, flops[name] | "sort -k2 -nr"
    }' "$out_dir/$top.units"

  awk -v top="$top" '
    /^ +[0-9]+ +\$[a-z_]*dff[a-z]*_[0-9]+$/ {
      width = $2
      sub(/.*_/, "", width)
      flops += $1 * width
    }
    /memory bits/ { array_bits += $1 }
    /^ +[0-9]+ +fake(ram|regfile)/ { macros += $1 }
    END {
      printf "elab passed: %s, no latch, logic loop, undriven or multiply driven net, ", top
      printf "%d flop bits, %d bits in flop arrays, %d SRAM macros\n", flops, array_bits, macros
    }' "$out_dir/$top.stat"
done
