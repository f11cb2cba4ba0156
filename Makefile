# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        ?= rbd_top
FILELIST   ?= rtl/rbd.f

# Job counts of each CI step, which .ci/run sets apart when steps overlap
LINT_JOBS   ?= $(JOBS)
TEST_JOBS   ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)

# Unit tops linted on their own until every unit is reachable from rbd_top
LINT_TOPS  ?= $(shell cat rtl/lint_tops.txt)

export TMPDIR := /tmp

# Compiler cache of every test and mutant build under BUILD
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all lint test elab coverage formal mutants synth synth-units top-sta gate pnr pnr-report \
        clean load

all: lint test elab

lint:
	scripts/lint.sh $(BUILD)/lint $(FILELIST) $(LINT_JOBS) $(LINT_TOPS)

test:
	scripts/run_tests.sh $(BUILD)/test $(TEST_JOBS) $(TESTS)

elab:
	scripts/elab.sh $(BUILD)/elab $(FILELIST) $(TOP)

formal:
	scripts/formal.sh $(BUILD)/formal $(JOBS)

# Line, branch, toggle and covergroup figures over every test, outside CI
coverage:
	scripts/coverage.sh $(BUILD)/coverage $(JOBS) $(TESTS)

# Synthesis of SYN_TOP with a timing report, layout of the units PNR_UNITS
# (every unit of syn/units.txt when empty)
SYN_TOP    ?= rbd_top
PNR_UNITS  ?=
SYN_JOBS   ?= 2
ORFS_ARGS   = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk
SYN_RESULTS = $(BUILD)/syn/results/ihp-sg13g2/$(SYN_TOP)/base

synth:
	$(MAKE) $(ORFS_ARGS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(CURDIR)/$(BUILD)/syn synth-report
	python3 syn/mem_check.py $(SYN_RESULTS)/mem.json

# Every unit of rbd_top synthesized and timed on its own, in parallel
synth-units:
	syn/units.sh $(BUILD)/syn_units $(SYN_JOBS)

# Netlist of synth, with every unit of rbd_top a module of its own
SYN_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v

# rbd_top timed at both corners from the netlist of synth
top-sta:
	syn/top_sta.sh $(BUILD)/top_sta $(SYN_NETLIST) $(SYN_TOP)

# Simulation of the netlist of synth, Icarus and Verilator
gate:
	scripts/gate_check.sh $(BUILD)/gate $(SYN_NETLIST)

# One unit at a time in the synthesis slot, each in BUILD/pnr/<unit>
pnr:
	syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# Layout figures of finished pnr runs, one work folder each
PNR_DIRS   ?= $(addprefix $(BUILD)/pnr/,$(or $(PNR_UNITS),$(shell grep -v '^\#' syn/units.txt)))
pnr-report:
	syn/pnr_report.py $(PNR_DIRS)

clean:
	rm -rf $(BUILD)

mutants:
	scripts/mutants_run.sh $(BUILD)/mutants $(MUTANT_JOBS)

# Full-load run of 16 carriers, outside CI
load:
	scripts/run_tests.sh $(BUILD)/load $(JOBS) load_full

# Packet error, implementation loss and detection through rbd_top and the
# model, outside CI
ACCURACY_JOBS ?= 2

.PHONY: accuracy
accuracy:
	python3 dv/gen/rbd_targets.py accuracy $(BUILD)/accuracy --processes $(ACCURACY_JOBS)

# Packet errors of the longest bursts of each modulation at symbol rate
# offsets and LOOP values, on the fixed-point model, outside CI
RATE_JOBS ?= $(JOBS)

.PHONY: rates
rates:
	python3 dv/gen/rbd_targets.py rates $(BUILD) --case dv/tests/cases/rate_offset.json --processes $(RATE_JOBS)
