# synthesis of the whole builds and of single units

SYNTH_TOOL = gatesyn
SYNTH_DIR = $(BUILD)/syn
SYNTH_SDC = syn/hd_doa.sdc
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_MEMORY_BITS ?= 4096
SYNTH_UNITS = hd_match hd_peak hd_qr hd_cov hd_cond hd_cb hd_e2e hd_axi hd_jobs hd_safety hd_alive
UNIT ?= $(SYNTH_UNITS)

# the shipped list and the small build's wrapper, nothing else
SYNTH_SRCS = $(shell cat $(RTL_F)) rtl/top/hd_doa_small.sv

.PHONY: synth synth-unit

synth: $(SMALL_TOP).synth $(LARGE_TOP).synth

synth-unit: $(addsuffix .synth,$(UNIT))

# modules that the layout's config keeps apart in a top, which synthesis keeps with their ports
keep_modules = $(shell env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory -f $(PNR_CONFIG) \
	DESIGN_NAME=$1 --eval='keep: ; @echo $$(SYNTH_KEEP_MODULES)' keep)

# the libraries come from the flow's ASAP7 platform, so FLOW_HOME must name the flow
%.synth:
	@[ -d "$(SYNTH_LIB_DIR)" ] || { echo "FLOW_HOME does not hold the ASAP7 libraries: '$(FLOW_HOME)'"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synthesis of $*"
	@SYNTH_KEEP_MODULES="$(call keep_modules,$*)" $(SYNTH_TOOL) tools/synth.tcl $* $(SYNTH_DIR)/$* $(SYNTH_LIB_DIR) $(SYNTH_SDC) $(SYNTH_MEMORY_BITS) \
		$(SYNTH_SRCS) > $(SYNTH_DIR)/$*/synth.log 2>&1 || (grep ERROR $(SYNTH_DIR)/$*/synth.log; exit 1)
	@grep -E '^Note: \[FLOW-04[02]\]' $(SYNTH_DIR)/$*/synth.log
