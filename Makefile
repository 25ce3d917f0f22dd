# =============================================================================
# Makefile : lint, elaboration, tests, coverage, mutants and synthesis
# =============================================================================

BUILDS         ?= large small
BUILD_DIR      ?= build
JOBS           ?= $(shell nproc)
SEED           ?= 1
PYTHON         ?= python3
SIM_CFLAGS     ?= -O1
VERILATOR_JOBS ?= 2
SIM_BUILD_JOBS ?= $(JOBS)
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
SIM_SOURCES     := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

# Verilator writes the C++ and its makefile only, with VERILATOR_JOBS threads.
# The compile runs as a sub-make, so every build takes its slots from the make
# -j that started it, and a make started without -j gives it JOBS slots. Each
# C++ file is compiled on its own, because Verilator otherwise joins them into
# as many units as it has threads.
# SIM_CFLAGS goes to the run-time code only. The initialisation code, which
# holds one call per coverage point, stays at -O0 because GCC takes many
# minutes over it at -O1.
VERILATOR_SIM_FLAGS := --main --exe --timing --assert -j $(VERILATOR_JOBS) -Wno-fatal \
                       --x-initial unique --x-assign unique -O2 --output-split 20000 --output-groups 0
sim_compile = $(sim_cache) $(MAKE) --no-print-directory -C $(1) -f $(2).mk \
              $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS)) OPT_FAST=$(SIM_CFLAGS)
COVERAGE_FLAGS      := --coverage-line --coverage-user dv/tb/btp_coverage.vlt

# Compiler cache and inlining
# Every simulation build goes through one compiler cache, the mutant builds
# included. The modules that dv/mutants.tsv mutates are kept out of line, so a
# mutant build compiles little more than its own module and finds the rest in
# the cache that the test builds filled.
SIM_CACHE  ?= $(abspath $(BUILD_DIR))/ccache
SIM_CONFIG ?= $(abspath $(BUILD_DIR))/btp_mutated.vlt
ifneq ($(shell command -v ccache),)
sim_cache = OBJCACHE=ccache CCACHE_DIR=$(SIM_CACHE) CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1
endif

# Coverage builds live beside the plain ones, under a cov_ prefix
SIM_PREFIX := $(if $(filter 1,$(COVERAGE)),cov_,)

# -----------------------------------------------------------------------------
# Top-level targets
# -----------------------------------------------------------------------------
.PHONY: all ci lint elab binaries vectors test test-one test-asap7 coverage coverage-report \
        formal mutants mutants-draw synth pnr netlist-x netlist-test power power-routed \
        routed-runs readout-rate test-raw-load soak clean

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
$$(BUILD_DIR)/%/$(1)obj/Vbtp_tb: $$(SIM_SOURCES) $$(SIM_CONFIG)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) $$(SIM_CONFIG) --top-module btp_tb -Idv/tests/cases \
	  -f $$(RTL_LIST_$$*) -f $$(SVA_LIST) -f $$(TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)obj -o Vbtp_tb > $$(BUILD_DIR)/$$*/$(1)build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)build.log; exit 1)
	+$$(call sim_compile,$$(BUILD_DIR)/$$*/$(1)obj,Vbtp_tb) >> $$(BUILD_DIR)/$$*/$(1)build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)build.log; exit 1)

$$(BUILD_DIR)/%/$(1)fir_obj/Vbtp_fir_tb: $$(SIM_SOURCES) $$(SIM_CONFIG)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) $$(SIM_CONFIG) --top-module btp_fir_tb \
	  -f $$(RTL_LIST_$$*) rtl/sva/btp_fir_checker.sv -f $$(FIR_TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)fir_obj -o Vbtp_fir_tb > $$(BUILD_DIR)/$$*/$(1)fir_build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)fir_build.log; exit 1)
	+$$(call sim_compile,$$(BUILD_DIR)/$$*/$(1)fir_obj,Vbtp_fir_tb) \
	  >> $$(BUILD_DIR)/$$*/$(1)fir_build.log 2>&1 || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)fir_build.log; exit 1)

$$(BUILD_DIR)/%/$(1)readout_obj/Vbtp_readout_tb: $$(SIM_SOURCES) $$(SIM_CONFIG)
	@mkdir -p $$(BUILD_DIR)/$$*
	$$(VERILATOR) $$(VERILATOR_SIM_FLAGS) $(2) $$(SIM_CONFIG) --top-module btp_readout_tb \
	  -f $$(RTL_LIST_$$*) rtl/sva/btp_readout_checker.sv -f $$(READOUT_TB_LIST) \
	  --Mdir $$(BUILD_DIR)/$$*/$(1)readout_obj -o Vbtp_readout_tb \
	  > $$(BUILD_DIR)/$$*/$(1)readout_build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)readout_build.log; exit 1)
	+$$(call sim_compile,$$(BUILD_DIR)/$$*/$(1)readout_obj,Vbtp_readout_tb) \
	  >> $$(BUILD_DIR)/$$*/$(1)readout_build.log 2>&1 \
	  || (tail -n 40 $$(BUILD_DIR)/$$*/$(1)readout_build.log; exit 1)
endef

$(eval $(call sim_rules,,))
$(eval $(call sim_rules,cov_,$(COVERAGE_FLAGS)))

$(SIM_CONFIG): dv/mutants.tsv dv/scripts/btp_mutants.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/scripts/btp_mutants.py config --table dv/mutants.tsv --units $(MUTANT_UNITS) --out $@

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
# file per test. The binaries and vectors are made side by side first, the
# large top-level testbench first because its build is the longest.
test:
	@$(MAKE) --no-print-directory -j $(SIM_BUILD_JOBS) binaries vectors
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILDS) --build-dir $(BUILD_DIR) \
	  --seed $(SEED) --jobs $(JOBS) $(if $(SIM_PREFIX),--coverage)

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) dv/scripts/btp_coverage.py --builds $(BUILDS) --build-dir $(BUILD_DIR)

# One test of one build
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

# Randomized soak of the raw path, many seeds, outside CI. Each seed gets its
# verdict and each build a summary line. A seed listed as a known failure
# still counts as failed.
SOAK_SEEDS    ?= 1 2 3 4 5 6 7 8
SOAK_XINGS    ?= 20000
SOAK_BUILDS   ?= $(BUILDS)
SOAK_PLUSARGS ?=
SOAK_WALL_S   ?= 3600

soak: $(foreach b,$(SOAK_BUILDS),$(BUILD_DIR)/$(b)/obj/Vbtp_tb)
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(SOAK_BUILDS) --build-dir $(BUILD_DIR) \
	  --seed $(SEED) --jobs $(JOBS) --strict --only soak --seeds $(strip $(SOAK_SEEDS)) \
	  --plusargs soak_xings=$(SOAK_XINGS) $(SOAK_PLUSARGS) --wall-limit $(SOAK_WALL_S)

# -----------------------------------------------------------------------------
# RTL with the ASAP7 macros and clock gates
# -----------------------------------------------------------------------------
ASAP7_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
MACRO_LIST   := dv/macros/btp_macros.f
ASAP7_TESTS  ?= smoke raw_freeze playback numpy

$(BUILD_DIR)/asap7/%/obj/Vbtp_tb: $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)
	@mkdir -p $(BUILD_DIR)/asap7/$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-SPECIFYIGN +define+BTP_ASAP7 --top-module btp_tb \
	  -Idv/tests/cases -f $(RTL_LIST_$*) -f $(SVA_LIST) -f $(MACRO_LIST) -f $(TB_LIST) \
	  -v $(ASAP7_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v -v $(ASAP7_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  --Mdir $(BUILD_DIR)/asap7/$*/obj -o Vbtp_tb > $(BUILD_DIR)/asap7/$*/build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/asap7/$*/build.log; exit 1)
	+$(call sim_compile,$(BUILD_DIR)/asap7/$*/obj,Vbtp_tb) >> $(BUILD_DIR)/asap7/$*/build.log 2>&1 \
	  || (tail -n 40 $(BUILD_DIR)/asap7/$*/build.log; exit 1)

test-asap7: $(foreach b,$(BUILDS),$(BUILD_DIR)/asap7/$(b)/obj/Vbtp_tb) $(addprefix vectors-,$(BUILDS))
	@for b in $(BUILDS); do mkdir -p $(BUILD_DIR)/asap7/$$b; rm -rf $(BUILD_DIR)/asap7/$$b/vectors; cp -r $(BUILD_DIR)/$$b/vectors $(BUILD_DIR)/asap7/$$b/; done
	$(PYTHON) dv/scripts/btp_run_tests.py --builds $(BUILDS) --build-dir $(BUILD_DIR)/asap7 \
	  --seed $(SEED) --jobs $(JOBS) --strict --only $(ASAP7_TESTS)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= ingress fir peak framer control history readout

# At most MUTANT_LARGE_BUILDS builds of the large top-level testbench at once
MUTANT_LARGE_BUILDS ?= 1

mutants:
	$(PYTHON) dv/scripts/btp_mutants.py run --table dv/mutants.tsv \
	  --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS) \
	  --seed $(SEED) --large-builds $(MUTANT_LARGE_BUILDS) --results $(BUILD_DIR) --cache $(SIM_CACHE)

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
NETLIST_X_BUILD ?= large
NETLIST_X_DIR    = $(BUILD_DIR)/netlist_x/$(NETLIST_X_BUILD)
NETLIST_X      = $(BUILD_DIR)/syn/$(NETLIST_X_BUILD)/results/asap7/btp_$(NETLIST_X_BUILD)/base/1_2_yosys.v
CELL_MODELS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# Macro models without their backdoor package, which Icarus cannot compile
ICARUS_MACROS  = $(filter-out %_pkg.sv,$(shell cat $(MACRO_LIST)))

$(NETLIST_X):
	$(MAKE) -C syn synth BTP_BUILD=$(NETLIST_X_BUILD)

netlist-x: $(NETLIST_X)
	@mkdir -p $(NETLIST_X_DIR)
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(CELL_MODELS))" || (echo "ASAP7 cell models not found"; exit 1)
	iverilog -g2012 -s btp_netlist_x_tb $(if $(filter small,$(NETLIST_X_BUILD)),-DBTP_SMALL) \
	  -I syn/netlist -o $(NETLIST_X_DIR)/sim.vvp $(CELL_MODELS) $(ICARUS_MACROS) $(NETLIST_X) \
	  syn/netlist/btp_netlist_x_tb.sv > $(NETLIST_X_DIR)/compile.log 2>&1 \
	  || (tail -n 20 $(NETLIST_X_DIR)/compile.log; exit 1)
	vvp -n $(NETLIST_X_DIR)/sim.vvp > $(NETLIST_X_DIR)/sim.log 2>&1 || (tail -n 20 $(NETLIST_X_DIR)/sim.log; exit 1)
	@grep -E "^(PASS|FAIL|ERROR)" $(NETLIST_X_DIR)/sim.log
	@grep -q "^PASS netlist_x" $(NETLIST_X_DIR)/sim.log
	$(PYTHON) syn/btp_macro_edges.py --log $(NETLIST_X_DIR)/sim.log --netlist $(NETLIST_X)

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
# Memory limit of each build process, so that a build too large for the
# machine stops alone instead of waking the out-of-memory killer
NETLIST_MEMORY_GB ?= 12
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
	ulimit -v $$(( $(NETLIST_MEMORY_GB) * 1024 * 1024 )); \
	/usr/bin/time -v -o $(NETLIST_DIR)/build_time.log \
	  $(VERILATOR) $(NETLIST_FLAGS) --top-module btp_tb -Idv/tests/cases dv/netlist/btp_netlist.vlt \
	  rtl/btp_pkg.sv $(NETLIST) $(NETLIST_CELLS) -f $(MACRO_LIST) -f $(TB_LIST) \
	  --Mdir $(NETLIST_DIR)/obj -o Vbtp_tb > $(NETLIST_DIR)/build.log 2>&1 \
	  || (tail -n 40 $(NETLIST_DIR)/build.log; exit 1)
	@grep -E "Elapsed|Maximum resident" $(NETLIST_DIR)/build_time.log

NETLIST_RUN = $(NETLIST_DIR)/obj/Vbtp_tb +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

netlist-test: $(NETLIST_DIR)/obj/Vbtp_tb
	@for t in smoke tmr; do \
	  $(NETLIST_RUN) +test=$$t > $(NETLIST_DIR)/$$t.log 2>&1; \
	  grep -E "^TEST (PASSED|FAILED)" $(NETLIST_DIR)/$$t.log || echo "TEST FAILED $$t: no verdict"; \
	done
	@! grep -L "^TEST PASSED" $(NETLIST_DIR)/smoke.log $(NETLIST_DIR)/tmr.log | grep -q .

# Power: the RTL power test on the macro models records every port in every
# cycle, once for each mask of POWER_RUNS. Icarus replays each recording on the
# synthesized netlist, compares every output in every cycle after reset and
# dumps the activity of the test's window, which OpenSTA then reads. The
# netlist of the large build is too big for a Verilator model on these
# machines, and Icarus runs it in a few hundred megabytes.
POWER_RUNS   = enabled masked scattered
POWER_DIR    = $(BUILD_DIR)/syn/$(NETLIST_BUILD)/power
POWER_RTL    = $(BUILD_DIR)/asap7/$(NETLIST_BUILD)/obj/Vbtp_tb
POWER_VECTORS = $(BUILD_DIR)/$(NETLIST_BUILD)/vectors

# Replay cells: the flop of the SEQ library under a new name, wrapped with a
# clock-to-Q delay, so that gated macros and flops sample before any data change
SEQ_MODEL    = $(filter %SEQ_RVT_TT_220101.v,$(CELL_MODELS))
REPLAY_SEQ   = $(POWER_DIR)/btp_replay_seq.v
REPLAY_CELLS = $(filter-out $(SEQ_MODEL),$(CELL_MODELS)) $(REPLAY_SEQ) syn/netlist/btp_replay_flop.v

$(REPLAY_SEQ):
	@test -n "$(SEQ_MODEL)" || (echo "ASAP7 cell models not found"; exit 1)
	@mkdir -p $(POWER_DIR)
	sed 's/^module DFFHQx4_ASAP7_75t_R /module DFFHQx4_ASAP7_75t_R_core /' $(SEQ_MODEL) > $@.part
	grep -q "^module DFFHQx4_ASAP7_75t_R_core " $@.part
	mv $@.part $@

$(POWER_DIR)/%.vcd: $(POWER_RTL) $(NETLIST) $(REPLAY_SEQ) syn/netlist/btp_replay_flop.v \
                    $(ICARUS_MACROS) syn/netlist/btp_power_replay_tb.sv syn/netlist/btp_netlist_ports.svh \
                    syn/btp_replay.py syn/btp_cells.py syn/btp_macro_edges.py syn/btp_vcd_filter.py
	@mkdir -p $(POWER_DIR)/$*
	$(POWER_RTL) +test=power +power_mask=$* +seed=$(SEED) \
	  +vectors=$(POWER_VECTORS) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +record=$(POWER_DIR)/$*.rec > $(POWER_DIR)/$*_rtl.log 2>&1 \
	  || (tail -n 20 $(POWER_DIR)/$*_rtl.log; exit 1)
	grep -q "^TEST PASSED power" $(POWER_DIR)/$*_rtl.log
	$(PYTHON) syn/btp_replay.py --record $(POWER_DIR)/$*.rec --netlist $(NETLIST) --out $(POWER_DIR)/$*
	iverilog -g2012 -s btp_power_replay_tb $(if $(filter small,$(NETLIST_BUILD)),-DBTP_SMALL) \
	  -I $(POWER_DIR)/$* -I syn/netlist -o $(POWER_DIR)/$*/sim.vvp $(REPLAY_CELLS) $(ICARUS_MACROS) $(NETLIST) \
	  syn/netlist/btp_power_replay_tb.sv > $(POWER_DIR)/$*/compile.log 2>&1 \
	  || (tail -n 20 $(POWER_DIR)/$*/compile.log; exit 1)
	vvp -n $(POWER_DIR)/$*/sim.vvp +stimulus=$(POWER_DIR)/$*/stimulus.txt +vcd=$@.part \
	  > $(POWER_DIR)/$*_replay.log 2>&1 || (tail -n 20 $(POWER_DIR)/$*_replay.log; exit 1)
	grep -E "^(PASS|FAIL) replay" $(POWER_DIR)/$*_replay.log
	grep -q "^PASS replay" $(POWER_DIR)/$*_replay.log
	$(PYTHON) syn/btp_macro_edges.py --log $(POWER_DIR)/$*_replay.log --netlist $(NETLIST)
	$(PYTHON) syn/btp_vcd_filter.py --input $@.part --output $@.filtered
	rm $@.part
	mv $@.filtered $@

power: vectors-$(NETLIST_BUILD) $(foreach run,$(POWER_RUNS),$(POWER_DIR)/$(run).vcd)
	$(MAKE) -C syn power BTP_BUILD=$(NETLIST_BUILD) POWER_RUNS="$(POWER_RUNS)"

# -----------------------------------------------------------------------------
# Power of the routed units
# -----------------------------------------------------------------------------
# The power test runs on the RTL with the macro models, as in make power, and
# records the ports of every instance of each unit laid out in PNR_WORK in
# every cycle. Icarus replays each instance's recording on its unit's routed
# netlist, compares every known output bit in every cycle and dumps the
# window, and OpenSTA reads that activity with the unit's netlist and
# parasitics. A unit without a layout, and the glue in the parents, keep the
# figures of make power from ROUTED_SYNTH.
#
# The routed netlists are not put into the testbench build itself. Once every
# unit is laid out that build would hold the whole netlist, whose Verilator
# model does not fit in the memory of these machines, and a build with only
# the seven units laid out so far passed 4.4 GB before it was stopped.
PNR_WORK     ?= $(BUILD_DIR)/pnr
ROUTED_DIR    = $(BUILD_DIR)/routed
ROUTED_SYNTH ?= $(BUILD_DIR)/syn/large/power
ROUTED_JOBS  ?= 3
ROUTED_RTL    = $(ROUTED_DIR)/obj/Vbtp_tb
ROUTED_SEQ    = $(ROUTED_DIR)/btp_replay_seq.v
ROUTED_CELLS  = $(filter-out $(SEQ_MODEL),$(CELL_MODELS)) $(ROUTED_SEQ) syn/netlist/btp_replay_flop.v

# The sources are written again on every call, but a file whose text has not
# changed keeps its time, so nothing is built again without a new layout
power-routed: vectors-large
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)
	$(PYTHON) syn/btp_routed.py prepare --pnr $(PNR_WORK) --wrappers syn/pnr --out $(ROUTED_DIR) \
	  --units $$($(MAKE) -s --no-print-directory -C syn pnr-units)
	$(MAKE) --no-print-directory routed-runs
	$(MAKE) -C syn power-routed ROUTED_DIR=$(abspath $(ROUTED_DIR)) ROUTED_SYNTH=$(abspath $(ROUTED_SYNTH)) \
	  POWER_RUNS="$(POWER_RUNS)"

routed-runs: $(foreach run,$(POWER_RUNS),$(ROUTED_DIR)/$(run)/done)

# The RTL build of make power with the port recorder of the routed units
$(ROUTED_RTL): $(ROUTED_DIR)/btp_routed_recorder.sv $(SIM_SOURCES)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-SPECIFYIGN +define+BTP_ASAP7 --top-module btp_tb \
	  -Idv/tests/cases -f $(RTL_LIST_large) -f $(SVA_LIST) -f $(MACRO_LIST) -f $(TB_LIST) \
	  $(ROUTED_DIR)/btp_routed_recorder.sv -v $(ASAP7_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	  -v $(ASAP7_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  --Mdir $(ROUTED_DIR)/obj -o Vbtp_tb > $(ROUTED_DIR)/build.log 2>&1 \
	  || (tail -n 40 $(ROUTED_DIR)/build.log; exit 1)
	+$(sim_cache) $(MAKE) --no-print-directory -C $(ROUTED_DIR)/obj -f Vbtp_tb.mk -j $(ROUTED_JOBS) \
	  OPT_FAST=$(SIM_CFLAGS) >> $(ROUTED_DIR)/build.log 2>&1 || (tail -n 40 $(ROUTED_DIR)/build.log; exit 1)

$(ROUTED_SEQ):
	@test -n "$(SEQ_MODEL)" || (echo "ASAP7 cell models not found"; exit 1)
	@mkdir -p $(ROUTED_DIR)
	sed 's/^module DFFHQx4_ASAP7_75t_R /module DFFHQx4_ASAP7_75t_R_core /' $(SEQ_MODEL) > $@.part
	grep -q "^module DFFHQx4_ASAP7_75t_R_core " $@.part
	mv $@.part $@

$(ROUTED_DIR)/%/done: $(ROUTED_RTL) $(ROUTED_SEQ) $(ROUTED_DIR)/units.tsv \
                      $(wildcard $(ROUTED_DIR)/*/btp_routed_replay_tb.v) syn/btp_routed.py \
                      syn/btp_macro_edges.py syn/netlist/btp_replay_flop.v $(ICARUS_MACROS)
	@rm -rf $(ROUTED_DIR)/$*
	@mkdir -p $(ROUTED_DIR)/$*/record
	$(ROUTED_RTL) +test=power +power_mask=$* +seed=$(SEED) +vectors=$(BUILD_DIR)/large/vectors \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +record=$(ROUTED_DIR)/$*/ports.rec \
	  +routed_record=$(ROUTED_DIR)/$*/record > $(ROUTED_DIR)/$*/rtl.log 2>&1 \
	  || (tail -n 20 $(ROUTED_DIR)/$*/rtl.log; exit 1)
	@grep -E "^(POWER|TEST) " $(ROUTED_DIR)/$*/rtl.log
	@grep -q "^TEST PASSED power" $(ROUTED_DIR)/$*/rtl.log
	$(PYTHON) syn/btp_routed.py replay --manifest $(ROUTED_DIR)/units.tsv --routed $(ROUTED_DIR) \
	  --run $(ROUTED_DIR)/$* --ports $(ROUTED_DIR)/$*/ports.rec --jobs $(ROUTED_JOBS) \
	  --cells $(ROUTED_CELLS) --macros $(ICARUS_MACROS)
	touch $@

clean:
	rm -rf $(BUILD_DIR)
