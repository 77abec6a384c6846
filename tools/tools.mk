# Commands of the team's simulator, synthesis, layout and equivalence tools.
# Everything that names these tools stays in this folder.

export SIM_CMD_poppy := $(abspath tools/sim_poppy.sh)
export SIM_CMD_poppy_gate := $(abspath tools/sim_poppy_gate.sh)
ELAB_TOOL = gatesyn
ELAB_DIR = $(BUILD)/elab

# warnings that fail the design check (SV-276: a read that can pass the end of an array)
ELAB_FATAL = SV-276

.PHONY: elab-large elab-small test-4state gate

# top-level tests in the team simulator, two-state from a random start, outside CI
test-4state:
	for entry in $$(grep -v '^#' dv/tests.txt | tr ' ' ':'); do \
	  bash dv/run.sh $${entry%%:*} $${entry##*:} poppy || status=1; done; exit $${status:-0}

# the small build's netlist in the team simulator, four-state from X, outside CI
GATE_NETLIST = $(SYNTH_DIR)/$(SMALL_TOP)/$(SMALL_TOP).v

gate: $(GATE_NETLIST)
	NETLIST=$(abspath $(GATE_NETLIST)) CELL_MODELS="$(GATE_CELLS)" bash dv/run.sh frame small poppy_gate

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
