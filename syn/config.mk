# =============================================================================
# config.mk : OpenROAD flow configuration for the ASAP7 builds
# =============================================================================

BTP_BUILD ?= large
BTP_UNIT  ?=
BTP_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# Without BTP_UNIT the whole block is synthesized. With it, one unit is laid
# out, either in its flat-port wrapper btp_pnr_<unit> from syn/pnr, or alone
# when the unit's own ports are flat (btp_<unit>).
BTP_RTL_FILES = $(addprefix $(BTP_ROOT)/,$(filter-out +%,$(shell cat $(BTP_ROOT)/rtl/btp_$(BTP_BUILD).f)))
BTP_WRAPPER   = $(wildcard $(BTP_ROOT)/syn/pnr/btp_pnr_$(BTP_UNIT).sv)

export PLATFORM           = asap7
ifeq ($(BTP_UNIT),)
export DESIGN_NAME        = btp_top
export DESIGN_NICKNAME    = btp_$(BTP_BUILD)
else ifeq ($(BTP_WRAPPER),)
export DESIGN_NAME        = btp_$(BTP_UNIT)
export DESIGN_NICKNAME    = btp_$(BTP_BUILD)_$(BTP_UNIT)
else
export DESIGN_NAME        = btp_pnr_$(BTP_UNIT)
export DESIGN_NICKNAME    = btp_$(BTP_BUILD)_$(BTP_UNIT)
endif
export VERILOG_FILES      = $(BTP_RTL_FILES) $(BTP_WRAPPER)
export VERILOG_DEFINES    = -D BTP_ASAP7 $(if $(filter small,$(BTP_BUILD)),-D BTP_SMALL)
export SDC_FILE           = $(BTP_ROOT)/syn/constraint.sdc
export BTP_BUDGETS       ?= $(BTP_ROOT)/syn/btp_budgets.tsv

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
BTP_MACROS = fakeram_512x8 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39

export ADDITIONAL_LEFS    = $(foreach macro,$(BTP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(BTP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan, placement and repair
# -----------------------------------------------------------------------------
# The first detailed-routing pass left 5,501 violations in the framer (25 %
# utilization) and 5,696 in the FIR feed (15 %), about 75 % of them on M2 and
# most of those end-of-line keep-outs, while global route used 13 and 14 % of
# the tracks with no overflow, so the fault lies in the access to the cell
# pins. Every cell of these units is padded by a site on each side, which cut
# the framer's first-pass count to 4,862 only.
#
# Mapped to their cells, the 892 violations left after the framer's second
# pass sit on the wide AND-OR cells (AO221x1 on 84 % of its instances, AO221x2
# 46 %, AO222x2 36 %, AO32x1 24 %, AO33x2 all five) and XOR2x1 (28 %), against
# 1 to 4 % on the other cells (make -C syn drc-places-framer). These cells
# are therefore kept out of synthesis and repair in the units that did not
# route. The platform assigns its own list after this file is read, so the
# list is given whole here, the platform's entries first.
ifneq ($(filter framer fir_feed readout history peak,$(BTP_UNIT)),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* \
                                 AO221x*_ASAP7* AO222x*_ASAP7* AO32x*_ASAP7* AO33x*_ASAP7* \
                                 XOR2x1_ASAP7*
endif
ifeq ($(BTP_UNIT),framer)
export CORE_UTILIZATION        ?= 30
export PLACE_DENSITY           ?= 0.45
endif
# Wire repeaters between the lookup macros of peak, and a write-data flop
# between the history macros, found no free site in 2 um channels, so their
# macros get wider halos on a larger die
ifneq ($(filter peak history,$(BTP_UNIT)),)
export CORE_UTILIZATION        ?= 30
export MACRO_PLACE_HALO         = 5 5
endif
# The APB slave takes the 64 tile read words, so its die is sized for 2,764
# pins (265 um of perimeter at two tracks per pin) rather than for its cells
ifeq ($(BTP_UNIT),ctrl_apb)
export DIE_AREA                 = 0 0 80 80
export CORE_AREA                = 1.08 1.08 78.92 78.92
# The FIR feed takes the coefficients of both banks of every channel, so its
# die is sized for its pins in the same way. It is laid out at the small
# build's size (3,384 pins on a 90 um die), because the large feed (12,738
# pins, over 40,000 cells) did not converge in global placement.
else ifeq ($(BTP_UNIT)-$(BTP_BUILD),fir_feed-small)
export DIE_AREA                 = 0 0 90 90
export CORE_AREA                = 1.08 1.08 88.92 88.92
else ifeq ($(BTP_UNIT),fir_feed)
export DIE_AREA                 = 0 0 360 360
export CORE_AREA                = 1.08 1.08 358.92 358.92
export GPL_TIMING_DRIVEN        = 0
else
export CORE_UTILIZATION        ?= 40
endif
export PLACE_DENSITY           ?= 0.55

# In the units with macros, the wire from each gate to its macro clock pin and
# the paths from the ports into the gate enables change most from placement to
# global route, so timing is repaired again after global routing there. A hold
# margin of 150 ps from clock-tree synthesis on, to cover the later macro
# clocks, ran into the resizer's limit on buffer count.
ifneq ($(filter peak history readout,$(BTP_UNIT)),)
export SKIP_INCREMENTAL_REPAIR  = 0
endif

# The readout's derandomizer latches lost 20 ps of hold from global route to
# the routed netlist, so the readout is repaired to 40 ps
ifeq ($(BTP_UNIT),readout)
export HOLD_SLACK_MARGIN       ?= 40
endif
# Peak's spy-energy output flops lost 47 ps of hold to the reference flop from
# global route to the routed netlist, so peak is repaired to 70 ps
ifeq ($(BTP_UNIT),peak)
export HOLD_SLACK_MARGIN       ?= 70
endif

# Hold is repaired to 20 ps of margin, so the fast corner keeps positive slack
# after extraction. Repair after global routing is skipped because it can end
# detailed routing in DRT-9419 after a badly missed clock, except in the units
# with macros above. Both corners are timed again on the routed netlist.
export HOLD_SLACK_MARGIN       ?= 20
export SKIP_INCREMENTAL_REPAIR ?= 1
