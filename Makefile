# =============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis
# =============================================================================

BUILDS      ?= large small
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
SEED        ?= 1
PYTHON      ?= python3
SIM_CFLAGS  ?= -O1

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

RTL_LIST_large := rtl/btp_large.f
RTL_LIST_small := rtl/btp_small.f
SVA_LIST       := rtl/btp_sva.f
TB_LIST        := dv/tb/btp_tb.f
FIR_TB_LIST    := dv/fir_tb/btp_fir_tb.f
READOUT_TB_LIST := dv/readout_tb/btp_readout_tb.f

VERILATOR_SIM_FLAGS := --binary --timing --assert -j 4 -Wno-fatal \
                       --x-initial unique --x-assign unique \
                       -O2 --output-split 20000 -CFLAGS $(SIM_CFLAGS)

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all ci lint elab binaries test test-one test-asap7 netlist-test vectors mutants mutants-draw synth power readout-rate test-raw-load clean

all: lint elab test

ci: lint elab test mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

# slang waiver: useless-cast, because width casts of build constants are needed
# in the other build, where the widths differ.
lint-%:
	$(VERILATOR) --lint-only -Wall --top-module btp_top -f $(RTL_LIST_$*)
	$(VERILATOR) --lint-only -Wall --top-module btp_top -f $(RTL_LIST_$*) -f $(SVA_LIST)
	$(SLANG) --top btp_top -f $(RTL_LIST_$*) -f $(SVA_LIST) -Wextra -Wno-useless-cast -Werror

# -----------------------------------------------------------------------------
# Elaboration in Yosys
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/$*
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/$*/elab.log \
	  -p 'read_slang --keep-hierarchy -f $(RTL_LIST_$*) --top btp_top; script syn/btp_elab.ys'

# -----------------------------------------------------------------------------
# Simulation builds
# -----------------------------------------------------------------------------
$(BUILD_DIR)/%/obj/Vbtp_tb: $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module btp_tb -Idv/tests/cases \
	  -f $(RTL_LIST_$*) -f $(SVA_LIST) -f $(TB_LIST) \
	  --Mdir $(BUILD_DIR)/$*/obj -o Vbtp_tb > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/$*/build.log; exit 1)

$(BUILD_DIR)/%/fir_obj/Vbtp_fir_tb: $(shell find rtl dv -name '*.sv' -o -name '*.f')
	@mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module btp_fir_tb \
	  -f $(RTL_LIST_$*) rtl/sva/btp_fir_checker.sv -f $(FIR_TB_LIST) \
	  --Mdir $(BUILD_DIR)/$*/fir_obj -o Vbtp_fir_tb > $(BUILD_DIR)/$*/fir_build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/$*/fir_build.log; exit 1)

$(BUILD_DIR)/%/readout_obj/Vbtp_readout_tb: $(shell find rtl dv -name '*.sv' -o -name '*.f')
	@mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module btp_readout_tb \
	  -f $(RTL_LIST_$*) rtl/sva/btp_readout_checker.sv -f $(READOUT_TB_LIST) \
	  --Mdir $(BUILD_DIR)/$*/readout_obj -o Vbtp_readout_tb > $(BUILD_DIR)/$*/readout_build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/$*/readout_build.log; exit 1)

vectors: $(addprefix vectors-,$(BUILDS))

vectors-%:
	@mkdir -p $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py fir --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py chain --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py pulses --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_BINARIES = $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/obj/Vbtp_tb \
                  $(BUILD_DIR)/$(b)/fir_obj/Vbtp_fir_tb $(BUILD_DIR)/$(b)/readout_obj/Vbtp_readout_tb)

binaries: $(UNIT_BINARIES)

test: vectors $(UNIT_BINARIES)
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILDS) --build-dir $(BUILD_DIR) \
	  --seed $(SEED) --jobs $(JOBS)

# One test of one build, used by the mutant runner
TEST  ?= smoke
BUILD ?= large
TEST_BINARY = $(if $(filter fir_unit,$(TEST)),fir_obj/Vbtp_fir_tb,$(if $(filter readout_unit,$(TEST)),readout_obj/Vbtp_readout_tb,obj/Vbtp_tb))

test-one:
	@$(MAKE) -s $(BUILD_DIR)/$(BUILD)/$(TEST_BINARY) || (echo "BUILD FAILED"; exit 2)
	@$(MAKE) -s vectors-$(BUILD)
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILD) --build-dir $(BUILD_DIR) \
	  --seed $(SEED) --jobs 1 --strict --only $(TEST)

# Accept-rate figure of the readout: 20,000 accepts, mean spacing 60 crossings
readout-rate: $(BUILD_DIR)/large/readout_obj/Vbtp_readout_tb
	$(BUILD_DIR)/large/readout_obj/Vbtp_readout_tb +seed=$(SEED) +rate \
	  > $(BUILD_DIR)/large/readout_rate.log
	grep -E "^OVERFLOW" $(BUILD_DIR)/large/readout_rate.log
	grep -q "^TEST PASSED readout_unit" $(BUILD_DIR)/large/readout_rate.log

# Full overflow-rate run of the raw path
RAW_LOAD_ACCEPTS ?= 20000

test-raw-load: $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/obj/Vbtp_tb)
	@for b in $(BUILDS); do \
	  mkdir -p $(BUILD_DIR)/$$b/logs; \
	  $(BUILD_DIR)/$$b/obj/Vbtp_tb +test=raw_load +seed=$(SEED) \
	    +raw_load_accepts=$(RAW_LOAD_ACCEPTS) > $(BUILD_DIR)/$$b/logs/raw_load_full.log 2>&1; \
	  status=$$?; \
	  grep -E '^(OVERFLOW|EVENTS|TEST) ' $(BUILD_DIR)/$$b/logs/raw_load_full.log | sed "s/^/$$b /"; \
	  [ $$status -eq 0 ] || exit 1; \
	done

# -----------------------------------------------------------------------------
# RTL with the ASAP7 macros and clock gates
# -----------------------------------------------------------------------------
ASAP7_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
MACRO_LIST   := dv/macros/btp_macros.f
ASAP7_TESTS  ?= smoke raw_freeze

$(BUILD_DIR)/asap7/%/obj/Vbtp_tb: $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)
	@mkdir -p $(BUILD_DIR)/asap7/$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-SPECIFYIGN +define+BTP_ASAP7 --top-module btp_tb \
	  -Idv/tests/cases -f $(RTL_LIST_$*) -f $(SVA_LIST) -f $(MACRO_LIST) -f $(TB_LIST) \
	  -v $(ASAP7_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v -v $(ASAP7_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  --Mdir $(BUILD_DIR)/asap7/$*/obj -o Vbtp_tb > $(BUILD_DIR)/asap7/$*/build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/asap7/$*/build.log; exit 1)

test-asap7: $(foreach b,$(BUILDS),$(BUILD_DIR)/asap7/$(b)/obj/Vbtp_tb) $(addprefix vectors-,$(BUILDS))
	@for b in $(BUILDS); do mkdir -p $(BUILD_DIR)/asap7/$$b; rm -rf $(BUILD_DIR)/asap7/$$b/vectors; cp -r $(BUILD_DIR)/$$b/vectors $(BUILD_DIR)/asap7/$$b/; done
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILDS) --build-dir $(BUILD_DIR)/asap7 \
	  --seed $(SEED) --jobs $(JOBS) --strict --only $(ASAP7_TESTS)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= ingress fir peak framer control history readout

mutants:
	$(PYTHON) dv/scripts/btp_mutants.py run --table dv/mutants.tsv \
	  --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS)

# Tests run against each unit's mutants, and the units and count of a new draw
MUTANT_TESTS ?= ingress=masks+random+consecutive fir=fir_unit+consecutive+numpy \
                peak=flat_top+numpy+masks+small_sat framer=lanes+consecutive+raw_lanes+flags \
                control=apb+errors+bcr+resync+tmr+bank_swap+resets \
                history=raw_freeze+raw_masks+raw_basic readout=readout_unit+raw_basic+raw_queue
DRAW_UNITS   ?= ingress fir peak framer control history readout
DRAW_COUNT   ?= 30

mutants-draw:
	$(PYTHON) dv/scripts/btp_mutants.py draw --table dv/mutants.tsv --count $(DRAW_COUNT) \
	  --units $(DRAW_UNITS) --tests $(MUTANT_TESTS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth

# -----------------------------------------------------------------------------
# Gate-level simulation of a synthesized build
# -----------------------------------------------------------------------------
# The netlist runs the testbench without bound checkers, on the platform cell
# models and the macro models. The flop models come first and replace the UDP
# flops of the SEQ library, so that a test can write a flop's state.
NETLIST_BUILD ?= large
NETLIST       = $(BUILD_DIR)/syn/$(NETLIST_BUILD)/results/asap7/btp_$(NETLIST_BUILD)/base/1_2_yosys.v
NETLIST_DIR   = $(BUILD_DIR)/netlist/$(NETLIST_BUILD)
NETLIST_JOBS ?= 3
NETLIST_CELLS = dv/netlist/DFFHQx4_ASAP7_75t_R.v $(ASAP7_CELLS)/dff.v $(ASAP7_CELLS)/empty.v \
                $(addprefix -v ,$(wildcard $(ASAP7_CELLS)/*RVT*.v))
NETLIST_FLAGS = --binary --timing -j $(NETLIST_JOBS) -Wno-fatal -Wno-lint -Wno-style \
                -Wno-SPECIFYIGN -Wno-MODDUP --x-initial unique --x-assign unique \
                --trace-saif --trace-underscore --preproc-token-limit 1000000 --output-split 20000 -CFLAGS -O1 \
                +define+BTP_ASAP7 +define+BTP_NETLIST +define+BTP_TRACE \
                $(if $(filter small,$(NETLIST_BUILD)),+define+BTP_SMALL)

$(NETLIST_DIR)/obj/Vbtp_tb: $(NETLIST) $(shell find dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)
	@mkdir -p $(NETLIST_DIR)
	$(VERILATOR) $(NETLIST_FLAGS) --top-module btp_tb -Idv/tests/cases dv/netlist/btp_netlist.vlt \
	  rtl/btp_pkg.sv $(NETLIST) $(NETLIST_CELLS) -f $(MACRO_LIST) -f $(TB_LIST) \
	  --Mdir $(NETLIST_DIR)/obj -o Vbtp_tb > $(NETLIST_DIR)/build.log 2>&1 \
	  || (tail -n 40 $(NETLIST_DIR)/build.log; exit 1)

NETLIST_RUN = $(NETLIST_DIR)/obj/Vbtp_tb +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

netlist-test: $(NETLIST_DIR)/obj/Vbtp_tb
	@for t in smoke tmr; do \
	  $(NETLIST_RUN) +test=$$t > $(NETLIST_DIR)/$$t.log 2>&1; \
	  grep -E "^TEST (PASSED|FAILED)" $(NETLIST_DIR)/$$t.log || echo "TEST FAILED $$t: no verdict"; \
	done
	@! grep -L "^TEST PASSED" $(NETLIST_DIR)/smoke.log $(NETLIST_DIR)/tmr.log | grep -q .

# Activity of the power test on the netlist, then OpenSTA on the same netlist.
# Verilator's SAIF counts toggles from $dumpvars to the end of the run but
# gives the whole run as its duration, so both absolute figures are scaled
# down by the same factor and their ratio is not changed.
POWER_DIR = $(BUILD_DIR)/syn/$(NETLIST_BUILD)/power

power: $(NETLIST_DIR)/obj/Vbtp_tb
	@mkdir -p $(POWER_DIR)
	$(NETLIST_RUN) +test=power +vcd=$(POWER_DIR)/enabled.saif > $(POWER_DIR)/enabled.log 2>&1
	grep -q "^TEST PASSED power" $(POWER_DIR)/enabled.log
	$(NETLIST_RUN) +test=power +power_masked +vcd=$(POWER_DIR)/masked.saif > $(POWER_DIR)/masked.log 2>&1
	grep -q "^TEST PASSED power" $(POWER_DIR)/masked.log
	$(MAKE) -C syn power BTP_BUILD=$(NETLIST_BUILD)

clean:
	rm -rf $(BUILD_DIR)
