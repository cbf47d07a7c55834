#!/usr/bin/env bash
set -euo pipefail

build_root=${BUILD_ROOT:-build/acq_trials}
log_dir=$build_root/logs
trials=200

if [[ ${1:-} != --summary ]]; then
  mkdir -p "$(dirname "$build_root")"
  TEST_LIST=dv/tests/acq_trials.list BUILD_ROOT=$build_root TEST_TIMEOUT=${TEST_TIMEOUT:-1800} \
    scripts/run_tests.sh >"$build_root.out" 2>&1 || true
  tail -n 2 "$build_root.out"
fi

# SUMMARY

# A trial without its TRIAL line crashed or timed out and counts as a miss.
shopt -s nullglob
logs=("$log_dir"/acq_trial_*.log)
if ((${#logs[@]} == 0)); then
  echo "no trial logs in $log_dir"
  exit 1
fi
awk -v trials=$trials '
  FNR == 1 { name = FILENAME; sub(/.*\//, "", name); sub(/\.log$/, "", name); seen[name] = 0 }
  /^TRIAL / { seen[name] = 1; if ($3 == "hit=1") hits++; else misses[name] = $0 }
  /^TEST PASSED/ { exact++ }
  END {
    for (name in seen) if (!seen[name]) misses[name] = name " has no TRIAL line"
    for (name in misses) print "miss: " misses[name]
    runs = length(seen)
    printf "%d of %d trials found (%.1f%%), %d of %d records bit exact\n", hits, trials, 100 * hits / trials, exact, runs
    exit (runs == trials && hits * 100 >= 95 * trials) ? 0 : 1
  }' "${logs[@]}"
