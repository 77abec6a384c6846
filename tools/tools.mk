# Commands of the team's simulator, synthesis, layout and equivalence tools.
# Everything that names these tools stays in this folder.

SIM_RUN = poppy sim
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module hd_doa
ELAB_TOOL = gatesyn

.PHONY: elab-large elab-small

elab-large:
	$(ELAB_TOOL) lint --top $(LARGE_TOP) --rules chip --no-latches --ours syn/macro_ports.v --empty-blackboxes -f $(RTL_F)

elab-small:
	$(ELAB_TOOL) lint --top $(SMALL_TOP) --rules chip --no-latches --ours syn/macro_ports.v --empty-blackboxes -f $(RTL_F) rtl/top/hd_doa_small.sv
