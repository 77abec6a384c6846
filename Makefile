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
	accuracy-small accuracy-large clean

all: ci

ci: lint elab formal mutants test coverage

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall $(LINT_CFG) -f $(RTL_F) --top-module $(LARGE_TOP)
	verilator --lint-only -Wall $(LINT_CFG) -f $(RTL_F) rtl/top/hd_doa_small.sv --top-module $(SMALL_TOP)

lint-slang:
	slang -q -f $(RTL_F) --top $(LARGE_TOP)
	slang -q -f $(RTL_F) rtl/top/hd_doa_small.sv --top $(SMALL_TOP)

test:
	bash dv/regress.sh

elab: elab-large elab-small

model:
	bash model/run.sh

mutants:
	python3 dv/mutants/mutants.py run

formal:
	bash formal/run.sh

# the accuracy runs alone at any seed (make -k accuracy SEED=2)
SEED ?= 1

accuracy: accuracy-small accuracy-large

accuracy-small accuracy-large:
	SEED=$(SEED) bash dv/run.sh accuracy $(@:accuracy-%=%)

coverage:
	bash dv/coverage.sh

clean:
	rm -rf $(BUILD)
