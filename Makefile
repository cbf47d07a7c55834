SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
MAKEFLAGS += --no-print-directory

TOP := ml_baseband
FILELIST := rtl/ml_baseband.f

# Space-separated test names, empty for every test in dv/tests/tests.list
TESTS ?=

.PHONY: ci lint test elab mutants full-sky-long loop-long multipath-long acq-trials \
  loop-top-long uc5-long acq-top-long uc4-long sym-top-long acq-aided-trials m05-proof \
  formal coverage extended top-extended synth place pnr gate gate-rtl clean \
  l1c-loop-long l1c-long

# Lint, elab, formal, the mutants and the tests share one job pool, so two
# cores never idle while the top-level testbench builds. The tests are built
# with coverage once, and their run gives the coverage figures. The test
# summary still comes last.
ci:
	python3 scripts/mutants.py prepare
	CHECKS="lint elab formal" MUTANT_LIST=build/mutants/mutants.list COVERAGE=yes \
	  scripts/run_tests.sh

lint:
	scripts/lint.sh $(FILELIST) $(TOP)

test:
	scripts/run_tests.sh $(TESTS)

elab:
	scripts/elab.sh $(FILELIST) $(TOP)

# Deliberate one-line RTL faults from dv/mutants/mutants.tsv, each applied to a
# copy of the repository and run against its catching tests
mutants:
	python3 scripts/mutants.py run

# Further seeds and longer runs of CI tests, which add CPU time to CI but no
# feature, outside CI
extended:
	TEST_LIST=dv/tests/extended.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# Top-level tests whose feature a CI test already checks, outside CI
top-extended:
	TEST_LIST=dv/tests/top_extended.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# The full-sky acceptance run over 40 ms of signal, outside CI
full-sky-long:
	TEST_LIST=dv/tests/long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# Use case 2: CL held through the documents' dynamics for 60 s at 28, 35 and
# 45 dB-Hz, outside CI
loop-long:
	TEST_LIST=dv/tests/loop_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# Use case 3: the full multipath sweep, gated against wide, outside CI
multipath-long:
	TEST_LIST=dv/tests/multipath_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# Use case 4, first part: 200 seeded C/A trials on the acquisition RTL, each
# record compared with the model, outside CI
acq-trials:
	scripts/acq_trials.sh

# The loop program on generated signals at the top level, pull-in from 100 Hz and
# half a chip, outside CI
loop-top-long:
	TEST_LIST=dv/tests/loop_top_long.list TEST_TIMEOUT=21600 scripts/run_tests.sh

# Use case 5 at the top level over 40 ms, outside CI
uc5-long:
	TEST_LIST=dv/tests/uc5_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# The L1C pilot PLL through the use case 2 dynamics for 60 s at 28, 35 and 45 dB-Hz on
# the loop bench, outside CI
l1c-loop-long:
	TEST_LIST=dv/tests/l1c_loop_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# L1C at the top level outside CI: the L1 sky over 40 ms, the corner run with six
# overlay periods, the C/A-to-L1C handover and the side peaks
l1c-long:
	TEST_LIST=dv/tests/l1c_long.list TEST_TIMEOUT=21600 scripts/run_tests.sh

# Aided CM search at the top level, outside CI because it simulates 26 ms
acq-top-long:
	TEST_LIST=dv/tests/acq_top_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh

# Use case 4, second part: aided L5 to Q5 and aided L2C to CL through the loop
# program's handovers at the top level, outside CI
uc4-long:
	TEST_LIST=dv/tests/uc4_long.list TEST_TIMEOUT=36000 scripts/run_tests.sh

# The symbol path on the loop program at the top level: decoded records after the
# decoder's first 32 steps, the wrong pair phase, C/A appearing on L2 and the signals'
# own rates, outside CI
sym-top-long:
	TEST_LIST=dv/tests/sym_top_long.list TEST_TIMEOUT=36000 scripts/run_tests.sh

# Aided CM and L5 searches at the weakest C/N0 the model finds in 95% of trials,
# 50 seeds each, every record compared with the model, outside CI
acq-aided-trials:
	TEST_LIST=dv/tests/acq_aided_trials.list BUILD_ROOT=build/acq_aided_trials \
	  TEST_TIMEOUT=1800 scripts/run_tests.sh
	cat build/acq_aided_trials/logs/acq_aided_trial_*.log | awk '$$1 == "AIDED" { \
	  runs[$$4]++; if ($$5 == "hit=1") hits[$$4]++ } END { for (m in runs) \
	  printf "%s: %d of %d found\n", m, hits[m], runs[m] }'

# Proof that mutant M05 changes no output of the sample buffer under its input
# rules, outside CI
m05-proof:
	dv/formal/m05_proof.sh

# SymbiYosys proofs of the command order, the CL entry and the rings, each also
# run against a broken copy, and the M05 proof
formal:
	dv/formal/run.sh

# The tests built with coverage, then line and branch coverage of rtl/ and the
# test plan's cover points over those not marked known, as in CI
coverage:
	COVERAGE=yes scripts/run_tests.sh $(TESTS)

# OpenROAD flow synthesis of the whole block on ASAP7 and its timing, outside CI
synth:
	$(MAKE) -C syn -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/syn NUM_CORES=$$(nproc) synth
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  RESULTS_DIR=$(CURDIR)/build/syn/results/asap7/ml_baseband/base \
	  openroad -no_init -exit syn/report_timing.tcl | grep -v WARNING | tee build/syn/timing.txt

# Placement of the synthesized floorplan and its timing with placement parasitics,
# outside CI (several hours)
place:
	$(MAKE) -C syn -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/syn NUM_CORES=$$(nproc) place
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  RESULTS_DIR=$(CURDIR)/build/syn/results/asap7/ml_baseband/base \
	  openroad -no_init -exit syn/report_place.tcl | grep -v WARNING | tee build/syn/place_timing.txt

# Layout of every unit with the OpenROAD flow on ASAP7, one unit at a time, each from
# syn/config.mk and syn/constraints.sdc, then the table of their sign-off figures,
# outside CI (most of a day). A unit whose flow fails leaves its reports missing, and
# the table then fails it. The acquisition unit waits for the FFT and the spectrum,
# which enter it as hardened blocks. Detailed routing of the larger units takes 10 to
# 15 GB, so PNR_JOBS=2 suits only a machine with twice that free.
PNR_UNITS ?= fft acq_spectrum acq fe fe_input sched corr cgen_slew loop sym time host
PNR_JOBS ?= 1

pnr:
	mkdir -p build/pnr
	$(MAKE) -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || true
	python3 scripts/pnr_report.py build/pnr $(PNR_UNITS) >build/pnr/summary.txt; \
	  status=$$?; cat build/pnr/summary.txt; exit $$status

pnr-acq: pnr-fft pnr-acq_spectrum

pnr-%:
	scripts/pnr_unit.sh $*

# Gate-level checks of the netlist written by make synth (or NETLIST), outside CI: the
# reset of each domain from unknown state in Icarus, and one tracking test in Verilator
gate:
	scripts/gate.sh $(NETLIST)

# The gate build of the top-level testbench on the RTL, which checks the probe guard
gate-rtl:
	TEST_LIST=dv/gate/gate_rtl_tests.list BUILD_ROOT=build/gate_rtl scripts/run_tests.sh

clean:
	rm -rf build/tests build/elab
