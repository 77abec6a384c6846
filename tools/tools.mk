# Commands of the team's simulator, synthesis, layout and equivalence tools.
# Everything that names these tools stays in this folder.

export SIM_CMD_poppy := $(abspath tools/sim_poppy.sh)
export SIM_CMD_poppy_x := $(abspath tools/sim_poppy_x.sh)
export SIM_CMD_poppy_gate := $(abspath tools/sim_poppy_gate.sh)
ELAB_TOOL = gatesyn
ELAB_DIR = $(BUILD)/elab

# warnings that fail the design check (SV-276: a read that can pass the end of an array)
ELAB_FATAL = SV-276

.PHONY: elab-large elab-small test-random-start test-x gate

# top-level tests in the team simulator, outside CI: two-state from a random start state, and
# four-state from X (make -j2 test-x runs two at a time)
SIM_random-start = poppy
SIM_x = poppy_x
TOP_TESTS = $(filter-out unit-%,$(TESTS))

test-random-start test-x: test-%:
	@rm -rf $(LOGS)/$(SIM_$*)
	+@$(MAKE) --no-print-directory -k -Otarget $(addprefix $*/,$(TOP_TESTS)) || true
	@bash dv/regress.sh report $(SIM_$*)

random-start/%:
	@bash dv/regress.sh run $* $(SIM_random-start)

x/%:
	@bash dv/regress.sh run $* $(SIM_x)

# the gate-level tests on the small build's netlist in the team simulator, four-state from X,
# outside CI
SIM_gate = poppy_gate
GATE_NETLIST = $(SYNTH_DIR)/$(SMALL_TOP)/$(SMALL_TOP).v
GATE_TESTS = frame smoke reset e2e alive safe $(patsubst %-small,%,$(filter ctrl_%-small,$(TOP_TESTS)))

gate: $(GATE_NETLIST)
	@rm -rf $(LOGS)/$(SIM_gate)
	+@$(MAKE) --no-print-directory -k -Otarget $(addprefix gate/,$(GATE_TESTS)) || true
	@bash dv/regress.sh report $(SIM_gate) $(addsuffix -small,$(GATE_TESTS))

gate/%:
	@NETLIST=$(abspath $(GATE_NETLIST)) CELL_MODELS="$(GATE_CELLS)" bash dv/regress.sh run $*-small $(SIM_gate)

$(GATE_NETLIST): $(SYNTH_SRCS) $(SYNTH_SDC) tools/synth.tcl
	$(MAKE) $(SMALL_TOP).synth

elab-large: ELAB_TOP = $(LARGE_TOP)
elab-large: ELAB_FILES = -f $(RTL_F)
elab-small: ELAB_TOP = $(SMALL_TOP)
elab-small: ELAB_FILES = -f $(RTL_F) rtl/top/hd_doa_small.sv

elab-large elab-small:
	@mkdir -p $(ELAB_DIR)
	$(ELAB_TOOL) lint --top $(ELAB_TOP) --rules chip --no-latches --ours syn/macro_ports.v \
	  --empty-blackboxes $(ELAB_FILES) > $(ELAB_DIR)/$@.log 2>&1 || { cat $(ELAB_DIR)/$@.log; exit 1; }
	@cat $(ELAB_DIR)/$@.log
	@grep -q -F '[$(ELAB_FATAL)]' $(ELAB_DIR)/$@.log; \
	  case $$? in \
	    1) ;; \
	    0) echo "$@: refused, $(ELAB_FATAL) above"; exit 1 ;; \
	    *) echo "$@: cannot read $(ELAB_DIR)/$@.log"; exit 1 ;; \
	  esac
