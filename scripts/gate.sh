#!/usr/bin/env bash
# Gate-level checks of the netlist written by make synth, or of the netlist given.
set -euo pipefail

netlist=${1:-build/syn/results/asap7/ml_baseband/base/1_2_yosys.v}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=build/gate
mkdir -p "$out"
if [[ ! -f $netlist ]]; then
  echo "gate: no netlist at $netlist, run make synth first"
  exit 1
fi

# GATE NETLIST
# Yosys writes one module for each instance of a kept module, and those of the same
# text are merged.
rm -f "$out/netlist.v"
python3 dv/gate/ml_gate_netlist.py "$netlist" "$out/netlist.v"

# RESET FROM UNKNOWN STATE
# Icarus reads the platform's cell models as they are, UDP flip-flops included.
iverilog -g2012 -o "$out/reset_tb" -I rtl/include -s ml_gate_reset_tb \
  dv/gate/ml_gate_reset_tb.v "$out/netlist.v" "$cells"/*RVT*.v "$cells/empty.v" \
  $(cat dv/sim/ml_macros.f)
status=0
for reset in core sample; do
  vvp -n "$out/reset_tb" +reset=$reset >"$out/reset_$reset.log" 2>&1 || true
  if grep -q "^TEST PASSED" "$out/reset_$reset.log" &&
    ! grep -q "^ERROR" "$out/reset_$reset.log"; then
    echo "gate: reset_$reset passed"
  else
    grep -E "^(ERROR|TEST)" "$out/reset_$reset.log" | head -n 20 || true
    echo "gate: reset_$reset failed, see $out/reset_$reset.log"
    status=1
  fi
done

# TRACKING TEST ON THE NETLIST
# Verilator inlines every cell instance into its unit before it optimizes, and that
# step grows faster than the cell count: with the cell models as modules the FFT alone
# (39,000 cells) spends 13 s of 73 s there, and the whole block had not finished after
# 35 minutes. Yosys therefore replaces each cell by the function that the platform's
# Liberty gives it (the fast corner, which has the same functions as the others) and
# keeps the units as modules. The SRAM macros stay instances of our models.
libraries=$FLOW_HOME/platforms/asap7/lib/NLDM
functions=()
for library in "$libraries"/asap7sc7p5t_{SIMPLE,AO,OA}_RVT_FF_nldm_211120.lib.gz \
  "$libraries"/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz; do
  zcat "$library" >"$out/$(basename "$library" .gz)"
  functions+=("$out/$(basename "$library" .gz)")
done
functions+=("$libraries/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib")
# The clock gates and latches of the library have no function that Yosys reads, and
# the netlist uses none of them.
yosys -q -l "$out/netlist_logic.log" -p "
  read_liberty -lib $(echo "$libraries"/fake*.lib);
  read_liberty -ignore_miss_func ${functions[*]};
  read_verilog $out/netlist.v;
  hierarchy -check -top ml_baseband;
  flatten;
  opt_clean;
  write_verilog -noattr $out/netlist_logic.v"
if grep -q "_ASAP7_75t_" "$out/netlist_logic.v"; then
  echo "gate: cells left in $out/netlist_logic.v"
  exit 1
fi
if ! TEST_LIST=dv/gate/gate_tests.list BUILD_ROOT=$out/tests TEST_TIMEOUT=${TEST_TIMEOUT:-7200} \
  JOBS=${JOBS:-2} scripts/run_tests.sh; then
  status=1
fi
exit $status
