# =============================================================================
# Makefile : lint, elaboration, tests, coverage, mutants and synthesis
# =============================================================================

BUILDS         ?= large small
BUILD_DIR      ?= build
JOBS           ?= $(shell nproc)
SEED           ?= 1
PYTHON         ?= python3
SIM_CFLAGS     ?= -O1
VERILATOR_JOBS ?= 4
SIM_BUILD_JOBS ?= 3
COVERAGE       ?= 0

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

RTL_LIST_large  := rtl/btp_large.f
RTL_LIST_small  := rtl/btp_small.f
SVA_LIST        := rtl/btp_sva.f
TB_LIST         := dv/tb/btp_tb.f
FIR_TB_LIST     := dv/fir_tb/btp_fir_tb.f
READOUT_TB_LIST := dv/readout_tb/btp_readout_tb.f
SIM_SOURCES     := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f')

# SIM_CFLAGS goes to the run-time code only. The initialisation code, which
# holds one call per coverage point, stays at -O0 because GCC takes many
# minutes over it at -O1.
VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) -Wno-fatal \
                       --x-initial unique --x-assign unique \
                       -O2 --output-split 20000 -MAKEFLAGS OPT_FAST=$(SIM_CFLAGS)
COVERAGE_FLAGS      := --coverage-line --coverage-user dv/tb/btp_coverage.vlt

# Coverage builds live beside the plain ones, under a cov_ prefix
SIM_PREFIX := $(if $(filter 1,$(COVERAGE)),cov_,)

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all ci lint elab binaries vectors test test-one coverage coverage-report \
        formal mutants mutants-draw synth power pnr netlist-x readout-rate test-raw-load clean

all: lint elab test

# Every step runs even after a failure, and the times go to ci_times.txt. The
# suite runs once, on the coverage builds, and gives both the test results and
# the coverage data.
CI_STEPS ?= lint elab test coverage formal mutants
CI_MAKE_test     := test COVERAGE=1
CI_MAKE_coverage := coverage-report

ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/ci_times.txt
	@status=0; \
	for step in $(CI_STEPS); do \
	  case $$step in \
	    test) goals="$(CI_MAKE_test)" ;; \
	    coverage) goals="$(CI_MAKE_coverage)" ;; \
	    *) goals=$$step ;; \
	  esac; \
	  echo "=== $$step: make $$goals"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$goals; then result=passed; else result=FAILED; status=1; fi; \
	  printf '%-10s %-7s %6d s\n' $$step $$result $$(( $$(date +%s) - start )) \
	    >> $(BUILD_DIR)/ci_times.txt; \
	done; \
	echo; echo "=== CI summary"; cat $(BUILD_DIR)/ci_times.txt; \
	exit $$status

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
# $(1) is the object directory prefix and $(2) the extra Verilator flags
define sim_rules
$$(BUILD_DIR)/%/$(1)obj/Vbtp_tb: $$(SIM_SOURCES)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) --top-module btp_tb -Idv/tests/cases \
	  -f $$(RTL_LIST_$$*) -f $$(SVA_LIST) -f $$(TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)obj -o Vbtp_tb > $$(BUILD_DIR)/$$*/$(1)build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)build.log; exit 1)

$$(BUILD_DIR)/%/$(1)fir_obj/Vbtp_fir_tb: $$(SIM_SOURCES)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) --top-module btp_fir_tb \
	  -f $$(RTL_LIST_$$*) rtl/sva/btp_fir_checker.sv -f $$(FIR_TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)fir_obj -o Vbtp_fir_tb > $$(BUILD_DIR)/$$*/$(1)fir_build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)fir_build.log; exit 1)

$$(BUILD_DIR)/%/$(1)readout_obj/Vbtp_readout_tb: $$(SIM_SOURCES)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) --top-module btp_readout_tb \
	  -f $$(RTL_LIST_$$*) rtl/sva/btp_readout_checker.sv -f $$(READOUT_TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)readout_obj -o Vbtp_readout_tb \
	  > $$(BUILD_DIR)/$$*/$(1)readout_build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)readout_build.log; exit 1)
endef

$(eval $(call sim_rules,,))
$(eval $(call sim_rules,cov_,$(COVERAGE_FLAGS)))

vectors: $(addprefix vectors-,$(BUILDS))

vectors-%:
	@mkdir -p $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py fir --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py chain --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors
	$(PYTHON) dv/scripts/btp_vectors.py pulses --build $* --seed $(SEED) --out $(BUILD_DIR)/$*/vectors

# -----------------------------------------------------------------------------
# Tests and coverage
# -----------------------------------------------------------------------------
SIM_BINARIES = $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/$(SIM_PREFIX)obj/Vbtp_tb \
                 $(BUILD_DIR)/$(b)/$(SIM_PREFIX)fir_obj/Vbtp_fir_tb \
                 $(BUILD_DIR)/$(b)/$(SIM_PREFIX)readout_obj/Vbtp_readout_tb)

binaries: $(SIM_BINARIES)

# With COVERAGE=1 the suite runs on the coverage builds and keeps one data
# file per test. The binaries are built side by side first.
test: vectors
	@$(MAKE) --no-print-directory -j $(SIM_BUILD_JOBS) binaries
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILDS) --build-dir $(BUILD_DIR) \
	  --seed $(SEED) --jobs $(JOBS) $(if $(SIM_PREFIX),--coverage)

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) dv/scripts/btp_coverage.py --builds $(BUILDS) --build-dir $(BUILD_DIR)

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
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_JOBS ?= 2

formal:
	$(PYTHON) dv/formal/btp_formal.py --build-dir $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth

# Layout unit by unit, outside CI
pnr:
	$(MAKE) -C syn pnr

# Synthesized netlist in Icarus, every flop unknown until the resets
NETLIST_BUILD ?= large
NETLIST_DIR    = $(BUILD_DIR)/netlist_x/$(NETLIST_BUILD)
NETLIST        = $(BUILD_DIR)/syn/$(NETLIST_BUILD)/results/asap7/btp_$(NETLIST_BUILD)/base/1_2_yosys.v
CELL_MODELS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

$(NETLIST):
	$(MAKE) -C syn synth BTP_BUILD=$(NETLIST_BUILD)

netlist-x: $(NETLIST)
	@mkdir -p $(NETLIST_DIR)
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(CELL_MODELS))" || (echo "ASAP7 cell models not found"; exit 1)
	iverilog -g2012 -s btp_netlist_x_tb $(if $(filter small,$(NETLIST_BUILD)),-DBTP_SMALL) \
	  -o $(NETLIST_DIR)/sim.vvp $(CELL_MODELS) syn/netlist/btp_fakeram_models.v $(NETLIST) \
	  syn/netlist/btp_netlist_x_tb.sv > $(NETLIST_DIR)/compile.log 2>&1 \
	  || (tail -n 20 $(NETLIST_DIR)/compile.log; exit 1)
	vvp -n $(NETLIST_DIR)/sim.vvp > $(NETLIST_DIR)/sim.log 2>&1 || (tail -n 20 $(NETLIST_DIR)/sim.log; exit 1)
	@grep -E "^(PASS|FAIL|ERROR)" $(NETLIST_DIR)/sim.log
	@grep -q "^PASS netlist_x" $(NETLIST_DIR)/sim.log

# Activity of the power test on the trace build, then OpenSTA on the netlist
POWER_VCD_DIR = $(BUILD_DIR)/syn/large/power

$(BUILD_DIR)/large_trace/obj/Vbtp_tb: $(SIM_SOURCES)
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
