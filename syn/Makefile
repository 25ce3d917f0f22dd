# =============================================================================
# Makefile : synthesis and timing through the OpenROAD flow
# =============================================================================

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must point to the OpenROAD flow scripts)
endif
BTP_BUILD ?= large
WORK      ?= $(abspath ../build/syn/$(BTP_BUILD))
NPROC     ?= $(shell nproc)

# Port-delay budgets of the layout units, read by constraint.sdc
export BTP_BUDGETS := $(abspath btp_budgets.tsv)

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
       BTP_BUILD=$(BTP_BUILD) WORK_HOME=$(WORK) NUM_CORES=$(NPROC)

.PHONY: synth timing power power-routed pnr pnr-units

synth:
	@mkdir -p $(WORK)
	TMPDIR=/tmp $(FLOW) synth
	$(MAKE) timing

LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS  = $(LIB_DIR)/fakeram_512x8.lib $(LIB_DIR)/fakeram7_128x64.lib \
              $(LIB_DIR)/fakeram7_256x32.lib \
              $(LIB_DIR)/fakeram7_2048x39.lib
CELL_GROUPS = AO_RVT_%_nldm_211120 INVBUF_RVT_%_nldm_220122 OA_RVT_%_nldm_211120 \
              SEQ_RVT_%_nldm_220123 SIMPLE_RVT_%_nldm_211120
corner_libs = $(foreach group,$(subst %,$(1),$(CELL_GROUPS)), \
                $(wildcard $(LIB_DIR)/asap7sc7p5t_$(group).lib*)) $(wildcard $(MACRO_LIBS))
LIB_COUNT   = $(words $(CELL_GROUPS) $(MACRO_LIBS))
SLOW_LIBS   = $(call corner_libs,SS)
FAST_LIBS   = $(call corner_libs,FF)
NETLIST     = $(WORK)/results/asap7/btp_$(BTP_BUILD)/base/1_2_yosys.v

# Setup and hold at the slow and fast corners. Both reports are written before
# the verdict line of either can fail the target.
timing:
	@test $(words $(SLOW_LIBS)) -eq $(LIB_COUNT) || (echo "slow-corner Liberty files missing"; exit 1)
	@test $(words $(FAST_LIBS)) -eq $(LIB_COUNT) || (echo "fast-corner Liberty files missing"; exit 1)
	BTP_LIBS="$(SLOW_LIBS)" BTP_NETLIST=$(NETLIST) BTP_SDC=$(abspath constraint.sdc) \
	  BTP_REPORT=$(WORK)/timing.rpt sta -no_init -exit btp_timing.tcl > $(WORK)/sta.log
	BTP_LIBS="$(FAST_LIBS)" BTP_NETLIST=$(NETLIST) BTP_SDC=$(abspath constraint.sdc) \
	  BTP_REPORT=$(WORK)/timing_fast.rpt sta -no_init -exit btp_timing.tcl > $(WORK)/sta_fast.log
	python3 btp_cells.py $(NETLIST) > $(WORK)/cells.rpt
	@echo "slow corner (SS)"
	@grep -E "^(wns|tns|worst slack|reset to outputs|timing)" $(WORK)/timing.rpt
	@echo "fast corner (FF)"
	@grep -E "^(worst slack|reset to outputs|timing)" $(WORK)/timing_fast.rpt
	@cat $(WORK)/cells.rpt
	@grep -qx "timing met" $(WORK)/timing.rpt && grep -qx "timing met" $(WORK)/timing_fast.rpt

# Activity comes from replays of the power test on this netlist, on the same
# input, one for each channel mask of POWER_RUNS. The list is set in the
# top-level Makefile only, which passes it down.
POWER_DIR  = $(WORK)/power

power:
	@test -n "$(POWER_RUNS)" || (echo "POWER_RUNS must come from the top-level Makefile"; exit 1)
	@mkdir -p $(POWER_DIR)
	for run in $(POWER_RUNS); do \
	  BTP_LIBS="$(SLOW_LIBS)" BTP_NETLIST=$(NETLIST) BTP_SDC=$(abspath constraint.sdc) \
	    BTP_ACTIVITY=$(POWER_DIR)/$$run.vcd sta -no_init -exit btp_power.tcl > $(POWER_DIR)/$$run.rpt \
	    || exit 1; \
	done
	python3 btp_power_ratio.py --runs $(POWER_RUNS) --report-dir $(POWER_DIR)

# Each instance of a routed unit from the activity of its replay in make
# power-routed, with its unit's netlist, SDC and parasitics, then the block
# figure with the synthesized figures of make power for the rest
ROUTED_DIR   ?= $(abspath ../build/routed)
ROUTED_SYNTH ?= $(POWER_DIR)

power-routed:
	@test -n "$(POWER_RUNS)" || (echo "POWER_RUNS must come from the top-level Makefile"; exit 1)
	@test $(words $(SLOW_LIBS)) -eq $(LIB_COUNT) || (echo "slow-corner Liberty files missing"; exit 1)
	@test -f $(ROUTED_DIR)/units.tsv || (echo "no routed runs in $(ROUTED_DIR)"; exit 1)
	tail -n +2 $(ROUTED_DIR)/units.tsv | while IFS="$$(printf '\t')" read unit figure top netlist spef sdc count; do \
	  [ "$$figure" = routed ] || continue; \
	  for run in $(POWER_RUNS); do \
	    echo "$$unit $$run"; \
	    BTP_LIBS="$(SLOW_LIBS)" BTP_TOP=$$top BTP_NETLIST=$$netlist BTP_SPEF=$$spef BTP_SDC=$$sdc \
	      BTP_INSTANCES=$(ROUTED_DIR)/$$run/$$unit/instances.txt \
	      sta -no_init -exit btp_power_routed.tcl > $(ROUTED_DIR)/$$run/$$unit.rpt 2>&1 || exit 1; \
	  done; \
	done
	python3 btp_power_routed.py --manifest $(ROUTED_DIR)/units.tsv --routed $(ROUTED_DIR) \
	  --synth $(ROUTED_SYNTH) --runs $(POWER_RUNS)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The block is laid out unit by unit from the same config.mk and SDC as
# synthesis. PNR_UNIT selects the units of one call. A replicated module is
# laid out once, so the FIR array is its feed and one engine, and the ingress
# is its front and one channel-position lane. Control is laid out by its
# parts, one configuration tile for the 64, and the memory ports inside the
# memory windows.
PNR_UNITS ?= framer history readout peak fir_feed fir_engine ingress_front ingress_lane \
             ctrl_apb ctrl_regs ctrl_tile status_regs ctrl_windows xing_timer
PNR_UNIT  ?= $(PNR_UNITS)
PNR_CORES ?= 3
PNR_WORK   = $(abspath ../build/pnr)

# The FIR feed is laid out at the small build's size, which the flow places
# and routes, where the large feed with its 12,738 pins did not converge
PNR_BUILD_fir_feed ?= small

pnr_build = $(or $(PNR_BUILD_$(1)),$(BTP_BUILD))
pnr_dir   = $(PNR_WORK)/$(1)/results/asap7/btp_$(call pnr_build,$(1))_$(1)/base
pnr_top   = $(if $(wildcard pnr/btp_pnr_$(1).sv),btp_pnr_$(1),btp_$(1))

pnr-units:
	@echo $(PNR_UNITS)

pnr: budget-check $(addprefix pnr-,$(PNR_UNIT))
	python3 btp_pnr_report.py --work $(PNR_WORK) \
	  $(foreach unit,$(PNR_UNIT),$(unit):$(call pnr_build,$(unit)))

# Synthesis of one layout unit through the flow, then timing at both corners
# before placement, without the layout itself, judged as in make synth
UNIT_WORK = $(abspath ../build/syn/unit)

.PHONY: synth-unit

synth-unit: $(addprefix synth-unit-,$(PNR_UNIT))

synth-unit-%:
	@mkdir -p $(UNIT_WORK)/$*
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
	  BTP_BUILD=$(call pnr_build,$*) BTP_UNIT=$* WORK_HOME=$(UNIT_WORK)/$* NUM_CORES=$(NPROC) \
	  synth > $(UNIT_WORK)/$*/flow.log 2>&1 || (tail -n 30 $(UNIT_WORK)/$*/flow.log; exit 1)
	for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  BTP_LIBS="$$libs" BTP_TOP=$(call pnr_top,$*) \
	    BTP_NETLIST=$(UNIT_WORK)/$*/results/asap7/btp_$(call pnr_build,$*)_$*/base/1_2_yosys.v \
	    BTP_SDC=$(abspath constraint.sdc) BTP_REPORT=$(UNIT_WORK)/$*/timing_$$corner.rpt \
	    sta -no_init -exit btp_timing.tcl > $(UNIT_WORK)/$*/sta_$$corner.log 2>&1 || exit 1; \
	  echo "$* $$corner corner"; \
	  grep -E "^(worst slack|reset to outputs|timing)" $(UNIT_WORK)/$*/timing_$$corner.rpt; \
	done
	@grep -qx "timing met" $(UNIT_WORK)/$*/timing_slow.rpt && grep -qx "timing met" $(UNIT_WORK)/$*/timing_fast.rpt

# -----------------------------------------------------------------------------
# Port-delay budgets
# -----------------------------------------------------------------------------
# Every path through a unit boundary is bounded by the budgets of
# btp_budgets.tsv: each unit meets its own in its layout, and budget-check
# shows that the two ends of every connection of the block leave the wire
# between them its share of the cycle. make budgets draws the table again from
# the port delays of every unit synthesized alone.
BUDGET_WORK = $(abspath ../build/budgets)
WRAPPERS    = $(basename $(notdir $(wildcard pnr/btp_pnr_*.sv)))
BUDGET_JSON = $(BUDGET_WORK)/btp_top.json $(addprefix $(BUDGET_WORK)/,$(addsuffix .json,$(WRAPPERS)))

.PHONY: budgets budget-check

budget-check: $(BUDGET_JSON)
	python3 btp_budgets.py check --netlist $(BUDGET_WORK)/btp_top.json \
	  --wrappers $(filter-out %/btp_top.json,$(BUDGET_JSON)) --budgets btp_budgets.tsv

budgets: $(BUDGET_JSON) $(addprefix boundary-,$(PNR_UNITS))
	python3 btp_budgets.py generate --netlist $(BUDGET_WORK)/btp_top.json \
	  --wrappers $(filter-out %/btp_top.json,$(BUDGET_JSON)) --budgets btp_budgets.tsv \
	  --delays $(BUDGET_WORK)/delays

$(BUDGET_WORK)/btp_top.json: FORCE
	@mkdir -p $(BUDGET_WORK)
	cd .. && TMPDIR=/tmp yosys -q -p 'read_slang --keep-hierarchy -f rtl/btp_large.f --top btp_top' \
	  -p 'hierarchy -top btp_top' -p proc -p 'write_json $@'

$(BUDGET_WORK)/btp_pnr_%.json: FORCE
	@mkdir -p $(BUDGET_WORK)
	cd .. && TMPDIR=/tmp yosys -q -p 'read_slang --keep-hierarchy -f rtl/btp_large.f syn/pnr/btp_pnr_$*.sv --top btp_pnr_$*' \
	  -p 'hierarchy -top btp_pnr_$*' -p proc -p 'write_json $@'

# Synthesis alone, without the SDC, then the delays at the ports
boundary-%:
	@mkdir -p $(UNIT_WORK)/$* $(BUDGET_WORK)/delays
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
	  BTP_BUILD=$(call pnr_build,$*) BTP_UNIT=$* WORK_HOME=$(UNIT_WORK)/$* NUM_CORES=$(NPROC) \
	  $(UNIT_WORK)/$*/results/asap7/btp_$(call pnr_build,$*)_$*/base/1_2_yosys.v \
	  > $(UNIT_WORK)/$*/flow.log 2>&1 || (tail -n 30 $(UNIT_WORK)/$*/flow.log; exit 1)
	BTP_LIBS="$(SLOW_LIBS)" BTP_TOP=$(call pnr_top,$*) BTP_OUT=$(BUDGET_WORK)/delays/$*.txt \
	  BTP_NETLIST=$(UNIT_WORK)/$*/results/asap7/btp_$(call pnr_build,$*)_$*/base/1_2_yosys.v \
	  sta -no_init -exit btp_boundary.tcl > $(BUDGET_WORK)/delays/$*.log 2>&1

.PHONY: FORCE
FORCE:

# Generic-cell count of each unit in Yosys alone, before any layout. Clock
# gates and macros are kept as cells from their Liberty files, and the TMR
# copies keep their own hierarchy, so that they are not merged.
SIZE_LIBS = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib $(MACRO_LIBS)

.PHONY: pnr-size

pnr-size: $(addprefix pnr-size-,$(PNR_UNIT))
	@for unit in $(PNR_UNIT); do \
	  printf '%-14s %-6s %s\n' $$unit $(call pnr_build,$$unit) \
	    "$$(grep -E '^ +[0-9]+ +cells$$' $(PNR_WORK)/$$unit/size.rpt | tail -n 1)"; \
	done

pnr-size-%:
	@mkdir -p $(PNR_WORK)/$*
	cd .. && TMPDIR=/tmp yosys -q -l $(PNR_WORK)/$*/size.log \
	  -p 'read_liberty -lib $(SIZE_LIBS)' \
	  -p 'read_slang --keep-hierarchy -D BTP_ASAP7 -f rtl/btp_$(call pnr_build,$*).f $(addprefix syn/,$(wildcard pnr/btp_pnr_$*.sv)) --top $(call pnr_top,$*)' \
	  -p 'synth -top $(call pnr_top,$*) -flatten' \
	  -p 'tee -q -o $(PNR_WORK)/$*/size.rpt stat -top $(call pnr_top,$*)'

pnr-%: pnr-flow-%
	$(MAKE) pnr-check-$*

# Router violations of a layout by cell master and net kind, from the
# violation report of its last detailed-routing pass
drc-places-%:
	BTP_ODB=$(call pnr_dir,$*)/5_2_route.odb \
	  BTP_DRC=$(PNR_WORK)/$*/reports/asap7/btp_$(call pnr_build,$*)_$*/base/5_route_drc.rpt \
	  openroad -no_init -no_splash -exit btp_drc_places.tcl > $(PNR_WORK)/$*/drc_places.rpt; \
	  status=$$?; cat $(PNR_WORK)/$*/drc_places.rpt; exit $$status

# Routed nets and cells from the database, then timing of the routed netlist
# with its extracted parasitics at each corner. The SDC is the flow's final
# one with every port's maximum delay taken again from the current budget
# table, so a layout made under an older table is judged by the current one.
pnr-check-%:
	BTP_ODB=$(call pnr_dir,$*)/6_final.odb \
	  openroad -no_init -no_splash -exit btp_pnr_check.tcl > $(PNR_WORK)/$*/check.rpt 2>&1
	python3 btp_budgets.py sdc --budgets $(BTP_BUDGETS) --unit $* \
	  --sdc $(call pnr_dir,$*)/6_final.sdc --out $(PNR_WORK)/$*/signoff.sdc
	for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  BTP_LIBS="$$libs" BTP_TOP=$(call pnr_top,$*) BTP_NETLIST=$(call pnr_dir,$*)/6_final.v \
	    BTP_SPEF=$(call pnr_dir,$*)/6_final.spef BTP_SDC=$(PNR_WORK)/$*/signoff.sdc \
	    BTP_REPORT=$(PNR_WORK)/$*/timing_$$corner.rpt \
	    sta -no_init -exit btp_timing.tcl > $(PNR_WORK)/$*/sta_$$corner.log 2>&1 || exit 1; \
	done

# The flow runs serially whatever -j make pnr was given, because some of its
# steps write files that have no rule of their own (2_1_floorplan.sdc) and a
# parallel flow asks for them before they exist. A -j on make pnr runs that
# many units at once, each with PNR_CORES threads.
pnr-flow-%:
	@mkdir -p $(PNR_WORK)/$*
	TMPDIR=/tmp $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
	  BTP_BUILD=$(call pnr_build,$*) BTP_UNIT=$* WORK_HOME=$(PNR_WORK)/$* NUM_CORES=$(PNR_CORES) \
	  finish > $(PNR_WORK)/$*/flow.log 2>&1 \
	  || (tail -n 30 $(PNR_WORK)/$*/flow.log; exit 1)
