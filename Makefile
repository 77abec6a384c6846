# Herder-DOA build and check targets. Tool commands live in tools/tools.mk.

BUILD ?= build
RTL_F := rtl/hd_doa.f
LARGE_TOP := hd_doa
SMALL_TOP := hd_doa_small
LINT_CFG := rtl/lint.vlt

include tools/synth.mk
include tools/tools.mk
include tools/pnr.mk

# cell models for the gate-level test (make gate)
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))

.PHONY: all ci lint lint-verilator lint-slang test elab model mutants formal coverage accuracy \
	accuracy-small accuracy-large throughput throughput-small throughput-large clean

all: ci

PARALLEL ?= $(shell nproc)
LOGS := $(BUILD)/logs

# the checks run their steps side by side within one budget of PARALLEL jobs unless make is given
# -j, and the simulator's compiles and eqy join that budget through make's job server
ifeq ($(filter -j%,$(MAKEFLAGS)),)
ifneq ($(filter all ci ci-runs test test-runs formal formal-runs mutants mutant-runs,$(or $(MAKECMDGOALS),all)),)
MAKEFLAGS += -j$(PARALLEL)
endif
endif

# every step is a job of its own: tests, proof tasks and planted faults
TESTS := $(shell bash dv/regress.sh list)
TEST_RUNS := $(addprefix run/,$(TESTS))
FORMAL_RUNS := $(addprefix formal/,$(shell bash formal/run.sh list))
MUTANT_RUNS := $(addprefix mutant/,$(shell python3 dv/mutants/mutants.py list))
MEASURE_RUNS := $(filter run/throughput-% run/throughput_st-% run/accuracy-% run/mvdr_throughput-% \
	run/mvdr_mixed-% run/mvdr_accuracy-% run/mvdr_accuracy0-%,$(TEST_RUNS))
TOP_RUNS := $(filter-out run/unit-% $(MEASURE_RUNS),$(TEST_RUNS))
UNIT_RUNS := $(filter run/unit-%,$(TEST_RUNS))
TESTBENCHES := testbench/plain-small testbench/plain-large testbench/cov-small testbench/cov-large
CHECKS := lint elab formal mutants test coverage

.PHONY: ci-runs ci-side test-runs test-side formal-runs mutant-runs $(TEST_RUNS) $(addprefix test/,$(TESTS)) \
	$(FORMAL_RUNS) $(MUTANT_RUNS) \
	$(TESTBENCHES) $(addprefix check/,$(CHECKS)) $(addprefix report/,$(CHECKS))

# The four testbenches start first, and each top-level test, longest first, once its testbench is
# built. Make waits for a free job at the first step that is ready, which would hold the tests
# back behind every step that is ready at once, so lint, elab, the proofs, the planted faults and
# the unit tests run in a make call of their own beside the compiles and the tests.
ci-runs: $(TESTBENCHES) ci-side $(MEASURE_RUNS) $(TOP_RUNS) check/coverage

ci-side:
	+@$(MAKE) --no-print-directory -k -Otarget check/lint check/elab $(FORMAL_RUNS) $(MUTANT_RUNS) \
	  $(UNIT_RUNS) || true

# each check's report goes to its own file, and a failing one is shown in full at the end
ci:
	@rm -rf $(LOGS) $(BUILD)/formal/*.result $(BUILD)/mutants/*.verdict
	+@$(MAKE) --no-print-directory -k -Otarget ci-runs || true
	@mkdir -p $(LOGS)
	@status=0; \
	for check in $(CHECKS); do \
	  if $(MAKE) --no-print-directory -s report/$$check > $(LOGS)/$$check.report 2>&1; then \
	    printf '%-9s PASS  %s\n' $$check "$$(tail -n 1 $(LOGS)/$$check.report)"; \
	  else \
	    printf '%-9s FAIL  %s\n' $$check $(LOGS)/$$check.report; status=1; \
	    grep -v -E '^PASS|: PASS$$|FAIL as expected$$' $(LOGS)/$$check.report | tail -n 40 | sed 's/^/    /'; \
	  fi; \
	done; exit $$status

report/test: ; @bash dv/regress.sh report
report/formal: ; @bash formal/run.sh report
report/mutants: ; @python3 dv/mutants/mutants.py report
report/lint report/elab report/coverage: report/%:
	@cat $(LOGS)/$*.log
	@[ "$$(cat $(LOGS)/$*.status 2> /dev/null)" = 0 ]

$(addprefix check/,lint elab coverage): check/%:
	@mkdir -p $(LOGS)
	+@$(MAKE) --no-print-directory $* > $(LOGS)/$*.log 2>&1; echo $$? > $(LOGS)/$*.status
	@[ "$$(cat $(LOGS)/$*.status)" = 0 ] && echo "PASS $*" || echo "FAIL $* ($(LOGS)/$*.log)"

# coverage takes the data of the top-level tests
check/coverage: $(TOP_RUNS)

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(LARGE_TOP)
	verilator --lint-only -Wall $(LINT_CFG) -f $(RTL_F) rtl/top/hd_doa_small.sv --top-module $(SMALL_TOP)

lint-slang:
	slang -q -f $(RTL_F) --top $(LARGE_TOP)
	slang -q -f $(RTL_F) rtl/top/hd_doa_small.sv --top $(SMALL_TOP)

test:
	@rm -rf $(LOGS)/test
	+@$(MAKE) --no-print-directory -k -Otarget test-runs || true
	@bash dv/regress.sh report

test-runs: $(TESTBENCHES) test-side $(MEASURE_RUNS) $(TOP_RUNS)

test-side:
	+@$(MAKE) --no-print-directory -k -Otarget $(UNIT_RUNS) || true

# run/NAME records the verdict for the report and succeeds, so that make test and make ci still
# reach coverage and the report after a failed test, while test/NAME fails with its test. The
# recipes that build a model are marked with +, so that its compile joins make's job server.
$(TEST_RUNS): run/%:
	+@bash dv/regress.sh run $*

$(addprefix test/,$(TESTS)): test/%: run/%
	@bash dv/regress.sh verdict $*

# each top-level test waits for the testbench of its build, with or without coverage, so that a
# failed build is tried once and not by every test
$(filter %-small,$(TOP_RUNS)): testbench/cov-small
$(filter %-large,$(TOP_RUNS)): testbench/cov-large
$(filter %-small,$(MEASURE_RUNS)): testbench/plain-small
$(filter %-large,$(MEASURE_RUNS)): testbench/plain-large

testbench/plain-small testbench/plain-large: testbench/plain-%:
	+@BUILD_ONLY=1 bash dv/run.sh build $*

testbench/cov-small testbench/cov-large: testbench/cov-%:
	+@BUILD_ONLY=1 COVERAGE=1 bash dv/run.sh build $*

elab: elab-large elab-small

model:
	bash model/run.sh

mutants:
	@rm -f $(BUILD)/mutants/*.verdict
	+@$(MAKE) --no-print-directory -k -Otarget mutant-runs || true
	@python3 dv/mutants/mutants.py report

mutant-runs: $(MUTANT_RUNS)

$(MUTANT_RUNS): mutant/%:
	+@python3 dv/mutants/mutants.py run --jobs 1 $*

formal:
	@rm -f $(BUILD)/formal/*.result
	+@$(MAKE) --no-print-directory -k -Otarget formal-runs || true
	@bash formal/run.sh report

formal-runs: $(FORMAL_RUNS)

$(FORMAL_RUNS): formal/%:
	@bash formal/run.sh run $*

# the accuracy and throughput runs alone at any seed (make -k accuracy SEED=2)
SEED ?= 1

accuracy: accuracy-small accuracy-large

accuracy-small accuracy-large:
	SEED=$(SEED) bash dv/run.sh accuracy $(@:accuracy-%=%)

throughput: throughput-small throughput-large

throughput-small throughput-large:
	SEED=$(SEED) bash dv/run.sh throughput $(@:throughput-%=%)

coverage:
	bash dv/coverage.sh

clean:
	rm -rf $(BUILD)
