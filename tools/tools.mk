# Commands of the team's simulator, synthesis, layout and equivalence tools.
# Everything that names these tools stays in this folder.

export SIM_CMD_poppy := $(abspath tools/sim_poppy.sh)
ELAB_TOOL = gatesyn

.PHONY: elab-large elab-small test-poppy

# top-level tests in the team simulator, outside CI
test-poppy:
	for entry in $$(grep -v '^#' dv/tests.txt | tr ' ' ':'); do \
	  bash dv/run.sh $${entry%%:*} $${entry##*:} poppy || status=1; done; exit $${status:-0}

elab-large:
	$(ELAB_TOOL) lint --top $(LARGE_TOP) --rules chip --no-latches --ours syn/macro_ports.v --empty-blackboxes -f $(RTL_F)

elab-small:
	$(ELAB_TOOL) lint --top $(SMALL_TOP) --rules chip --no-latches --ours syn/macro_ports.v --empty-blackboxes -f $(RTL_F) rtl/top/hd_doa_small.sv
