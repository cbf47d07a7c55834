#!/usr/bin/env bash
set -euo pipefail

out_dir=${FORMAL_ROOT:-build/formal}
mkdir -p "$out_dir"

# MUTANT COPY
# The mutant is applied from its row of the table, to the line nearest its
# line number, as the mutant runner does, and renamed so that both copies
# can be read together.
python3 - "$out_dir/ml_sched_buffer_m05.v" <<'PY'
import sys

for text in open("dv/mutants/mutants.tsv"):
    fields = text.rstrip("\n").split("\t")
    if fields[0] == "M05":
        break
else:
    sys.exit("m05_proof: no M05 row in dv/mutants/mutants.tsv")
_, _, _, path, number, _, old, new = fields
lines = open(path).readlines()
old_lines = old.split("\\n")
new_lines = new.split("\\n")
codes = [line.split("//")[0].strip() for line in lines]
span = len(old_lines)
places = [i for i in range(len(lines) - span + 1) if codes[i:i + span] == old_lines]
if len(places) != 1:
    sys.exit("m05_proof: the M05 text is not on exactly one place of " + path)
for offset in range(span):
    index = places[0] + offset
    lines[index] = lines[index].replace(old_lines[offset], new_lines[offset], 1)
text = "".join(lines)
if "module ml_sched_buffer (" not in text:
    sys.exit("m05_proof: module header of ml_sched_buffer not found")
with open(sys.argv[1], "w") as handle:
    handle.write(text.replace("module ml_sched_buffer (", "module ml_sched_buffer_m05 (", 1))
PY

# PROOF
# The job file gets its file list here, so the paths hold in any checkout.
job=$out_dir/ml_sched_buffer_m05.sby
{
  cat dv/formal/ml_sched_buffer_m05.sby
  echo
  echo "[files]"
  for file in rtl/include/ml_sizes.vh rtl/lib/ml_ram_sp.v rtl/sched/ml_sched_buffer.v \
    syn/ml_macro_stubs.v dv/formal/ml_sched_buffer_m05_miter.sv; do
    echo "$PWD/$file"
  done
  echo "$PWD/$out_dir/ml_sched_buffer_m05.v"
} >"$job"
sby -f "$job"
