SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
MAKEFLAGS += --no-print-directory

TOP := ml_baseband
FILELIST := rtl/ml_baseband.f

# Space-separated test names, empty for every test in dv/tests/tests.list
TESTS ?=

.PHONY: ci lint test elab clean

ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab

lint:
	scripts/lint.sh $(FILELIST) $(TOP)

test:
	scripts/run_tests.sh $(TESTS)

elab:
	scripts/elab.sh $(FILELIST) $(TOP)

clean:
	rm -rf build/tests build/elab
