#!/usr/bin/env bash
set -euo pipefail

filelist=$1
shift
out_dir=build/elab
mkdir -p "$out_dir"

for top in "$@"; do
  # Latches are looked for after proc, loops and drivers after flatten so
  # that paths through module ports are seen.
  script="read_slang -f $filelist syn/ml_macro_stubs.v --top $top
hierarchy -check -top $top
proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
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
