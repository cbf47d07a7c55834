#!/usr/bin/env bash
set -euo pipefail

test_list=${TEST_LIST:-dv/tests/tests.list}
build_root=${BUILD_ROOT:-build/tests}
log_dir=$build_root/logs
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-900}
read -r -a extra_flags <<<"${VERILATOR_FLAGS:-}"

# Only the per-cycle code is compiled with -O2. Verilator's run-once code
# stays unoptimized, which saves minutes on the top-level testbench.
verilator_flags=(--binary --timing --assert --quiet
  --x-assign unique --x-initial unique
  -O3 -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" --build-jobs "$jobs"
  rtl/lint_waivers.vlt "${extra_flags[@]}")

# TEST LIST
# name top filelist [+plusarg...] [known]
names=() tops=() filelists=() plusargs=() known=() all_names=()
while read -r name top filelist rest; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -z $filelist ]]; then
    echo "error: $test_list: test $name needs a top and a file list" >&2
    exit 2
  fi
  flag=no args=""
  for field in $rest; do
    case $field in
    known) flag=yes ;;
    +*) args+=" $field" ;;
    *)
      echo "error: $test_list: test $name has an unknown field '$field'" >&2
      exit 2
      ;;
    esac
  done
  if [[ " ${all_names[*]:-} " == *" $name "* ]]; then
    echo "error: $test_list: test $name is listed twice" >&2
    exit 2
  fi
  all_names+=("$name")
  if (($# > 0)) && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  names+=("$name") tops+=("$top") filelists+=("$filelist")
  plusargs+=("$args") known+=("$flag")
done <"$test_list"

for wanted in "$@"; do
  [[ " ${names[*]:-} " == *" $wanted "* ]] || {
    echo "error: no test named $wanted in $test_list" >&2
    exit 2
  }
done

if ((${#names[@]} == 0)); then
  echo "0 passed, 0 failed"
  exit 1
fi

rm -rf "$log_dir"
mkdir -p "$log_dir"

# BUILD AND RUN
# One build per testbench top and file list, shared by its tests. Builds with
# the most tests start first, a few at a time because Verilator itself is
# single-threaded, and every test starts as soon as its own build is done.
build_one() {
  local top=$1 filelist=$2 build_dir=$3
  local build_cmd=(verilator "${verilator_flags[@]}" --top-module "$top"
    -f "$filelist" --Mdir "$build_dir" -o "V$top")
  echo "build: ${build_cmd[*]}"
  if ! "${build_cmd[@]}" >"$build_dir.log" 2>&1; then
    echo "build failed: $top, log $build_dir.log"
    tail -n 20 "$build_dir.log"
  fi
  touch "$build_dir.done"
}

# The Verilator seed follows +seed=N so that random initial state and
# $urandom are reproducible.
run_one() {
  local name=$1 binary=$2 args=$3 seed=1
  [[ $args =~ \+seed=([0-9]+) ]] && seed=${BASH_REMATCH[1]}
  local log=$log_dir/$name.log start=$SECONDS status=0
  if [[ ! -x $binary ]]; then
    echo "no binary $binary, see the build log ${binary%/*}.log" >"$log"
    echo "0s|missing binary" >"$log_dir/$name.result"
    return 0
  fi
  # shellcheck disable=SC2086
  timeout --kill-after=10 "$timeout_seconds" "$binary" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $args \
    </dev/null >"$log" 2>&1 || status=$?
  local verdict=pass
  if ((status == 124 || status == 137)); then
    verdict="time-out after ${timeout_seconds}s"
  elif ((status != 0)); then
    verdict="exit status $status"
  elif grep -qE 'TEST FAILED|%Error|%Fatal|ASSERTION' "$log"; then
    verdict="error reported in log"
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict="no TEST PASSED line"
  fi
  echo "$((SECONDS - start))s|$verdict" >"$log_dir/$name.result"
}

declare -A binary_of test_count
for index in "${!names[@]}"; do
  key="${tops[index]} ${filelists[index]}"
  test_count[$key]=$((${test_count[$key]:-0} + 1))
  [[ -n ${binary_of[$key]+set} ]] && continue
  build_dir=$build_root/$(printf '%s' "$key ${extra_flags[*]}" | md5sum | cut -c1-10)-${tops[index]}
  binary_of[$key]=$build_dir/V${tops[index]}
  rm -f "$build_dir.done" "${binary_of[$key]}"
done
mapfile -t pending_builds < <(
  for key in "${!test_count[@]}"; do
    echo "${test_count[$key]} $key"
  done | sort -k1,1nr -k2 | cut -d' ' -f2-
)

echo "run: ${#names[@]} tests on $jobs jobs, logs in $log_dir"
pending_tests=("${!names[@]}")
running_builds=0 running_tests=0
declare -A kind_of
while ((${#pending_builds[@]} + ${#pending_tests[@]} + running_builds + running_tests > 0)); do
  while ((${#pending_builds[@]} > 0 && running_builds < ${BUILDS:-3})); do
    key=${pending_builds[0]}
    pending_builds=("${pending_builds[@]:1}")
    build_one "${key%% *}" "${key#* }" "${binary_of[$key]%/*}" &
    kind_of[$!]=build
    running_builds=$((running_builds + 1))
  done

  waiting=()
  for index in "${pending_tests[@]}"; do
    binary=${binary_of["${tops[index]} ${filelists[index]}"]}
    if ((running_tests < jobs)) && [[ -e ${binary%/*}.done ]]; then
      run_one "${names[index]}" "$binary" "${plusargs[index]}" &
      kind_of[$!]=test
      running_tests=$((running_tests + 1))
    else
      waiting+=("$index")
    fi
  done
  pending_tests=("${waiting[@]}")

  if ((running_builds + running_tests > 0)); then
    finished=""
    wait -n -p finished || true
    if [[ -n $finished ]]; then
      if [[ ${kind_of[$finished]} == build ]]; then
        running_builds=$((running_builds - 1))
      else
        running_tests=$((running_tests - 1))
      fi
      unset "kind_of[$finished]"
    fi
  elif ((${#pending_tests[@]} > 0)); then
    echo "error: tests left without a build: ${pending_tests[*]}" >&2
    break
  fi
done

# REPORT
passed=0 failed=0 known_passed=0 known_failed=0
for index in "${!names[@]}"; do
  name=${names[index]}
  result=$(cat "$log_dir/$name.result" 2>/dev/null || echo "0s|no result")
  verdict=${result#*|}
  if [[ $verdict == pass ]]; then
    label=PASS
  else
    label=FAIL
  fi
  if [[ ${known[index]} == yes ]]; then
    label="KNOWN $label"
    [[ $verdict == pass ]] && known_passed=$((known_passed + 1)) || known_failed=$((known_failed + 1))
  else
    [[ $verdict == pass ]] && passed=$((passed + 1)) || failed=$((failed + 1))
  fi
  if [[ $verdict == pass ]]; then
    echo "$label $name (${result%%|*})"
  else
    echo "$label $name (${result%%|*}): $verdict, log $log_dir/$name.log"
  fi
done

if ((known_passed + known_failed > 0)); then
  echo "known issues: $known_passed passed, $known_failed failed"
fi
echo "$passed passed, $failed failed"
((failed == 0 && passed + known_passed + known_failed > 0))
