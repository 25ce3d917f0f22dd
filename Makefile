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
.PHONY: all ci lint elab binaries test test-one vectors mutants mutants-draw synth power readout-rate test-raw-load clean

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
# Mutants
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= ingress fir peak framer control history readout

# At most MUTANT_LARGE_BUILDS builds of the large top-level testbench at once
MUTANT_LARGE_BUILDS ?= 1

mutants:
	$(PYTHON) dv/scripts/btp_mutants.py run --table dv/mutants.tsv \
	  --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS) \
	  --seed $(SEED) --large-builds $(MUTANT_LARGE_BUILDS)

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

# Activity of the power test on the trace build, then OpenSTA on the netlist
POWER_VCD_DIR = $(BUILD_DIR)/syn/large/power

$(BUILD_DIR)/large_trace/obj/Vbtp_tb: $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@mkdir -p $(BUILD_DIR)/large_trace
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --trace +define+BTP_TRACE --top-module btp_tb \
	  -Idv/tests/cases -f $(RTL_LIST_large) -f $(SVA_LIST) -f $(TB_LIST) \
	  --Mdir $(BUILD_DIR)/large_trace/obj -o Vbtp_tb > $(BUILD_DIR)/large_trace/build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/large_trace/build.log; exit 1)

power: $(BUILD_DIR)/large_trace/obj/Vbtp_tb
	@mkdir -p $(POWER_VCD_DIR)
	$(BUILD_DIR)/large_trace/obj/Vbtp_tb +test=power +seed=$(SEED) \
	  +vcd=$(POWER_VCD_DIR)/enabled.vcd > $(POWER_VCD_DIR)/enabled.log
	grep -q "^TEST PASSED power" $(POWER_VCD_DIR)/enabled.log
	$(BUILD_DIR)/large_trace/obj/Vbtp_tb +test=power +seed=$(SEED) +power_masked \
	  +vcd=$(POWER_VCD_DIR)/masked.vcd > $(POWER_VCD_DIR)/masked.log
	grep -q "^TEST PASSED power" $(POWER_VCD_DIR)/masked.log
	$(MAKE) -C syn power

clean:
	rm -rf $(BUILD_DIR)
