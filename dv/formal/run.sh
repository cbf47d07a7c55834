#!/usr/bin/env bash
set -uo pipefail

out_dir=${FORMAL_ROOT:-build/formal}
mkdir -p "$out_dir/broken"
unexpected=()

# JOB FILES
# The job file gets its file list here, so the paths hold in any checkout.
# A file of the same name in $out_dir/broken replaces the product file, and a
# listed include file replaces the one of rtl/include.
write_job() {
  local name=$1 job=$2 file
  shift 2
  {
    cat "dv/formal/$name.sby"
    echo
    echo "[files]"
    for file in rtl/include/*.vh; do
      [[ " $* " == *"/$(basename "$file") "* ]] || echo "$PWD/$file"
    done
    for file in "$@"; do
      echo "$PWD/$file"
    done
  } >"$job"
}

# run JOB TASK EXPECTED, where EXPECTED is PASS, or FAIL for a broken copy and a
# known failure.
run() {
  local job=$1 task=$2 expected=$3 label log status
  label=$(basename "$job" .sby)${task:+_$task}
  [[ $job == */broken/* ]] && label=broken_$label
  log=$out_dir/$label.log
  sby -f "$job" $task >"$log" 2>&1
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -n 1)
  if [[ ${status:-ERROR} == "$expected" ]]; then
    echo "${expected} $label (as expected)"
  else
    echo "${status:-ERROR} $label, expected $expected (see $log)"
    unexpected+=("$label")
  fi
}

# run_together runs two jobs at once, each given as JOB TASK EXPECTED. Two
# tasks of one job file would share its status database, which sby -f deletes
# as each task starts, so the second task runs from a copy of the job file.
run_together() {
  local file second=$4
  if [[ $4 == "$1" ]]; then
    second=$(dirname "$4")/second/$(basename "$4")
    mkdir -p "$(dirname "$second")"
    cp "$4" "$second"
  fi
  run "$1" "$2" "$3" >"$out_dir/first.txt" &
  run "$second" "$5" "$6" >"$out_dir/second.txt" &
  wait
  for file in "$out_dir/first.txt" "$out_dir/second.txt"; do
    cat "$file"
    grep -q "(as expected)$" "$file" || unexpected+=("$(cut -d' ' -f2 "$file")")
  done
}

# BROKEN COPIES
# break_copy FILE OLD NEW copies an RTL file to $out_dir/broken with one change.
break_copy() {
  python3 - "$1" "$out_dir/broken/$(basename "$1")" "$2" "$3" <<'PY'
import sys
source, target, old, new = sys.argv[1:]
text = open(source).read()
if text.count(old) != 1:
    sys.exit("formal: the broken text is not on exactly one place of " + source)
open(target, "w").write(text.replace(old, new))
PY
}

sched_files=(rtl/lib/ml_ram_1r1w.v rtl/sched/ml_sched_queue.v rtl/sched/ml_sched_cmd.v
  rtl/sched/ml_sched_slew.v syn/ml_macro_stubs.v dv/formal/ml_sched_props.sv)
host_files=(rtl/host/ml_host_ring.v rtl/host/ml_host_axim.v dv/formal/ml_host_props.sv)

# SCHEDULER COMMANDS AND CL ENTRY
write_job ml_sched_props "$out_dir/ml_sched_props.sby" "${sched_files[@]}"
run "$out_dir/ml_sched_props.sby" order PASS
run "$out_dir/ml_sched_props.sby" cl PASS

# Without the loop-first rule a host and a loop command enter in one cycle.
break_copy rtl/sched/ml_sched_queue.v \
  "sched_queue_host_count < CMD_QUEUE_HOST[HOST_COUNT_BITS-1:0] &&
      !sched_queue_loop_push;" \
  "sched_queue_host_count < CMD_QUEUE_HOST[HOST_COUNT_BITS-1:0];"
write_job ml_sched_props "$out_dir/broken/ml_sched_props.sby" \
  "${sched_files[@]/rtl\/sched\/ml_sched_queue.v/$out_dir/broken/ml_sched_queue.v}"
run "$out_dir/broken/ml_sched_props.sby" order FAIL

# Without the generation check the entry reaches a slot of a newer channel.
break_copy rtl/sched/ml_sched_slew.v \
  "wire sched_cl_slot = eng_channel == sched_cl_channel && eng_generation == sched_cl_generation;" \
  "wire sched_cl_slot = eng_channel == sched_cl_channel;"
write_job ml_sched_props "$out_dir/broken/ml_sched_props.sby" \
  "${sched_files[@]/rtl\/sched\/ml_sched_slew.v/$out_dir/broken/ml_sched_slew.v}"
sed -i 's/^cl: depth 4$/cl: depth 12/' "$out_dir/broken/ml_sched_props.sby"
run "$out_dir/broken/ml_sched_props.sby" cl FAIL

# SAMPLE STREAM
# The stream proof reads the scheduler at two channels and eight-sample
# blocks, through a copy of ml_sizes.vh with those sizes.
mkdir -p "$out_dir/reduced"
sed -e 's/ML_CHANNELS = 24;/ML_CHANNELS = 2;/' \
  -e 's/ML_BLOCK_SAMPLES = 512;/ML_BLOCK_SAMPLES = 8;/' \
  -e 's/ML_BLOCK_SAMPLE_BITS = 9;/ML_BLOCK_SAMPLE_BITS = 3;/' \
  -e 's/ML_BUFFER_WORDS = 256;/ML_BUFFER_WORDS = 4;/' \
  -e 's/ML_BUFFER_ADDR_BITS = 8;/ML_BUFFER_ADDR_BITS = 2;/' \
  rtl/include/ml_sizes.vh >"$out_dir/reduced/ml_sizes.vh"
if (($(diff rtl/include/ml_sizes.vh "$out_dir/reduced/ml_sizes.vh" | grep -c '^>') != 5)); then
  echo "formal: the reduced sizes no longer apply to rtl/include/ml_sizes.vh"
  unexpected+=(reduced_sizes)
fi
stream_files=("$out_dir/reduced/ml_sizes.vh" dv/formal/ml_ram_sp_flat.v rtl/sched/ml_sched_buffer.v
  rtl/sched/ml_sched_seq.v rtl/sched/ml_sched_chan.v dv/formal/ml_sched_stream_props.sv)
write_job ml_sched_stream "$out_dir/ml_sched_stream.sby" "${stream_files[@]}"
run_together "$out_dir/ml_sched_stream.sby" stream PASS "$out_dir/ml_sched_stream.sby" reach PASS

# A ready block number one too high sends the pass over the wrong block, and
# an inverted start compare activates a channel before its start block. Both
# fail at the first pass, near step 18.
break_copy rtl/sched/ml_sched_buffer.v \
  "sched_buf_ready_block <= sched_buf_block;" \
  "sched_buf_ready_block <= sched_buf_block + 1'b1;"
write_job ml_sched_stream "$out_dir/broken/ml_sched_stream_block.sby" \
  "${stream_files[@]/rtl\/sched\/ml_sched_buffer.v/$out_dir/broken/ml_sched_buffer.v}"
break_copy rtl/sched/ml_sched_chan.v \
  "state == RUN_READY && !start_distance[ML_BLOCK_TAG_BITS-1]" \
  "state == RUN_READY && start_distance[ML_BLOCK_TAG_BITS-1]"
write_job ml_sched_stream "$out_dir/broken/ml_sched_stream_start.sby" \
  "${stream_files[@]/rtl\/sched\/ml_sched_chan.v/$out_dir/broken/ml_sched_chan.v}"
run_together "$out_dir/broken/ml_sched_stream_block.sby" bounded FAIL \
  "$out_dir/broken/ml_sched_stream_start.sby" bounded FAIL

# RINGS
write_job ml_host_props "$out_dir/ml_host_props.sby" "${host_files[@]}"
run "$out_dir/ml_host_props.sby" ring PASS
run "$out_dir/ml_host_props.sby" axim PASS

# Indices that wrap one record late write outside the ring.
break_copy rtl/host/ml_host_ring.v \
  "ring_size_last <= ring_size - 1'b1;" \
  "ring_size_last <= ring_size;"
write_job ml_host_props "$out_dir/broken/ml_host_props.sby" \
  "${host_files[@]/rtl\/host\/ml_host_ring.v/$out_dir/broken/ml_host_ring.v}"
run "$out_dir/broken/ml_host_props.sby" ring FAIL

# Without the lock a disabled ring takes a new R_SIZE under a live record.
break_copy rtl/host/ml_host_ring.v \
  "(ring_inflight != {COUNT_BITS{1'b0}} && ring_register == RING_SIZE);" \
  "(1'b0 && ring_register == RING_SIZE);"
write_job ml_host_props "$out_dir/broken/ml_host_props.sby" \
  "${host_files[@]/rtl\/host\/ml_host_ring.v/$out_dir/broken/ml_host_ring.v}"
run "$out_dir/broken/ml_host_props.sby" ring FAIL

# A response in the cycle of a restart that counts as live is neither
# committed nor dropped.
break_copy rtl/host/ml_host_ring.v \
  "(ring_discard != {COUNT_BITS{1'b0}} || ring_enable_rise);" \
  "ring_discard != {COUNT_BITS{1'b0}};"
write_job ml_host_props "$out_dir/broken/ml_host_props.sby" \
  "${host_files[@]/rtl\/host\/ml_host_ring.v/$out_dir/broken/ml_host_ring.v}"
run "$out_dir/broken/ml_host_props.sby" ring FAIL

# An address pointer that steps by two skips the burst of every other record.
break_copy rtl/host/ml_host_axim.v \
  "issue_address_pointer <= issue_address_pointer + 1'b1;" \
  "issue_address_pointer <= issue_address_pointer + 2'd2;"
write_job ml_host_props "$out_dir/broken/ml_host_props.sby" \
  "${host_files[@]/rtl\/host\/ml_host_axim.v/$out_dir/broken/ml_host_axim.v}"
# The first burst leaves six cycles after reset, so the base case must reach
# beyond the depth that the induction needs.
sed -i 's/^axim: depth 3$/axim: depth 12/' "$out_dir/broken/ml_host_props.sby"
run "$out_dir/broken/ml_host_props.sby" axim FAIL

# INPUT FIFO
# The ratio task assumes a core edge in every sample period, and the cover
# run is made under the same assumption.
fifo_files=(rtl/lib/ml_sync.v rtl/lib/ml_reset_sync.v rtl/fe/ml_fe_fifo.v rtl/fe/ml_fe_input.v
  dv/formal/ml_fe_fifo_props.sv)
write_job ml_fe_fifo_props "$out_dir/ml_fe_fifo_props.sby" "${fifo_files[@]}"
run_together "$out_dir/ml_fe_fifo_props.sby" prove PASS "$out_dir/ml_fe_fifo_props.sby" ratio PASS
run "$out_dir/ml_fe_fifo_props.sby" reach PASS

# An entry write that follows the write pointer, which the reset clears at
# the fall, writes entry 0 at every sample edge of the reset. The ratio task
# fails at step 10, so its base case must reach beyond the induction depth.
break_copy rtl/fe/ml_fe_fifo.v \
  "if (fe_write_rst_n && fe_write_addr == entry) begin" \
  "if (fe_write_ptr[FE_FIFO_ADDR_BITS-1:0] == entry) begin"
write_job ml_fe_fifo_props "$out_dir/broken/ml_fe_fifo_props.sby" \
  "${fifo_files[@]/rtl\/fe\/ml_fe_fifo.v/$out_dir/broken/ml_fe_fifo.v}"
sed -i 's/^ratio: depth 4$/ratio: depth 12/' "$out_dir/broken/ml_fe_fifo_props.sby"
run_together "$out_dir/broken/ml_fe_fifo_props.sby" prove FAIL \
  "$out_dir/broken/ml_fe_fifo_props.sby" ratio FAIL

# M05 EQUIVALENCE
if FORMAL_ROOT=$out_dir dv/formal/m05_proof.sh >"$out_dir/m05.log" 2>&1; then
  echo "PASS m05 (as expected)"
else
  echo "FAIL m05, expected PASS (see $out_dir/m05.log)"
  unexpected+=(m05)
fi

if ((${#unexpected[@]})); then
  echo "formal: unexpected result in ${unexpected[*]}"
  exit 1
fi
echo "formal: every proof as expected"
