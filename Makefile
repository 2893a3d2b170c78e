# Kaimai-PCC build and test

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        := kpc_top
RTL_F      := rtl/kpc.f
LINT_VLT   := rtl/kpc_lint.vlt
TB_F       := dv/tb/kpc_tb.f
MACRO_F    := dv/tb/kpc_macros.f
REF_F      := dv/ref/kpc_ref.f
TB_OBJ     := $(BUILD)/tb
TB_BIN     := $(TB_OBJ)/Vkpc_tb
PLAIN_OBJ  := $(BUILD)/tb_plain
PLAIN_BIN  := $(PLAIN_OBJ)/Vkpc_tb
PYTHON     ?= python3
COVERAGE   ?= 1
COV_F      := dv/scripts/verilator_cov.f

VERILATOR_SIM_FLAGS := -f dv/scripts/verilator_sim.f -j $(JOBS)
VERILATOR_TB_FLAGS  := -f $(RTL_F) -f $(MACRO_F) -f $(REF_F) -f $(TB_F) --top-module kpc_tb

# Line, branch and user coverage in the simulation builds (COVERAGE=0 builds without)
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += -F $(COV_F)
endif
export COVERAGE

.PHONY: all lint lint-verilator lint-slang lint-doc elab synth pnr pnr-netlists pnr-full reset-timing gate gate-smoke gate-throttle formal model mutants test test-header test-unit test-ref test-top test-reduced test-models tb tb-plain tb-reduced coverage coverage-report clean

all: lint test elab

## lint: Verilator -Wall and slang on the shipped build, docutils on the documents
lint: lint-verilator lint-slang lint-doc

# The RAM macros are read from their simulation models, which stand in for
# the platform's black boxes
lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall $(LINT_VLT) -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)

# slang waivers: unique case keeps a default so that an illegal encoding goes to a
# known state; width casts that are no-ops at full size are needed at reduced sizes
SLANG_FLAGS := -Wextra -Werror -Wno-case-redundant-default -Wno-useless-cast

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang $(SLANG_FLAGS) -f $(RTL_F) -f $(MACRO_F) --top $(TOP)

lint-doc:
	@echo "lint: docutils on doc/*.rst"
	@for f in doc/*.rst; do \
	  $(PYTHON) -m docutils --halt=warning --report=warning $$f /dev/null || exit 1; \
	done

## elab: Yosys reads the whole design and checks structure
elab:
	@mkdir -p $(BUILD)/elab
	bash syn/elab.sh $(RTL_F) $(TOP) $(BUILD)/elab $(MACRO_F)

## test: register header, unit testbenches, the reference model self-test, top-level tests, layout top tests, two-die tests and the model checks
test: test-header test-unit test-ref test-top test-reduced test-d2d test-models

## test-header: gcc builds sw/kpc_regs.h and its values are checked against the register tables
test-header:
	$(PYTHON) dv/scripts/header_check.py $(BUILD)/header

test-unit:
	bash dv/scripts/run_unit_tests.sh $(BUILD)/unit

test-ref:
	@mkdir -p $(BUILD)/ref_selftest
	verilator --binary --timing --assert -Wno-fatal -j $(JOBS) +incdir+dv/ref rtl/kpc_pkg.sv \
		dv/ref/kpc_pwr_probe_if.sv dv/ref/kpc_ref_pkg.sv dv/ref/kpc_ref_selftest.sv \
		--top-module kpc_ref_selftest -Mdir $(BUILD)/ref_selftest -o selftest
	$(BUILD)/ref_selftest/selftest

TB_DEPS := $(shell cat $(RTL_F) $(MACRO_F) 2>/dev/null) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/ref/*.sv dv/ref/*.svh dv/tests/*.svh) \
	$(TB_F) $(REF_F) dv/scripts/verilator_sim.f

tb: $(TB_BIN)

$(TB_BIN): $(TB_DEPS) $(COV_F) dv/coverage/tb_off.vlt
	@mkdir -p $(TB_OBJ)
	verilator $(VERILATOR_SIM_FLAGS) $(VERILATOR_TB_FLAGS) -Mdir $(TB_OBJ) -o Vkpc_tb

## tb-plain: the top-level testbench without coverage, for the mutant builds,
## with only the tests that PLAIN_TESTS names if it is set
tb-plain: $(PLAIN_BIN)

# Fix the number of C++ files whatever JOBS is, so that a mutant build finds
# the unchanged files in ccache. At 16 each large file of the design is
# compiled alone, and a fault that keeps the design's variables recompiles
# one or two of them.
PLAIN_GROUPS ?= 16
PLAIN_TESTS  ?=

# Read a reduced test list ahead of dv/tests. The test classes take most of
# the compile time, and a mutant build runs only the tests of its row.
PLAIN_LIST := $(BUILD)/tb_plain_tests/kpc_test_list.svh
ifneq ($(strip $(PLAIN_TESTS)),)
PLAIN_LIST_FLAGS := +incdir+$(dir $(PLAIN_LIST))
PLAIN_LIST_DEP   := $(PLAIN_LIST)
endif

.PHONY: plain-list
plain-list:
	$(PYTHON) dv/scripts/plain_test_list.py $(PLAIN_LIST) $(PLAIN_TESTS)

$(PLAIN_LIST): plain-list ;

$(PLAIN_BIN): $(TB_DEPS) $(PLAIN_LIST_DEP)
	@mkdir -p $(PLAIN_OBJ)
	verilator -f dv/scripts/verilator_sim.f -j $(JOBS) --output-groups $(PLAIN_GROUPS) $(PLAIN_LIST_FLAGS) \
		$(VERILATOR_TB_FLAGS) -Mdir $(PLAIN_OBJ) -o Vkpc_tb

test-top: $(TB_BIN)
	bash dv/scripts/run_top_tests.sh $(TB_BIN) dv/tests/top_tests.txt $(BUILD)/top

## tb2, test-d2d: the two-die testbench of the budget exchange, two reduced dies
## joined by a sideband model, built without coverage, and its tests
TB2_F    := dv/tb2/kpc_tb2.f
TB2_OBJ  := $(BUILD)/tb2
TB2_BIN  := $(TB2_OBJ)/Vkpc_tb2
TB2_DEPS := $(shell cat $(RTL_F) $(MACRO_F) 2>/dev/null) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb2/*.sv dv/tb2/*.svh dv/tests2/*.svh) \
	$(TB2_F) dv/scripts/verilator_sim.f

.PHONY: tb2 test-d2d
tb2: $(TB2_BIN)

$(TB2_BIN): $(TB2_DEPS)
	@mkdir -p $(TB2_OBJ)
	verilator -f dv/scripts/verilator_sim.f -j $(JOBS) -f $(RTL_F) -f $(MACRO_F) -f $(TB2_F) --top-module kpc_tb2 \
		-Mdir $(TB2_OBJ) -o Vkpc_tb2

test-d2d: $(TB2_BIN)
	bash dv/scripts/run_top_tests.sh $(TB2_BIN) dv/tests2/d2d_tests.txt $(BUILD)/d2d

## tb-reduced, test-reduced: directed tests of the layout top kpc_top_pnr, built
## without coverage, TEST_JOBS tests at a time (JOBS unless set)
TBR_F    := dv/tb_reduced/kpc_reduced_tb.f
TBR_OBJ  := $(BUILD)/tb_reduced
TBR_BIN  := $(TBR_OBJ)/Vkpc_reduced_tb
TBR_DEPS := $(shell cat $(RTL_F) $(MACRO_F) 2>/dev/null) syn/kpc_top_pnr.sv \
	$(wildcard dv/tb_reduced/*.sv dv/tb_reduced/*.svh) dv/tb/kpc_regs.svh $(TBR_F) dv/scripts/verilator_sim.f

tb-reduced: $(TBR_BIN)

$(TBR_BIN): $(TBR_DEPS)
	@mkdir -p $(TBR_OBJ)
	verilator -f dv/scripts/verilator_sim.f -j $(JOBS) -f $(RTL_F) -f $(MACRO_F) -f $(TBR_F) --top-module kpc_reduced_tb \
		-Mdir $(TBR_OBJ) -o Vkpc_reduced_tb

test-reduced: $(TBR_BIN)
	TEST_JOBS=$${TEST_JOBS:-$(JOBS)} bash dv/scripts/run_top_tests.sh $(TBR_BIN) dv/tb_reduced/tests.txt $(BUILD)/reduced

## test-models: NumPy estimation and SciPy loop checks on the traces of test-top
test-models:
	PYTHON=$(PYTHON) bash dv/scripts/model_check.sh --list dv/tests/top_tests.txt $(BUILD)/top

## coverage: merge the coverage of the unit and top-level runs, rerunning only stale ones, and report
coverage: $(TB_BIN)
	bash dv/scripts/coverage.sh $(TB_BIN) $(BUILD)

## coverage-report: report from the coverage data already in the build folder
coverage-report:
	bash dv/scripts/coverage.sh --report-only $(TB_BIN) $(BUILD)

## formal: SymbiYosys proofs at reduced sizes, then the same properties as SVA in Verilator
formal:
	bash dv/formal/run.sh $(BUILD)/formal
	bash dv/formal/sim/run.sh $(BUILD)/formal/sim

## model: Murphi model of the die-to-die budget exchange, outside CI
model:
	bash dv/model/run.sh $(BUILD)/model

## mutants: each row of dv/mutants/mutants.tsv on its own copy, against its catching test
mutants:
	MUTANT_JOBS=$(JOBS) bash dv/mutants/run.sh $(BUILD)/mutants

## synth: full-size synthesis with the OpenROAD flow on ASAP7, timed at the slow corner
synth:
	NUM_CORES=$(JOBS) bash syn/synth.sh $(BUILD)/synth

## pnr: layout of the reduced top's units with the OpenROAD flow, checked at WC and BC,
## each unit synthesized on its own from its part of the elaborated top
## pnr-netlists: the units' synthesis only, netlists and SHA-256 in $(BUILD)/pnr/netlists
## PNR_CORES threads per unit, PNR_JOBS units at a time, KPC_PNR_UNITS to choose units
PNR_CORES ?= 2
PNR_JOBS  ?= 4

pnr:
	NUM_CORES=$(PNR_CORES) KPC_PNR_JOBS=$(PNR_JOBS) bash syn/pnr.sh $(BUILD)/pnr

pnr-netlists:
	KPC_FLOW_TARGET=synth-units KPC_PNR_JOBS=$(PNR_JOBS) bash syn/pnr.sh $(BUILD)/pnr

## pnr-full: the sustained-limit unit at full size, its ring on the RAM macro
pnr-full:
	NUM_CORES=$(PNR_CORES) bash syn/pnr_full.sh $(BUILD)/pnr_full kpc_cur_lim_sust

## gate, gate-smoke, gate-throttle: the synthesized netlist of the reduced top in Icarus
GATE_SYNTH   := $(BUILD)/gate_synth
GATE_NETLIST ?= $(GATE_SYNTH)/kpc_top_pnr.v

$(GATE_SYNTH)/kpc_top_pnr.v: $(shell cat $(RTL_F) 2>/dev/null) syn/kpc_top_pnr.sv syn/config.mk
	KPC_FLOW_TARGET=synth NUM_CORES=$(JOBS) bash syn/pnr.sh $(GATE_SYNTH)

gate: $(GATE_NETLIST)
	bash dv/gate/run.sh $(GATE_NETLIST) $(BUILD)/gate reset

gate-smoke: $(GATE_NETLIST)
	bash dv/gate/run.sh $(GATE_NETLIST) $(BUILD)/gate smoke

gate-throttle: $(GATE_NETLIST)
	bash dv/gate/run.sh $(GATE_NETLIST) $(BUILD)/gate throttle

## reset-timing: the same netlist placed with its clock tree, the reset tree buffered,
## and reset release and every path from the reset synchronizer timed at WC and BC
reset-timing: $(GATE_NETLIST)
	NUM_CORES=$(PNR_CORES) bash syn/reset_timing.sh $(GATE_NETLIST) $(BUILD)/reset_timing

clean:
	rm -rf $(BUILD)
