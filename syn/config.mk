# =============================================================================
# config.mk : OpenROAD flow configuration for the ASAP7 builds
# =============================================================================

BTP_BUILD ?= large
BTP_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM           = asap7
export DESIGN_NAME        = btp_top
export DESIGN_NICKNAME    = btp_$(BTP_BUILD)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_FILES      = $(addprefix $(BTP_ROOT)/,$(filter-out +%,$(shell cat $(BTP_ROOT)/rtl/btp_$(BTP_BUILD).f)))
export VERILOG_DEFINES    = -D BTP_ASAP7 $(if $(filter small,$(BTP_BUILD)),-D BTP_SMALL)
export SDC_FILE           = $(BTP_ROOT)/syn/constraint.sdc

BTP_MACROS = fakeram_512x8 fakeram7_128x64 fakeram7_2048x39

export ADDITIONAL_LEFS    = $(foreach macro,$(BTP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(BTP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDER_MAP_FILE    :=

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
export SYNTH_HIERARCHICAL = 1
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.55
