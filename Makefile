# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        ?= rbd_top
FILELIST   ?= rtl/rbd.f

# Unit tops linted on their own until every unit is reachable from rbd_top
LINT_TOPS  ?= $(shell cat rtl/lint_tops.txt)

export TMPDIR := /tmp

.PHONY: all lint test elab coverage formal mutants synth pnr clean

all: lint test elab

lint:
	scripts/lint.sh $(BUILD)/lint $(FILELIST) $(LINT_TOPS)

test:
	scripts/run_tests.sh $(BUILD)/test $(JOBS) $(TESTS)

elab:
	scripts/elab.sh $(BUILD)/elab $(FILELIST) $(TOP)

clean:
	rm -rf $(BUILD)

mutants:
	scripts/mutants_run.sh $(BUILD)/mutants $(JOBS)
