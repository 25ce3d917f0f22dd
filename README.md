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
| `make soak` | The soak test of the raw path with every seed of `SOAK_SEEDS` for `SOAK_XINGS` crossings, a verdict per seed and a count per build |
| `make readout-rate` | The same rate on the readout unit testbench |
| `make test-asap7` | `smoke`, `raw_freeze`, `playback` and `numpy` in both builds with `BTP_ASAP7`, on the macro models |
| `make synth` | OpenROAD flow synthesis of the large build for ASAP7 (`BTP_BUILD=small` for the small build), then OpenSTA setup and hold at the slow and fast corners. The resets are not buffered before placement, so their paths into flops, latches, macro pins and clock-gate enables are left untimed, while their paths to `prdata`, `pready` and `pslverr` are timed and reported apart. The target fails when a slack figure of either report is negative or missing, the figures past and into the lockup latches included |
| `make pnr` | Layout unit by unit from one `syn/config.mk` and one `syn/constraint.sdc`, then the routed checks of `syn/btp_pnr_report.py` |
| `make -C syn synth-unit-<unit>` | One layout unit through the flow's synthesis, then OpenSTA at the slow and fast corners before placement, with the reset paths and the pass criterion of `make synth`. A unit whose outputs no reset reaches reports that in place of the reset figures |
| `make -C syn budget-check` | The connectivity of the whole block from the RTL against the port budgets of `syn/btp_budgets.tsv`: every connection between units leaves 150 ps of wire, and every port that a unit uses is a port of its layout wrapper. `make pnr` runs it first |
| `make -C syn budgets` | Every layout unit synthesized alone, the delays at its ports (`btp_boundary.tcl`), then the port budgets drawn again into `syn/btp_budgets.tsv`, with the inputs whose estimated paths overrun the cycle printed |
| `make -C syn pnr-size` | The generic-cell count of each layout unit in Yosys alone, without the OpenROAD flow |
| `make netlist-x` | The synthesized netlist in Icarus from unknown state, checking that every control output is known after reset and that no macro is clocked without `ce_in` |
| `make netlist-test` | `smoke` and the TMR upset test on a synthesized netlist (`NETLIST_BUILD=large` or `small`) |
| `make power` | The power test recorded at the ports on the RTL with the macro models in three runs (all channels enabled, channels 16 to 63 masked, and the scattered mask with channels 0, 4, 8 and so on enabled), each replayed on the synthesized netlist in Icarus with every output compared and no macro clocked without `ce_in`, then OpenSTA dynamic power from each replay's activity. The masked-to-enabled ratio is the target, and the scattered ratio is printed for information (`NETLIST_BUILD=large` or `small`, where the small build masks channels 4 to 15 and scatters 0, 4, 8 and 12). The target fails when the masked ratio, as printed to 0.1 %, is 40 % or more, or when a report lacks a figure. The scattered ratio never fails it |
| `make power-routed` | The power test of `make power` on the RTL in three runs, recording the ports of every instance of each unit laid out in `PNR_WORK` (default `build/pnr`) in every cycle. Icarus replays each recording on its unit's routed netlist with every known output compared, and OpenSTA gives each instance's dynamic power with the unit's netlist, SDC and parasitics. Units without a layout and the glue in the parents take the synthesized figures of the reports of `make power` (`ROUTED_SYNTH`), so `make power` must have run first. The table names the figure used for each unit, and the clock distribution between the units is in no figure. The target fails when `POWER_RATIO_ROUTED`, as printed to 0.1 %, is 40 % or more, or when a report lacks a figure, and the scattered ratio never fails it |

The CI entry point is `.ci/run`. It installs what it needs and runs `make ci`,
which writes the time of each step to `build/ci_times.txt`.

Every simulation build goes through ccache. A mutant is built exactly like the
test step's coverage builds, with every module named in `dv/mutants.tsv` kept
as a class of its own, so only the mutated module's code is compiled again.
The unmutated results come from the test step's `results.txt` when it is newer
than every source file and has the same seed. The APB model and the LUT flush
wait on an event rather than on an expression, because Verilator inlines each
call and every such wait became a trigger of its own, which took Verilator
most of its time on the testbench.

The step times of `.ci/run` in a clean clone with an empty HOME are given in
the following table. The eight-core run was made on the final tree except for
the last commits to the documents and to the power dump filter, which
`make ci` does not use, beside three power reports of OpenSTA. The
two-core run was held to two of the eight cores (`taskset`, so `nproc` gives
2) beside a layout and three power replays that kept the machine swapping, on
the same RTL, testbench and scripts of `make ci`. Both runs gave the same
results.

| Step | 8 cores | 2 cores | Result |
|---|---|---|---|
| `lint` | 44 s | 47 s | passed |
| `elab` | 36 s | 31 s | passed |
| `test` (coverage builds) | 800 s | 2,055 s | 142 of 142 runs passed |
| `coverage` | 3 s | 4 s | passed. Lines 98.1 % (large) and 98.1 % (small), branches 99.3 % (large) and 99.3 % (small), cover points 110 of 110 (large) and 105 of 105 (small) |
| `formal` | 100 s | 203 s | passed, 17 of 17 tasks |
| `mutants` | 415 s | 2,011 s | passed. 27 killed, 2 proved equivalent, 1 waived |
| Total | 1,404 s (23.4 min) | 4,356 s (72.6 min) | |

## Measured results

The figures below were measured with the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, every frame of every test, both builds | constant, at most 66 cycles | 33 cycles | `make test` |
| Energy against the double-precision NumPy model | within 1 LSB | all exact: 38,400 energies (large), 6,400 (small) | `make test` (`numpy`) |
| FIR outputs against SciPy `lfilter` | exact | all exact: 26,217 outputs (large), 17,463 (small) | `make test` (`fir_unit`) |
| Pulses above 10 counts assigned to the right crossing, 1 LSB rms noise | at least 99 % | 99.90 % (2,090 of 2,092, large), 99.80 % (1,482 of 1,485, small), misses printed | `make test` (`pulses`) |
| Accepts dropped, mean spacing 60 crossings, 8 samples, all energies still checked | below 1 in 1,000 | 0 of 20,000 (large build, before playback was added), 0 of 600 in the CI run of each build | `make test-raw-load`, `make test` (`raw_load`) |
| RTL line and branch coverage, both builds | 90 % each | lines 98.1 % (large) and 98.1 % (small), branches 99.3 % (large) and 99.3 % (small), no exclusions, in the CI run above | `make coverage` |
| Cover points of the test plan | every point hit | 110 of 110 (large), 105 of 105 (small), in the CI run above | `make coverage` |
| Formal proofs at the small build's sizes | every property proved | 17 of 17 tasks pass: 16 unbounded proofs, 11 by abc pdr and 5 by k-induction (k = 12, 12, 16, 24 and 36), and one cover reached at step 87. The APB limits after a transfer cut by `presetn` are proved in the form that the specification gives for that case (see known issues). The CI run above took 80 s with 2 jobs | `make formal` |
| One-line RTL faults of `dv/mutants.tsv` | killed, proved equivalent or at most two waived | 27 of 30 killed, 2 proved equivalent with eqy (rows 13 and 24, both builds), 1 waived as equivalent (row 28), none listed, in the CI run above. Mutant 23 is killed by `raw_ready` in the small build, and the eqy proofs start every flop from zero (test plan, section Mutants, and known issues). No row has left the table, and rows 7, 10 and 26 were rewritten with their statements, each with the same fault | `make mutants` |
| Setup slack before placement, data pins, large build, 440 MHz | not negative | On the current RTL: +374.8 ps at the slow corner and +1,026.4 ps at the fast corner past the latches, and 0.0 ps into the latches, which borrow at most 645.5 ps in the paths reported. From the resets to the APB outputs, +1,051.7 and +1,205.6 ps. The run took 1,086 s on four cores beside a layout | `make synth` |
| Hold slack before placement, data pins, large build | not negative | On the current RTL: +12.6 ps at the slow corner and +16.7 ps at the fast corner. From the resets to the APB outputs, +121.8 and +100.3 ps | `make synth` |
| Cells and macros, large build after synthesis | | 578,782 cells and 43 fakeram macros on the current RTL (control 298,636 with its 64 configuration tiles, FIR 132,503, ingress 54,230 with 12 macros, readout 27,774 with 6, history 25,003 with 17, peak 24,585 with 8, framer 15,886, top level 165) | `make synth` |
| Tests with `BTP_ASAP7`, on the macro models | pass | `smoke`, `raw_freeze`, `playback` and `numpy` pass in both builds on the current RTL, with one x4 clock gate and one latch gate per macro, `ce_in` following the access and the LUT on `fakeram7_2048x39` macros. Latency is 33 cycles in every frame. The large build checked 14,976 energies in `smoke`, 40,512 in `numpy`, 613,824 in `raw_freeze` and 103,488 in `playback`, and the small build 2,528, 6,784, 48,032 and 14,592 | `make test-asap7` |
| Netlist from unknown state in Icarus, large and small builds | every control output known after reset, no macro clocked without `ce_in` | Both netlists of the current RTL pass: 319 cycles checked, 20 of them in reset, every control output known after reset, 33 of 33 macros (small) and 43 of 43 (large) counted, no edge without `ce_in`. In reset, 21 macros (small) and 31 (large) of the raw history, spy, LUT and derandomizer see their gated clock go from 0 to unknown while the chip enable that drives both the gate and `ce_in` is unknown, and these edges are counted apart (test plan, section Macro clocks) | `make netlist-x NETLIST_X_BUILD=small`, `make netlist-x` (large) |
| Gate-level tests, synthesized small netlist, platform cell models | pass | On the netlist of the current RTL, `smoke` and `tmr` pass: 2,528 and 6,880 energies checked against the model, latency 33 cycles, a mask-copy and a coefficient-copy upset voted out, scrubbed and counted. All 33 macros report their clock edges (2,096 in `smoke`, 2,408 in `tmr`), none without `ce_in`. The Verilator build took 14.9 min of wall-clock time and at most 3.9 GB (3,851,240 kB resident) on a shared machine | `make netlist-test NETLIST_BUILD=small` |
| Setup and hold slack before placement, data pins, small build, 440 MHz | not negative | On the current RTL: setup +824.1 ps at the slow corner and +1,026.4 ps at the fast corner past the latches, and 0.0 ps into the latches, which borrow at most 168.2 ps in the paths reported. Hold +12.6 ps (slow) and +16.7 ps (fast). From the resets to the APB outputs, setup +1,067.0 and +1,214.3 ps and hold +108.5 and +94.4 ps. The run took 344 s on four cores | `make synth BTP_BUILD=small` |
| Cells and macros, small build after synthesis | | 185,471 cells and 33 fakeram macros on the current RTL (control 78,858, FIR 34,481, readout 25,576 with 6 macros, ingress 17,692 with 12, history 15,708 with 13, peak 7,945 with 2, framer 5,046, top level 165) | `make synth BTP_BUILD=small` |
| Dynamic power with channels 16 to 63 masked (48 of 64) | below 40 % of all enabled | 34.5 % (12.54 mW masked, 36.38 mW enabled), on the synthesized large netlist of the current RTL (578,782 cells), without clock tree or wire parasitics. All three replays passed: 5,027 cycles, every output compared in 5,018, activity from the 2,420-cycle window, 100 % of the 82,527 flop outputs and 99.7 % of all cell outputs annotated, no macro clocked without `ce_in`. Largest masked parts: raw history 2.60 mW, spy history 2.59, peak 2.37, FIR 2.04 (engines 1.60), ingress 0.92, readout 0.86, framer 0.79, control 0.35. The RAM macros take 19.90 mW of the enabled figure and 5.41 mW of the masked one. The replays took 4.0 hours beside a layout, stopped for two hours while the layout's router needed the memory. The power step of that run then stopped with an error of the dump reader on the real values of the macro models, so `syn/btp_vcd_filter.py`, which the rule of each dump now runs, was run by hand on the three dumps, and the commands of the power step were run on them | `make power` |
| Dynamic power with one channel in four enabled (0, 4, 8 and so on) | for information, not the target | 71.6 % (26.07 mW against the same 36.38 mW), in the same run (see known issues) | `make power` |
| Dynamic power with channels 16 to 63 masked, with the routed units | below 40 % of all enabled, on the routed netlist | 36.4 % (14.98 mW masked, 41.19 mW enabled), on the layouts made before the port budgets and the registered tile read select, with 9 of the 14 layout units routed: the 12 FIR engines, the 8 ingress lanes, the ingress front, the 64 configuration tiles, the APB slave, the global registers, the memory windows, the status registers and the crossing timer. Each of their instances was replayed at its ports on its unit's routed netlist, with every known output compared in every cycle (90 replays for each of the three masks, all passed, after the RTL power test passed), and read into OpenSTA with its extracted parasitics, 100 % of flop outputs annotated. Framer, history, readout, peak and the FIR feed (26.0 mW of the enabled figure) are counted from the synthesized-netlist figures of the power row above. A routed unit includes its own clock tree (the 64 tiles take 0.556 mW, against 0.064 mW synthesized), and the clock distribution between units is in no figure. The scattered mask gives 68.7 %, for information | `make power-routed` |

## Layout

The large build is about 580,000 cells, so the stock OpenROAD flow lays out the
block unit by unit, from one `syn/config.mk` and one `syn/constraint.sdc` at
440 MHz. A replicated module is laid out once: one FIR engine for the twelve,
one ingress lane for the eight channel positions of a beat and one
configuration tile for the 64 channels. The FIR array, the ingress and control
are laid out by their parts, and their parents and `btp_top` hold wiring
only. A unit with interface ports gets a wrapper with flat ports in `syn/pnr/`.

Many unit ports are driven or read through logic, and some signals pass
through two or three units in one cycle, so every unit port has an arrival
budget in `syn/btp_budgets.tsv`, in ps after the clock edge. An input takes
its budget as its input delay, and an output must reach its port by it, so
each layout meets its own share. `make -C syn budget-check`, which `make pnr`
runs first, reads the connectivity of the whole block from the RTL and fails
unless every connection between two units, or between a unit and a block
port, leaves 150 ps for the wire between them, and unless every port that a
unit uses is a port of its layout wrapper. The block ports get 450 ps outside
the block on each side. Every unit output changes no earlier than 25 ps after
the edge, which every unit input assumes for hold. Port delays are taken from
the clock at the first ungated register of the unit by name, or at its first
register by name when every register is gated, because the flops across the
ports sit on the same clock tree. The chip assembling the units must keep
every connection between two units within the 150 ps of wire.

`make -C syn budgets` draws the table again from every unit synthesized
alone (`btp_boundary.tcl` gives the delays at its ports). It first estimates
the arrival of every output from its unit's synthesized delays, grown by 10 %
and 30 ps for layout, with 60 ps more for the port buffers on a path through
a unit, and rounded up to 100 ps. It then works back from every receiving
flop, latch and clock gate (40, 100 and 200 ps of setup, the last for a
gate's early clock) to the latest arrival that each output may have, and
gives each output its estimate plus half of the slack between the two,
rounded down to 100 ps, so the margin of a connection is shared by the units
at its two ends. An output that drives block ports only takes the block's
budget. The inputs whose estimated paths overrun the cycle are printed, and
on the current RTL there are none. The routed check of `make pnr` times each
unit against the current table, with the flow's final SDC rewritten from it,
so a layout made under an older table is judged by the current one.

`make pnr` runs the units of `PNR_UNITS` one after the other (`make -j` runs several, each flow serial).
The default list covers the whole large build, except that the FIR feed is
laid out at the small build's size (below), and `make -C syn pnr-size` gives
the generic-cell count of each unit from Yosys alone, without the flow. Most
units are placed at 40 % utilization. The framer is spread at 30 %, peak and
history get 5 um macro halos at 30 %, and the APB slave and the FIR feed get
fixed dies (80 um and 90 um) because their pins (2,764 and 3,384) need the
perimeter. A macro clock pin is the only sink of its clock gate, so clock-tree
synthesis places no buffer after the gate, and the gates of macros use the x4
cell. Every macro input passes a lockup latch on a logic clock gate of its
own, so the macro pins hold until the falling edge after the macro edge
wherever the macro gate is placed. In peak, history and readout, timing is
repaired again after global route. Every unit with a routed layout of the
current RTL is given in the following table, timed by `make pnr`
(`btp_pnr_report.py`) against the current budget table, with slack in ps at
the slow (WC) and fast (BC) corners. The global registers, the status
registers, the tile, the memory windows, the timer, the APB slave, the ingress
front, the ingress lane, the framer and the FIR engine were laid out under
earlier drafts of the table on the same RTL, and the FIR feed, the readout,
history and peak under the current one. For the ingress front, the readout,
history and peak, whose latches borrow, the setup figure is the worst slack
past the latches.

| Unit laid out | Build | Cells | Unrouted nets | DRC | Setup WC / BC | Hold WC / BC | Result |
|---|---|---|---|---|---|---|---|
| `btp_fir_engine`, one of the twelve engines | large | 8,925 | 0 | 0 | +350.0 / +435.5 | +43.4 / +16.5 | passes |
| `btp_xing_timer`, the crossing timer of control | large | 1,513 | 0 | 0 | +16.6 / +170.3 | +31.8 / +18.0 | passes |
| `btp_ctrl_regs`, the global registers | large | 4,265 | 0 | 0 | +85.1 / +208.5 | +39.6 / +22.2 | passes |
| `btp_status_regs` | large | 259 | 0 | 0 | +54.7 / +174.1 | +39.2 / +23.7 | passes |
| `btp_ctrl_tile`, one of the 64 channel configuration tiles | large | 4,171 | 0 | 0 | +35.6 / +197.9 | +68.0 / +29.0 | passes |
| `btp_ctrl_windows`, the memory windows with their four memory ports | large | 1,617 | 0 | 0 | +66.7 / +149.1 | +51.5 / +25.5 | passes |
| `btp_framer`, at 30 % utilization with the wide AND-OR cells kept out | large | 17,984 | 0 | 0 | +37.3 / +139.3 | +21.5 / +10.1 | passes |
| `btp_ctrl_apb`, the APB slave with the OR of the 64 tile read words, on a fixed 80 um die | large | 4,344 | 0 | 0 | +62.7 / +232.1 | +13.5 / +12.4 | passes |
| `btp_ingress_lane`, one of the eight channel positions of the ingress | large | 7,132 | 0 | 0 | +68.0 / +140.3 | +53.4 / +17.7 | passes |
| `btp_ingress_front`, the port side, playback, test memory, beat decode and control pipeline of the ingress, with its 12 macros | large | 3,117 | 0 | 0 | +27.5 / +192.7 past the latches | +28.3 / +15.7 | passes |
| `btp_fir_feed`, at the small build's size on a fixed 90 um die, with the wide AND-OR cells kept out | small | 14,915 | 0 | 0 | +54.5 / +289.7 | +41.3 / +23.0 | passes |
| `btp_readout`, with its 6 derandomizer macros, hold repaired to 40 ps of margin | large | 32,074 | 0 | 0 | +164.2 / +253.9 past the latches | +15.6 / +0.2 | passes |
| `btp_history`, the raw and spy histories with their 17 macros, at 30 % utilization with 5 um halos | large | 33,689 | 0 | 0 | -179.9 / +78.5 past the latches | -44.5 / -17.2 | fails setup at WC and hold at both corners |
| `btp_peak_energy`, with its 8 LUT macros, at 30 % utilization with 5 um halos, hold repaired to 70 ps of margin | large | 37,032 | 0 | 0 | +28.8 / +541.6 past the latches | -3.9 / -6.4 | fails hold at both corners |

The FIR feed, which missed by 34.5 ps from `timing_bank` to `job_coef` in its
last layout, passes since the bank selects after the channel select. The
ingress lane, which missed by 120.7 ps from `port_enable` into its slice clock
gate before, and the ingress front, which missed by 22.3 ps of setup past its
test-memory latches and 1.3 ps of hold, pass since the front forms the
next-cycle mask itself from the APB slave's MASK write strobes rather than
through the global registers. The readout's first layout, with the 20 ps hold
margin of the other units, missed hold by 0.6 ps at the fast corner, at four
inputs of one derandomizer macro's lockup latches from `hist_read_data`, so the
readout is repaired to 40 ps (`syn/config.mk`). Its layout took 1.2 hours and
10.5 GB.
Peak's first layout of the current RTL missed hold by 22.0 and 26.6 ps at 44
endpoints of the fast corner, 43 of them outputs of its spy energies
(`energies_spy_odd` and `energies_spy_even`). Those output flops were clocked
about 75 ps ahead of the flop that the port delays are taken from after
detailed routing, where the hold repair after global route had left them 20
ps of margin. The second layout is repaired to 70 ps (`syn/config.mk`). Its
repair after global route could not reach that margin everywhere and stopped
at +2.1 ps, at a lockup latch of LUT bank 1. After routing it misses hold by
3.9 ps at one endpoint of the slow corner and by 6.4 ps at six of the fast
corner: four lockup-latch inputs of that bank's macro, fed straight from
`lut_access_wdata` through one input buffer, and the outputs
`energies_channel[14]` and `energies_warm[2]`. Setup is met. Its detailed
routing took 2.9 hours with four threads and 23.3 GB, swapping beside the
power replays, and ended with no violation after four passes. These are the two attempts at peak on the
current RTL, so the miss stands in the known issues.
History misses setup by 179.9 ps at the slow corner, from `hist_read_req` into
the clock gate of a raw-history macro, and hold by 44.5 and 17.2 ps, the worst
from a spy data flop into a macro pin latch. Global route had estimated -238.8
ps on the same setup path. The routed gate takes its clock 307 ps ahead of the
register that the port delays are taken from (748 against 1,055 ps after the
clock port), and the x4 gate needs 110 ps of setup at the slow corner, where
the budget table allows 200 ps for the two together. The clock-tree step was
run again on the same placement, with timing repair left out, to read the
tree. At the slow corner the 288 ungated flops take their clock at 1,196 to
1,207 ps, the 17 macro gates at 1,006 to 1,189 ps and the other 440 gates at
868 to 1,224 ps, so before routing the gates already lead the reference by up
to 198 and 335 ps. The balancing sets the ungated flops on the latest gated
tree, and every gate sits ahead of its own sinks by the tree under it. The
budget's allowance for a gate is therefore short in this unit. A larger
allowance moves the budget of every port that reaches a clock gate in any
unit, and with it the units that drive those ports, so each of them needs a
new layout, and that was not run. Its layout took 4.1 hours and 20.1 GB,
beside other layouts.

The FIR feed takes both coefficient banks of every channel, which gives it
12,738 pins and over 40,000 cells in the large build. Two attempts on a die
sized for those pins did not converge in global placement, so the feed is laid
out at the small build's size (16 channels, 3 engines), as the requirements
allow for a unit past 40,000 cells. Its routed power is therefore not part of
`make power-routed`, which takes the large feed from the synthesized netlist.

The framer and the FIR feed left thousands of detailed-routing violations,
three quarters of them on M2 and most of those end-of-line keep-outs, while
global route used only 13 to 14 % of the tracks. `syn/btp_drc_places.tcl`
(`make -C syn drc-places-<unit>`) maps every violation of the router's report
to the cells under its box and the kind of each net it names. A framer run
stopped after its second pass (`DETAILED_ROUTE_END_ITERATION=1`, 4,862
violations after the first pass, 892 after the second) gave the split of the
following table. The wide AND-OR cells carry most of them, at up to 84 % of
their instances against 1 to 4 % for the rest, and 857 of the 892 are on
signal nets (92 touch power, 39 clock and none a tie net). The clock gates and
their tied `SE` pins are not the cause (one violation on 199 gates).

| Cell master | Instances | Violations touching it |
|---|---|---|
| `AO221x1` | 327 | 274 |
| `AO222x2` | 635 | 227 |
| `AO32x1` | 482 | 115 |
| `AO21x1` | 1,532 | 32 |
| `AO22x1` | 869 | 30 |
| `BUFx24` | 758 | 24 |
| `DFFHQx4` | 2,644 | 23 |
| `AO33x2` | 5 | 16 |
| `AO221x2` | 26 | 12 |
| `XOR2x1` | 39 | 11 |
| no cell under the box | | 53 |

`syn/config.mk` therefore keeps `AO221`, `AO222`, `AO32`, `AO33` and `XOR2x1`
out of synthesis and repair in the five units that had not routed, on top of
the platform's own list. The framer then left 3,425 violations after its
first pass, 410 after the second, 251 after the third and none after the
fourth, and passed with the slack of the table above. The FIR feed at the
small build's size, with the same setting, went from 3,754 violations after
its first pass through 605, 320 and 12 to none after its fifth, and passed as
well. Both layouts took about an hour and 8 GB on eight cores.

The history units add a clock-tree fault. Clock-tree synthesis was run on the
small build's history, with timing repair skipped, to read it. The tool puts
the 171 clock gates on the root clock into its macro tree and clusters them in
groups of four over the whole die (439 um of average sink wire, five levels),
while the 267 ungated flops form a register tree of two to three levels. Its
latency balancing then inserted 118 delay buffers, in chains of up to 21
buffers (about 380 ps) in front of the register tree and of the latch gates.
The macro clock pins take no part, because each is the only sink of its gate,
and no Liberty insertion delay is involved. The gated tree that set the target
was the write-data register of the raw history, one gate for the whole beat
register beside every macro column, with leaves 250 ps later than the register
tree. At the fast corner before repair, 680 endpoints had negative hold slack
(480 flop and 199 latch inputs), the worst -217.7 ps from a port into a
write-data flop and -153.9 ps into a macro pin latch. Macro clustering of 30
sinks within 50 um gave 78 delay buffers and 4,897 hold buffers against 4,945,
so the clustering is not the lever. With one write-data gate per channel of the
beat, now in the RTL, the same run had 304 negative endpoints and a worst hold
slack of -76.9 ps, with 106 delay buffers. That run stopped after clock-tree
synthesis.

The options of the installed OpenROAD that act on this balancing were then
tried on the small build's history of the current RTL, each from the same
placement through the flow's clock-tree step, and timed on the snapshot before
timing repair. The stock arguments put 187 clock gates into the macro tree and
274 flops into the register tree, and balancing inserted 90 delay buffers, ten
of them in front of every ungated flop. The tool accepts `-delay_buffer_derate 0`
but still inserts all 90, and it reports `-balance_levels` as obsolete and
ignores it. `-no_insertion_delay` builds the gates and the ungated flops as one
tree and turns the balancing off, so no delay buffer is inserted, but every
flop and latch behind a gate then lags the ungated flops by its gate and the
tree under it. Leaving the gated nets of up to 16 sinks unbuffered
(`set_cts_config -skip_nets` in a hook before the step) removes 1,176 of the
1,475 clock buffers and lowers the target of the balancing only a little. The
figures of each setting at the fast corner are given in the following table,
with latencies in ps from the clock port.

| Setting | Delay buffers | Ungated flops | Gated flops | Macro pin latches | Macro clock pins | Negative hold endpoints, worst |
|---|---|---|---|---|---|---|
| stock arguments | 90 | 570 to 675 | 574 to 717 | 613 to 708 | 594 to 696 | 784, -110.3 ps |
| `-delay_buffer_derate 0` or `-balance_levels` | 90 | unchanged | unchanged | unchanged | unchanged | 784, -110.3 ps |
| gated nets of up to 16 sinks unbuffered | 117 | 556 to 660 | 585 to 701 | 582 to 699 | 607 to 693 | 689, -89.0 ps |
| gated nets of up to 60 sinks unbuffered, macro clustering of 20 sinks within 50 um | 238 | 727 to 832 | 554 to 848 | 596 to 813 | 755 to 882 | 746, -233.3 ps |
| `-no_insertion_delay` | 0 | 488 to 610 | 500 to 755 | 533 to 771 | 496 to 690 | 938, -194.2 ps |
| `-no_insertion_delay`, gated nets of up to 16 sinks unbuffered | 0 | 488 to 610 | 491 to 755 | 533 to 771 | 495 to 690 | 877, -194.2 ps |
| the same, with 40 um between buffers | 0 | 480 to 619 | 478 to 745 | 508 to 827 | 483 to 698 | 790, -185.8 ps |
| the same, with sink clusters of 10 within 20 um instead | 0 | 492 to 653 | 499 to 724 | 546 to 711 | 484 to 707 | 1,466, -174.7 ps |
| `-no_insertion_delay`, gated nets of up to 60 sinks unbuffered | 0 | 488 to 610 | 491 to 816 | 578 to 898 | 495 to 690 | 1,118, -328.7 ps |

With timing repair, the stock arguments needed 1,673 hold buffers and met hold
at both corners, while the setting with the small gated nets unbuffered needed
1,200 and left 47 endpoints below zero (-33.3 ps at the fast corner, -135.9 ps
at the slow one). No setting therefore replaced the stock arguments in
`syn/config.mk`. The large build's history with the stock arguments, at the
same step, put 199 gates into a macro tree of seven levels (665 um of average
sink wire) and 280 flops into the register tree, and balancing inserted 122
delay buffers, 18 of them in front of every ungated flop. Its ungated flops
arrive at 553 to 658 ps at the fast corner, the gated flops at 649 to 740 ps,
the macro pin latches at 654 to 777 ps and the macro clock pins at 640 to
757 ps, and 892 endpoints had negative hold slack before repair (worst
-113.5 ps, 639 of them from the ports into gated flops). Readout and peak were
not run. The ungated flops alone spread over more than 100 ps in every
run, so the skew starts in the tree above them and not only in the balancing.

The earlier attempts at history and peak, with their sizes and best figures,
are given in the following table. Generic cells are the count of
`make -C syn pnr-size` on earlier RTL, with clock gates and macros counted as
one cell each, and the other cell counts come from the flow. A run that the
machine stopped for lack of memory is not counted as an attempt.

| Unit | Build | Cells | Furthest step and best figure |
|---|---|---|---|
| history | large | 24,140, 17 macros (16,594 generic) | Six attempts. The first failed clock-tree synthesis (hold buffers that could not be placed), the second was stopped at the start of detailed routing, and the third failed detailed placement at 40 % utilization. The fourth, at 30 % with 5 um halos, estimated -66.6 ps of setup and -133.8 ps of hold slack after global route. The fifth, with x4 macro clock gates and timing repair after global route, closed setup (+11.4 ps estimated) but the hold repair after global route stopped improving at -62.6 ps into a raw-history `wd_in`, while it kept adding buffers. The sixth repaired hold with a 150 ps margin from clock-tree synthesis on and stalled at the same kind of endpoint with 7,854 buffers; the readout unit showed that this margin runs into the resizer's limit on buffer count. The history RTL then changed (crossings cut by a re-lock, early raw unfreeze). A seventh attempt, the first with the macro pin latches and padded cells, ran in this work on the RTL before the history-read and re-lock fixes. Clock-tree synthesis put chains of delay buffers into the core clock (about 350 ps before the write-data flops) and 7,974 hold buffers in front of 2,351 endpoints, most of them write-data flops fed from the unit's ports. The repair after global route then stood at -290.8 ps of setup into a raw-history `ce_in` behind its latch, and the run was stopped there at the end of this work. The latch and its gate need placing beside the macro, or the latch gate's clock balancing with the macro gate, before the next attempt. The eighth, on the current RTL, is routed and given in the table above. |
| peak | large | 24,279, 8 macros (24,265 generic) | Routed twice on the current RTL, missing hold by 26.6 ps with 20 ps of hold margin and by 6.4 ps with 70 ps (section Layout, the second in the table above). Before that, five attempts on earlier RTL. With 128 macros of 512x8 the first failed at the power grid and the second at detailed placement. With 8 `fakeram7_2048x39` macros, the third failed detailed placement at 40 % utilization, and the fourth, at 30 % with 5 um halos, needed 11 GB in the router and was stopped. The fifth, with x4 macro clock gates and timing repair after global route, estimated -6.1 ps of setup slack and was not routed. Two runs on the current RTL were stopped by the machine for lack of memory in detailed routing, at 17.0 GB beside another layout and at 22.6 GB beside simulations, and are not counted. |

## Known issues

| Issue | Reason |
|---|---|
| Soak seeds beyond the fixed ones | The six fixed soak seeds of `make test` (seeds 1 to 3 in each build) pass. On the tree before the last design fix, `make soak SOAK_SEEDS="$(seq 1 200)" SOAK_BUILDS=small SOAK_XINGS=8000` passed 192 of 200 seeds and `make soak SOAK_SEEDS="$(seq 1 200)" SOAK_BUILDS=large SOAK_XINGS=3000` passed 193 of 200. Their first failures: a `FREEZE_CMD` write in the cycle of a `rst_n` pulse that still froze the history, where the interface specification (section Freeze) gives it no effect (small seeds 26, 59, 113, 150, 154 and 162, large seeds 76 and 182). This design fault was then fixed, and those eight seeds pass. The other failures were frozen flags read while `rst_n` is low (small seed 149, large seed 33) and a bank swap at a re-lock (small seed 175), both model faults that are now fixed (design review rows 64 and 65), the soak test's own "access queued too late" (large seeds 170, 188 and 199), and in large seed 14 a header slot of event 25 at cycle 25,839 that the model had already taken as dropped. In that seed eight accepts from cycle 25,634 were left undecided between kept and dropped, and the model's rule that settles an accept whose event is overdue took one of them as dropped while the design sent it. The rule assumes that every kept event leaves within the copy bound, and the cycle in which it went wrong was not traced. An earlier run on the tree before the last two model fixes passed 178 and 183 seeds. The small run then failed seeds 160, 193 and 168. Seeds 160 and 193 read `OVERFLOW_COUNT` in the first cycle of `rst_n` low, and seed 168 sent a header slot after two resyncs. Both were model faults, now fixed (design review rows 75 and 76). On the current RTL, `make soak SOAK_SEEDS="$(seq 1 100)" SOAK_BUILDS=small SOAK_XINGS=8000` passes 100 of 100 seeds and `make soak SOAK_SEEDS="$(seq 1 60)" SOAK_BUILDS=large SOAK_XINGS=3000` passes 60 of 60. Large seed 14 is among them, although the model fault of row 67 was not traced. Small seeds 101 to 200 and large seeds 61 to 200 were not run on the current RTL. Design review, sections Review of the layout and the wide soak runs and Review of the remaining small soak seeds, gives the classes. The large run took about 6 minutes with three jobs, and the small one about 8 minutes with four jobs on a machine shared with layouts. |
| Soak test error after an early re-lock | In large soak seeds 170 and 188 (3,000 crossings) the soak test stops with "access queued too late" after a re-lock by an early strobe, while it settles an unfreeze. The design and the model are not involved, and the call that raises it was not traced. |
| Cover point of an unfreeze at a re-lock with a dropped accept missed | `cov_unfreeze_at_relock_accept_dropped` is hit by no test in either build, so that corner of the raw unfreeze is not reached. An unfreeze at a re-locking phase 0 without the drop is reached. The miss is listed for `make coverage`. |
| Soak checks left open | The soak test sends every case for which the specification now gives a rule (section Freeze), with a cover point for each. A raw trigger sent while an unfreeze waits is settled in the model only when the soak test reads back the crossing with which recording restarted, so a directed test that sends one without that read-back leaves it unchecked without a report. Restart crossings that two crossing starts close together after a re-lock make ambiguous are left unchecked. An accept in the access cycle of a `READOUT_CFG` or `FREEZE_CFG` write occurs 0 to 5 times a seed, and no directed test aims at the exact cycle boundary of the rule that an unfreeze acts only when `STATUS.RAW_FROZEN` is set. The soak keeps the plusargs `+soak_no_resume_accepts` and `+soak_no_unlocked_triggers`, which leave out the two cases that the design got wrong before the fixes of the design review (rows 53 and 54). |
| Power with a scattered mask stays high | With one channel in four enabled, the dynamic power is 71.6 % of the enabled figure, against 34.5 % with channels 16 to 63 masked. Every raw-history word holds a beat of eight channels and every spy word six ports, so each word still carries an enabled channel and every RAM access is still made, and the macros charge their power per access whatever the data. The raw history (99.6 % of its enabled power), the spy history (99.0 %) and the RAM macros as a whole (90.4 %) therefore hardly drop. The framer (79.4 %) changes little with the mask, the readout and control (about 100 %) not at all, and peak keeps 47.8 %. Only the FIR engines (26.7 %) and the ingress (31.6 %) follow the enabled channels. Packing the enabled channels into fewer history words would need a channel map in both histories and is not planned. |
| Glue of the ingress in the routed power figure | Synthesis flattens the ingress lanes into `btp_ingress` and renames their combinational cells, and the report of `make power` places each such cell with the unit below its module that holds most of the flops, latches and macros around it. The gates at the lane outputs see as many lane flops as ingress-front flops, so they stay with `btp_ingress`. On the synthesized netlist of the current RTL its glue thus holds 0.085 mW with all channels enabled and 0.077 mW with channels 16 to 63 masked, where the RTL has wiring only, and `make power-routed` counts that power again in the routed lanes. The glue of `btp_control` (0.03 uW) and of `btp_top` is negligible. |
| Routed replays compare known outputs only | A routed netlist starts from unknown state in its replay, while the RTL run starts from random values, so `make power-routed` compares only the output bits that the netlist knows. In the runs of the seven units laid out so far, the APB slave, the global registers, the tiles, the status registers and the lanes had every output bit known in the window. The memory windows left 53 % of their output bits unknown there (the address and write data of memory ports that the power test never uses) and the ingress front 89 % (the data of a test memory that it never reads). A netlist fault that only makes an output unknown would pass. |
| Boundary tests that see only part of their boundary | Planted one-cycle faults fail `mask_edges`, `take_count`, `resync_take` and `copy_start` in both builds (test plan, section Faults that the checks catch). For a MASK write that masks a channel, a beat that takes the new mask one cycle late still loads its slice, but the voted mask clears the channel's data in the next cycle, so no output and no model check sees it, and only the checkers `a_port_enable` and `a_slice_holds` report it. `copy_start` compares the restart crossing that the model gives with the copy schedule, so that check tests the model alone, and a late restart of the design shows only through the model's check of the `STATUS.RAW_FROZEN` read, while the test's message names two figures of the model. |
| Layout incomplete, `make pnr` fails on its default list | The default list covers the whole large build, with the FIR feed at the small build's size. Against the current budget table, twelve of the fourteen units meet every criterion, and every unit has a routed layout of the current RTL (section Layout): the FIR engine, the FIR feed, the crossing timer, the global registers, the status registers, the configuration tile, the memory windows, the APB slave, the ingress front, the ingress lane, the framer and the readout. Peak misses hold by 3.9 ps (WC) and 6.4 ps (BC) at six endpoints after detailed routing, in its second layout of the current RTL, with 70 ps of hold margin, where the first with 20 ps missed by 22.0 and 26.6 ps. History's layout of the current RTL misses setup by 179.9 ps at the slow corner, from `hist_read_req` into a raw-history macro gate, and hold by 44.5 ps, because its clock gates take their clock further ahead of the reference flop than the budget table allows a gate (design review row 81). A larger allowance changes the budgets of every unit with a port that reaches a clock gate, and those units would need new layouts, which were not run. `make pnr` therefore cannot pass on its default list. `make power-routed` takes the routed units of `PNR_WORK`, and its last figures are of the layouts before the port budgets. |
| Clock tree of the units with macros | Clock-tree synthesis treats the clock gates as macro sinks, builds a sparse tree for them and balances the other trees against its latest gated tree with chains of delay buffers. In the small build's history this gave 118 delay buffers and 680 endpoints with negative hold slack before repair (worst -217.7 ps), and in the last full history layout 7,974 hold buffers and -290.8 ps of setup into a raw-history `ce_in` after global route. One write-data gate per channel of the beat took the negative endpoints to 304 and the worst hold slack to -76.9 ps at clock-tree synthesis (section Layout). On the current RTL the stock arguments insert 90 delay buffers and leave 784 endpoints with negative hold slack before repair (worst -110.3 ps). The installed tool ignores `-delay_buffer_derate` and `-balance_levels`, and `-no_insertion_delay`, which builds the gates with the register tree, drops the balancing altogether and leaves the gated flops up to 193 ps behind the reference flop of the port delays. The large build's history with the stock arguments inserts 122 delay buffers and leaves 892 such endpoints (worst -113.5 ps). No setting tried kept the skew small without delay buffers, and only the small build's history was run with the other settings. Readout and peak were not run with the other settings. In history's layout of the current RTL the gates lead the ungated flops by up to 335 ps, more than the budget table allows a gate (section Layout). |
| Rules the model checks loosely or not at all | A W1C clear of the RC counter in the cycle of a new event is checked only when the clear is at or before the event. The stop of a counter at its largest value and the 16-bit wrap of the event number are not simulated (2^32 events), and LUT reads only on a peak, operand isolation and the gating of frozen histories are not visible at the ports. The model accepts either outcome for a header slot taken in the cycle after a resync (checked by `resync_header` itself), either value of `OVERFLOW` in the first frame after `rst_n` for an accept dropped just before it, and does not check the spy FIR words of a channel until its first warm-up after a `rst_n` that follows traffic, in reads decided in their first access cycle as in the others, because the specification does not give these. A read of `OVERFLOW_COUNT` or `STATUS.OVERFLOW` may count a drop from its accept cycle to four cycles later, where the specification has it from `T(a) + 3`, because the model decides a drop only after such a read has completed. A clear of the counter is checked exactly against the cycle `T(a) + 2` in which the counter takes the drop. A read of `STATUS.RESYNC_PENDING` in the three cycles after a resync, or after the strobe that ends it, may return either value, where the specification gives the change from two cycles after the port event. `raw_read_freeze` reaches a raw unfreeze at most 11 cycles and a spy unfreeze at most 12 cycles after the setup of the read, because the command and the read share the APB bus, so the later offsets within the 16-cycle limit are not reached. |
| Routed power not measured on the current RTL | `make power` ran on the current RTL (section Measured results). `make power-routed` did not, because the layouts of the units that pass were made on an earlier machine and are not on this one, so its figure is of the layouts before the port budgets. Its replays of the units with macros dump the real values of the macro models as well, and they do not pass through `syn/btp_vcd_filter.py`, so the dump reader may stop on them as the power step of `make power` did. |
| Large netlist model not built | `make netlist-test NETLIST_BUILD=small` passes on the small netlist, and its Verilator build takes 20 to 24 minutes and 3.7 to 3.8 GB. The Verilator model of the large netlist has not been built. Its second attempt, on the netlist with the x4 macro clock gates, ran alone on the machine and was stopped after 13.6 minutes (812 s of CPU time) in Verilator's front end at 5.5 GB, where a profile put 99.9 % of the samples in one loop that walks a linked list, with no growth in memory for ten minutes. The first attempt, on older RTL, was stopped after 28 minutes of CPU time at 5.2 GB. The power run replays the power test on the large netlist in Icarus instead, with every output compared in every cycle. |
| APB outputs not purely registered | `pready`, `pslverr` and `prdata` pass through gating by `presetn` and `rst_n` after their registers, as the specification states, so the chip must time the paths from those two inputs to the APB outputs. Taking them straight from flops was tried and not merged. With synchronous resets a registered `pready` cannot fall in the cycle in which `presetn` falls, and a refusal by `rst_n` must then be decided in the setup cycle, so a `PLAYBACK_CMD` write whose access cycle meets the start of a core reset would complete without PSLVERR and without effect, and test-memory refusals would answer one cycle later. `playback`, `playback_resets` and `playback_edges` failed against the model on that version. A wait state on the core-memory and playback windows would allow registered outputs without those changes. |
| Mutant proofs start from zero | The eqy proofs of rows 13 and 24 give every flop an initial value of zero on both sides, because without one the base case of the sat strategy has no solution and a planted fault in a flop of the peak unit passed. They prove equivalence from that state under any inputs, resets included, and not from any state. Row 13 was also proved with the sby strategy from any state in the small build, which `make mutants` does not run. |
| Mutant 25 is killed through out-of-range writes | The mutant's extra iteration of the product loop writes `product_q[8]`, outside the array, which the language defines as no operation. The Verilator model still changes, so `fir_unit` kills it in the small build, and Yosys stores the value into `product_q[0]`, where eqy finds the copy not equivalent (small build, run by hand). The kill and the synthesized netlist rest on that tool behaviour, not on the language. |
| Formal proofs cut the data paths | The readout proofs leave out the history and the sample data, the framer proofs leave out energy values, and the FIR proofs leave out the sample windows. The 48-crossing copy bound of the large build is checked in simulation only, and the formal bound of 14 crossings assumes no resync. Delivery of every event within 103 crossings is argued from three readout proofs in the small build, not proved as one property, and the large build has no such bound. The APB bounds of the LUT and the histories assume acknowledge times of those memories that no proof checks. |
| Memory transfer behind a request cut by `presetn` is slower | The memory request of a transfer that `presetn` cuts runs to its acknowledge, and the next transfer to that memory waits for it. The specification therefore counts the limit of such a transfer from the second cycle after the cut access ends, not from its first access cycle (interface specification, section Clocks and resets), and refuses a waiting test-memory access if a playback run has started when it can launch. A test-memory access after an APB reset can thus take 5 cycles, and a raw read behind a cut raw read about 21. The reference model, the bound checkers `a_apb_ready_in_time` and `a_test_ready_in_time`, and `make formal` (`control apb_restart`, `response_cut` and `test_memory_restart`) apply this rule, and the `apb_cut` test reaches it for each memory. The formal tasks assume that the LUT and the histories acknowledge within 15 and 14 cycles. |
| LUT backdoor copy misses a write cut by `presetn` | The testbench loads single LUT entries by writing whole words from its own copy of the banks, which takes every APB write to the LUT window that completes. A write whose transfer `presetn` cuts still reaches the RAM but not the copy, so a later backdoor load of an entry in that word would put back the old values of the other three entries. No test loads the LUT through the backdoor after such a write. |
