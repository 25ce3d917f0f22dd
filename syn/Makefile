# =============================================================================
# Makefile : synthesis and timing through the OpenROAD flow
# =============================================================================

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must point to the OpenROAD flow scripts)
endif
BTP_BUILD ?= large
WORK      ?= $(abspath ../build/syn/$(BTP_BUILD))
NPROC     ?= $(shell nproc)

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
       BTP_BUILD=$(BTP_BUILD) WORK_HOME=$(WORK) NUM_CORES=$(NPROC)

.PHONY: synth timing power

synth:
	@mkdir -p $(WORK)
	TMPDIR=/tmp $(FLOW) synth
	$(MAKE) timing

LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(foreach group,AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
              OA_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120, \
              $(wildcard $(LIB_DIR)/asap7sc7p5t_$(group).lib*)) \
            $(LIB_DIR)/fakeram_512x8.lib $(LIB_DIR)/fakeram7_128x64.lib \
            $(LIB_DIR)/fakeram7_2048x39.lib
NETLIST   = $(WORK)/results/asap7/btp_$(BTP_BUILD)/base/1_2_yosys.v

timing:
	BTP_LIBS="$(SLOW_LIBS)" BTP_NETLIST=$(NETLIST) BTP_SDC=$(abspath constraint.sdc) \
	  BTP_REPORT=$(WORK)/timing.rpt sta -no_init -exit btp_timing.tcl > $(WORK)/sta.log
	python3 btp_cells.py $(NETLIST) > $(WORK)/cells.rpt
	@grep -E "^(wns|tns|worst slack)" $(WORK)/timing.rpt
	@cat $(WORK)/cells.rpt

# Activity comes from a simulation of this netlist on the power test, run once
# with 48 channels masked and once with all channels enabled, on the same input.
POWER_DIR = $(WORK)/power

power:
	@mkdir -p $(POWER_DIR)
	for run in enabled masked; do \
	  BTP_LIBS="$(SLOW_LIBS)" BTP_NETLIST=$(NETLIST) BTP_SDC=$(abspath constraint.sdc) \
	    BTP_ACTIVITY=$(POWER_DIR)/$$run.saif sta -no_init -exit btp_power.tcl > $(POWER_DIR)/$$run.rpt \
	    || exit 1; \
	done
	python3 btp_power_ratio.py $(POWER_DIR)/enabled.rpt $(POWER_DIR)/masked.rpt
