# Bariloche-TPG

Bariloche-TPG is a calorimeter trigger-primitive generator for a front-end ASIC.
For every 40 MHz bunch crossing it turns four 12-bit samples per channel into
one calibrated 8-bit transverse energy per channel, at a fixed latency of 33
cycles of its 440 MHz clock, and sends the energies of all channels in one
frame per crossing on each output lane. It keeps a raw history of its input and
returns the raw samples of accepted events in a slot of every frame, beside the
energies. Two builds are made from the same RTL: 64 channels on three 64-bit
lanes, and 16 channels on two 32-bit lanes.

```
              +-------------+   +-------------+   +--------------+   +-------------+
 adc_data --->| btp_ingress |-->| btp_fir_    |-->| btp_peak_    |-->| btp_framer  |---> lane_data
 adc_valid    | pedestal,   |   | array       |   | energy       |   | energy      |     frame_start
 adc_strobe   | select,     |   | 12 (3) time-|   | peak, clip,  |   | store, CRC, |
              | delay, mask,|   | multiplexed |   | scale, LUT   |   | lane modes  |
              | playback    |   | engines     |   +------+-------+   +------^------+
              +------+------+   +-------------+          | spy              | raw slots
                     | raw                               v                  |
              +------------------------------------------------+   +--------+------+
              | btp_history: raw history (256 crossings),      |-->| btp_readout:  |
              | spy history (128 crossings), freeze            |   | 8 events      |
              +------------------------------------------------+   +---------------+
 cmd_* ------>+----------------------------------------------------------------------+
 APB   <----->| btp_control: APB registers, TMR configuration, crossing timer        |
              +----------------------------------------------------------------------+
```

## Features

| Feature | State |
|---|---|
| Pedestal subtraction, phase select, per-channel delay of 0 to 7 crossings, saturation flags, masking with slice-gated input register | Built and tested |
| Playback of up to 32 crossings from the test memory, started by a test pulse or by software, once or looping | Built and tested, see known issues |
| Twelve (three) time-multiplexed 8-tap FIR engines, two coefficient banks with swap at the crossing boundary | Built and tested |
| Three-point peak detector with the asymmetric tie rule, clip, scale shift, banked calibration LUT, saturation override once per saturated run, warm-up | Built and tested |
| Frames with header, energies, raw slot and CRC-16, lane modes filtered, raw-only, constant and PRBS-31 | Built and tested |
| APB register file, triplicated configuration with scrub, crossing timer with resync re-lock at any phase, BCR and misalignment, input and command errors | Built and tested |
| Raw and spy histories with freeze and written-word maps, eight-event derandomizer, raw slots striped over the lanes | Built and tested, see known issues |

## Using the block

The specification of everything seen at the ports and registers is
`doc/interface.rst`. The design description is `doc/design.rst`, the design
review table is `doc/design_review.rst`, and the test plan is
`doc/verification.rst`. Software uses `include/btp_regs.h`. The file lists are
`rtl/btp_large.f` and `rtl/btp_small.f` (the small build defines `BTP_SMALL`),
and `rtl/btp_sva.f` adds the bound checkers. With `BTP_ASAP7` defined, the RAM
wrapper instantiates the ASAP7 fakeram macros, whose simulation models are in
`dv/macros/`.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Python 3 with NumPy and SciPy, ccache for the mutant builds, and for synthesis
and layout the OpenROAD flow scripts with the ASAP7 platform (`FLOW_HOME`) and
Icarus Verilog.

| Command | What it does |
|---|---|
| `make ci` | The CI run: `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`, with the suite run once on the coverage builds |
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers |
| `make elab` | Yosys elaboration of both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | Every top-level test and the FIR and readout unit tests in both builds, with assertions on, from random initial state |
| `make coverage` | The same tests on builds with line and user coverage, then RTL line and branch coverage and the cover points of the test plan |
| `make formal` | SymbiYosys proofs of the readout, framer, FIR schedule and control properties at the small build's sizes |
| `make mutants` | Each one-line RTL fault of `dv/mutants.tsv` against its tests (small build and unit testbenches first), or its eqy proof |
| `make test-raw-load` | The full accept-rate run, 20,000 accepts |
| `make readout-rate` | The same rate on the readout unit testbench |
| `make test-asap7` | `smoke`, `raw_freeze`, `playback` and `numpy` in both builds with `BTP_ASAP7`, on the macro models |
| `make synth` | OpenROAD flow synthesis of the large build for ASAP7 (`BTP_BUILD=small` for the small build), then OpenSTA at the slow and fast corners |
| `make pnr` | Layout unit by unit from one `syn/config.mk` and one `syn/constraint.sdc`, then the routed checks of `syn/btp_pnr_report.py` |
| `make netlist-x` | The synthesized netlist in Icarus from unknown state, checking that every control output is known after reset |
| `make netlist-test` | `smoke` and the TMR upset test on a synthesized netlist (`NETLIST_BUILD=large` or `small`) |
| `make power` | The power test on the synthesized large netlist, masked and enabled, then OpenSTA dynamic power from its activity |

The CI entry point is `.ci/run`. It installs what it needs and runs `make ci`,
which writes the time of each step to `build/ci_times.txt`.

The step times of one `.ci/run` in a clean clone with an empty HOME, limited by
`taskset` to 5 of the machine's 8 cores while other builds shared the machine,
are given in the following table. The run was made before the last testbench
change, while `playback_edges` still failed against the reference model. That
test was listed as a known failure, so it wrote no coverage data and its six
cover points counted as missed, which failed the `coverage` step. The test now
passes in both builds with the model brought to the specification, and a
coverage run of that test alone hit all six cover points in both builds.

| Step | Time on 5 shared cores | Result |
|---|---|---|
| `lint` | 62 s | passed |
| `elab` | 81 s | passed |
| `test` (coverage builds) | 970 s | 68 of 68 runs passed, 2 known failures (`playback_edges`, since fixed) |
| `coverage` | 1 s | failed on the six cover points of `playback_edges`. Lines 97.9 % in both builds, branches 99.3 % (large) and 99.1 % (small) |
| `formal` | 159 s | passed, 17 of 17 tasks |
| `mutants` | 2,349 s | passed: 26 killed, 1 proved equivalent, 2 waived, 1 listed |

Each top-level test runs in a `fork` of its own inside `run_test`, which
Verilator compiles into a C++ function of its own. The largest generated
function is now about 44,000 lines (the `playback_edges` and `playback` tests)
instead of one of 183,000 lines that GCC took about 25 minutes over. The
simulation compiles draw on the job slots of `make -j`, so the test step
follows the number of cores. The whole CI run has not been timed on 2 cores.

## Measured results

The figures below were measured with the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, every frame of every test, both builds | constant, at most 66 cycles | 33 cycles | `make test` |
| Energy against the double-precision NumPy model | within 1 LSB | all exact: 38,400 energies (large), 6,400 (small) | `make test` (`numpy`) |
| FIR outputs against SciPy `lfilter` | exact | all exact: 26,217 outputs (large), 17,463 (small) | `make test` (`fir_unit`) |
| Pulses above 10 counts assigned to the right crossing, 1 LSB rms noise | at least 99 % | 99.90 % (2,090 of 2,092, large), 99.80 % (1,482 of 1,485, small), misses printed | `make test` (`pulses`) |
| Accepts dropped, mean spacing 60 crossings, 8 samples, all energies still checked | below 1 in 1,000 | 0 of 20,000 (large build, before playback was added), 0 of 600 in the CI run of each build | `make test-raw-load`, `make test` (`raw_load`) |
| RTL line and branch coverage, both builds | 90 % each | lines 97.9 % (large and small), branches 99.3 % (large) and 99.1 % (small), no exclusions, in the CI run above | `make coverage` |
| Cover points of the test plan | every point hit | 65 of 65 (large), 60 of 60 (small) | `make coverage` |
| Formal proofs at the small build's sizes | every property proved | 17 of 17 tasks pass: 16 unbounded proofs, 11 by abc pdr and 5 by k-induction (k = 12, 12, 16, 24 and 36), and one cover reached at step 87. The APB limits after a transfer cut by `presetn` are proved in the form that the specification gives for that case (see known issues). The CI run above took 159 s with 2 jobs | `make formal` |
| One-line RTL faults of `dv/mutants.tsv` | killed, proved equivalent or at most two waived | 26 of 30 killed, 1 proved equivalent with eqy, 2 waived as equivalent, 1 listed below | `make mutants` |
| Setup slack before placement, data pins, large build, 440 MHz | not negative | +375.2 ps at the slow corner | `make synth` |
| Hold slack before placement, data pins, large build | not negative | +12.6 ps at the slow corner, -22.3 ps at the fast corner (see known issues) | `make synth` |
| Cells and macros, large build after synthesis | | 559,642 cells and 163 fakeram macros (control 276,247, FIR 136,112, ingress 54,887 with 12 macros, readout 28,224 with 6, peak 25,251 with 128, history 23,896 with 17, framer 14,861) | `make synth` |
| Tests with `BTP_ASAP7`, on the macro models | pass | `smoke`, `raw_freeze` and `playback` pass in both builds, latency 33 cycles. The large `playback` run checked 1,617 frames and 103,488 energies with the test memory on its `fakeram7_256x32` macros. After the small build's test memory moved to `fakeram7_128x64` macros, `smoke` and `playback` pass again in the small build (912 frames, 14,592 energies in `playback`). With the calibration LUT on one `fakeram7_2048x39` macro per bank, all four tests pass in both builds, and `numpy` matched all 38,400 (large) and 6,400 (small) energies exactly | `make test-asap7` |
| Netlist from unknown state in Icarus, large and small builds | every control output known after reset | passes in both builds, 319 cycles checked | `make netlist-x` |
| Gate-level tests, synthesized small netlist, platform cell models | pass | On the netlist of the RTL before playback, `smoke` and `tmr` pass: 79 and 214 crossings, 2,528 and 6,848 energies checked against the model, latency 33 cycles, a mask-copy and a coefficient-copy upset voted out, scrubbed and counted | `make netlist-test NETLIST_BUILD=small` |
| Setup slack before placement, data pins, small build, 440 MHz | not negative | +588.7 ps at the slow corner, hold +12.6 ps at the slow corner and -22.3 ps at the fast corner (the same raw-history path as in the large build) | `make synth BTP_BUILD=small` |
| Cells and macros, small build after synthesis | | 183,091 cells and 63 fakeram macros (control 73,056, FIR 35,336, readout 28,507 with 6 macros, ingress 16,661 with 12, history 15,169 with 13, peak 8,245 with 32, framer 5,953). With its test memory in flops the small build had 309,638 cells | `make synth BTP_BUILD=small` |
| Dynamic power with 48 of 64 channels masked | below 40 % of all enabled | not measured (see known issues) | `make power` |

## Layout

The large build is about 560,000 cells, so the stock OpenROAD flow lays out the
block unit by unit, from one `syn/config.mk` and one `syn/constraint.sdc` at
440 MHz. A unit with interface ports gets a wrapper with flat ports in
`syn/pnr/`. Port delays are taken from the clock at one register of the unit,
because the flops on the other side of the ports sit on the same clock tree.
`make pnr` runs the units of `PNR_UNITS` one after the other (`make -j` runs
several, each flow serial). The units that completed a layout are given in the
following table, with slack in ps at the slow (WC) and fast (BC) corners.

| Unit laid out | Build | Cells | Macros | Unrouted nets | DRC | Setup WC / BC | Hold WC / BC | Make target |
|---|---|---|---|---|---|---|---|---|
| `btp_fir_engine`, one of the twelve engines | large | 8,489 | 0 | 0 | 0 | +1041.3 / +1666.2 | +20.8 / +19.1 | `make pnr PNR_UNIT=fir_engine` |
| `btp_xing_timer`, the crossing timer of control | large | 1,461 | 0 | 0 | 0 | +630.4 / +998.6 | +47.9 / +33.9 | `make pnr PNR_UNIT=xing_timer` |

The other units did not complete a layout. Their best figures are given in the
following table.

| Unit | Build | Cells | Furthest step and best figure |
|---|---|---|---|
| framer | large | 14,864 | Second attempt stopped in the second detailed-routing pass after 3 hours on a loaded machine. Global route estimated +937 ps of setup slack, and the first routing pass left 6,481 violations. That wrapper still tied the header's playback flag to zero, which is now a port. |
| history | large | 24,140, 17 macros | The first attempt failed clock-tree synthesis (hold buffers that could not be placed). With the clock-tree settings now in `syn/config.mk` the next attempt passed it with 3,156 hold buffers, worst hold +17.4 ps at BC (estimated parasitics), and global route gave +19.6 ps of setup slack at WC. Stopped at the start of detailed routing. These runs used the raw history before its read reply moved into `btp_mem_reply`. |
| readout | large | 28,205, 6 macros | Clock-tree synthesis closed hold with 1,351 buffers, global route gave +240.8 ps of setup slack. Stopped at the start of detailed routing. |
| peak | large | 25,111, 128 macros | The first attempt failed at the power grid (the 512x8 macros are narrower than the M5 strap pitch, fixed by `syn/pnr/btp_pdn.tcl`), and the second failed detailed placement with 292 cells between the macros at 40 % utilization. Left out of `PNR_UNITS`. |
| ingress | small | | The first attempt failed on an out-of-date wrapper, since fixed. The second was stopped in synthesis for lack of memory. |
| `btp_status_regs`, `btp_ctrl_windows` | large | 1,024 (windows) | Not started for lack of time. |
| `btp_ctrl_regs` | large | 245,423 | Not laid out: 128 triplicated coefficient registers of 949 cells each, far past one run here. |
| `btp_ctrl_apb` | large | 24,776 | Not laid out: about 11,700 ports, because it reads back the whole voted configuration. |
| FIR array apart from the engines | large | about 34,000 | Not a module of its own. The small build's whole array (35,336 cells) would fit a run but was not started. |

## Known issues

| Issue | Reason |
|---|---|
| Power ratio not measured | `make power` simulates the synthesized large netlist on the power test and reads its SAIF into OpenSTA. The Verilator build of the 560,000-cell netlist needs about 14 GB free, which the shared 24 GB machine never had, so there is no activity and no figure. This is the fourth attempt without a figure. The scripts were checked on a three-cell netlist, where they annotated every net and flop output and failed on a SAIF under the wrong scope. When measured, the figure comes from the synthesized netlist, not a routed one, because the whole large build cannot be routed on these machines. |
| Layout incomplete, `make pnr` fails on its default list | Only `btp_fir_engine` and `btp_xing_timer` completed a layout, and both meet every criterion. Framer, history and readout reached detailed routing and were stopped, peak failed twice, and ingress, the status registers and the memory windows have no result (section Layout). Any RTL change reruns every unit, so a fresh `make pnr` takes many hours. |
| Macro clock skew in the history layout | `btp_sram_sp` has one clock gate per row of macros, and a history row of 7 to 10 macros spreads across the die, so the gated clock reached the macros about 350 ps after the write-data flops and hold failed at BC in clock-tree synthesis. The history run sets tighter clock-tree clusters in `syn/config.mk`, which closed hold before routing. A gate per macro would remove the cause in the RTL. |
| Spy history setup margin | After global route the tightest history path, from `spy_we` through the 240-bit any-nonzero OR of a spy word into its clock-gate enable, had +19.6 ps at WC. It may turn negative once routed. |
| Hold at the fast corner before placement | `make synth` reports -22.3 ps at BC on `u_raw/write_data_q` into the `wd_in` pin of a `fakeram7_2048x39` (clock-to-Q 47.7 ps against a 50 ps macro hold time), in both builds. In the history layout, clock-tree synthesis closed hold into all 663 macro `wd_in` pins (worst +18.1 ps at BC, estimated parasitics), but no routed figure exists. |
| Netlist tests predate playback | `make netlist-test` ran only on the small netlist of the RTL before the test memory, playback and the slice-gated input register. A build of the current small netlist was stopped after 48 minutes at 3.3 GB for lack of memory, and the large netlist build never had the 14 GB it needs. |
| APB outputs not purely registered | `pready`, `pslverr` and `prdata` pass through gating by `presetn` and `rst_n` after their registers, as the specification states, so the chip must time the paths from those two inputs to the APB outputs. |
| CI time on 2 cores not measured | The last CI run took about 60 minutes on 5 cores of a machine shared with other builds, 39 of them in the mutant step. No run on 2 cores or on a quiet 8-core machine was timed after the test sequence was split. |
| Mutant 23 survives | For N = 4 the mutant reads the unused second word of each group, so some data slots leave one frame later with the same content and order. The specification leaves slot readiness free, so no test can kill it, and eqy cannot prove it equivalent because it is not. |
| Formal proofs cut the data paths | The readout proofs leave out the history and the sample data, the framer proofs leave out energy values, and the FIR proofs leave out the sample windows. The 48-crossing copy bound of the large build is checked in simulation only, and the formal bound of 14 crossings assumes no resync. Delivery of every event within 103 crossings is argued from three readout proofs in the small build, not proved as one property, and the large build has no such bound. The APB bounds of the LUT and the histories assume acknowledge times of those memories that no proof checks. |
| Memory transfer behind a request cut by `presetn` is slower | The memory request of a transfer that `presetn` cuts runs to its acknowledge, and the next transfer to that memory waits for it. The specification therefore counts the limit of such a transfer from the second cycle after the cut access ends, not from its first access cycle (interface specification, section Clocks and resets), and refuses a waiting test-memory access if a playback run has started when it can launch. A test-memory access after an APB reset can thus take 5 cycles, and a raw read behind a cut raw read about 21. `make formal` proves the rule (`control apb_restart`, `response_cut` and `test_memory_restart`) with the LUT and the histories assumed to acknowledge within 15 and 14 cycles. The bound checkers `a_apb_ready_in_time` and `a_test_ready_in_time` and the reference model still apply the limit from the first access cycle, and no simulation test reaches this case. |
| LUT backdoor copy misses a write cut by `presetn` | The testbench loads single LUT entries by writing whole words from its own copy of the banks, which takes every APB write to the LUT window that completes. A write whose transfer `presetn` cuts still reaches the RAM but not the copy, so a later backdoor load of an entry in that word would put back the old values of the other three entries. No test loads the LUT through the backdoor after such a write. |
| Macro models flag the first clock edge in `make netlist-x` | Started from unknown state, the netlist's clock-gate latches are unknown at the first clock edge, so the models of the LUT macros report 128 (large) and 32 (small) edges without `ce_in` at 1.136 ns, and none later. The target does not fail on them, because the LUT is loaded after reset. |
