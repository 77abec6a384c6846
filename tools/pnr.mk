# layout of each top through the stock flow on laypnr, with eqcheck of the routed netlist

PNR_TOOL = $(shell command -v laypnr)
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/pnr/config.mk
PNR_CORES ?= 4
PNR_TOPS = $(SMALL_TOP) $(SYNTH_UNITS)
PNR_TOP ?= $(PNR_TOPS)

.PHONY: pnr

pnr: $(addsuffix .pnr,$(PNR_TOP))

# the flow reads its own variables, so the ones of this make stay out of its environment
%.pnr: %.synth
	@[ -n "$(PNR_TOOL)" ] || { echo "laypnr is not on PATH, and the flow must not fall back to openroad"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/logs $(PNR_DIR)/$*/objects $(PNR_DIR)/$*/reports $(PNR_DIR)/$*/results \
		$(PNR_DIR)/$*/equiv
	@mkdir -p $(PNR_DIR)/$*
	@echo "layout of $*"
	@env -u PNR_TOP -u PNR_CORES -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
		$(if $(call keep_modules,$*),POST_SYNTH_TCL=$(abspath tools/pnr_keep_modules.tcl)) \
		make -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
		DESIGN_NAME=$* WORK_HOME=$(abspath $(PNR_DIR)/$*) OPENROAD_EXE=$(PNR_TOOL) \
		SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$*/$*.v) NUM_CORES=$(PNR_CORES) finish \
		> $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@SYNTH_KEEP_MODULES="$(call keep_modules,$*)" bash tools/pnr_equiv.sh $* $(SYNTH_DIR)/$* $(PNR_DIR)/$* $(SYNTH_LIB_DIR) $(SYNTH_SRCS)
	@python3 syn/pnr/check.py $(PNR_DIR)/$* $*
