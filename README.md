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
              | delay, mask |   | multiplexed |   | scale, LUT   |   | lane modes  |
              +------+------+   | engines     |   +------+-------+   +------^------+
                     | raw      +-------------+          | spy              | raw slots
                     v                                   v                  |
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
| Pedestal subtraction, phase select, per-channel delay of 0 to 7 crossings, saturation flags, masking | Built and tested |
| Twelve (three) time-multiplexed 8-tap FIR engines, two coefficient banks with swap at the crossing boundary | Built and tested |
| Three-point peak detector with the asymmetric tie rule, clip, scale shift, banked calibration LUT, saturation override once per saturated run, warm-up | Built and tested |
| Frames with header, energies, raw slot and CRC-16, lane modes filtered, raw-only, constant and PRBS-31 | Built and tested |
| APB register file, triplicated configuration with scrub, crossing timer with resync re-lock at any phase, BCR and misalignment, input and command errors | Built and tested |
| Raw and spy histories with freeze, eight-event derandomizer, raw slots striped over the lanes | Built and tested, see known issues |
| Playback from the test memory | Not built |

## Using the block

The specification of everything seen at the ports and registers is
`doc/interface.rst`. The design description is `doc/design.rst`, and the design
review table is `doc/design_review.rst`. Software uses `include/btp_regs.h`.
The file lists are `rtl/btp_large.f` and `rtl/btp_small.f` (the small build
defines `BTP_SMALL`), and `rtl/btp_sva.f` adds the bound checkers.

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy, and for synthesis the OpenROAD flow scripts with the ASAP7 platform
(`FLOW_HOME`).

| Command | What it does |
|---|---|
| `make ci` | The CI run: `lint`, `elab`, `test` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers |
| `make elab` | Yosys elaboration of both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | Every top-level test and the FIR and readout unit tests in both builds, with assertions on, from random initial state |
| `make mutants` | Runs the one-line RTL faults of `dv/mutants.tsv` against their tests |
| `make test-raw-load` | The full accept-rate run, 20,000 accepts |
| `make readout-rate` | The same rate on the readout unit testbench |
| `make synth` | OpenROAD flow synthesis of the large build for ASAP7 (`BTP_BUILD=small` for the small build), then OpenSTA at the slow corner |
| `make test-asap7` | `smoke` and `raw_freeze` in both builds with `BTP_ASAP7`, on the macro models and the platform's clock-gate cell |
| `make netlist-test` | `smoke` and the TMR upset test on the synthesized netlist, with the platform's cell models (`NETLIST_BUILD=small` for the small build, large by default) |
| `make power` | The power test on the synthesized netlist (`NETLIST_BUILD` as above), masked and enabled, then OpenSTA dynamic power from that activity |

The CI entry point is `.ci/run`. It installs the Python packages, builds the
simulations and runs `make ci`, which took about 30 minutes on 8 cores, most
of it the mutant builds.

## Measured results

The figures below were measured with the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, every frame of every test, both builds | constant, at most 66 cycles | 33 cycles | `make test` |
| Energy against the double-precision NumPy model | within 1 LSB | all exact: 38,400 energies (large), 6,400 (small) | `make test` (`numpy`) |
| FIR outputs against SciPy `lfilter` | exact | all exact: 26,217 outputs (large), 17,463 (small) | `make test` (`fir_unit`) |
| Pulses above 10 counts assigned to the right crossing, 1 LSB rms noise | at least 99 % | 99.90 % (2,090 of 2,092, large), 99.80 % (1,482 of 1,485, small), misses printed | `make test` (`pulses`) |
| Accepts dropped, mean spacing 60 crossings, 8 samples, all energies still checked | below 1 in 1,000 | 0 of 20,000 (large build), 0 of 600 in the CI run of each build | `make test-raw-load`, `make test` (`raw_load`) |
| Setup slack at the slow corner before placement, data pins, large build, 440 MHz | not negative | +377 ps (worst path: timer phase to readout slot data) | `make synth` |
| Hold slack before placement | not negative | +12.6 ps at the slow corner, fast corner not run | `make synth` |
| Cells and macros, large build after synthesis | | 548,912 cells and 151 fakeram macros (control 269,482, FIR 136,209, ingress 51,167, readout 28,053, peak 25,132, history 23,525, framer 15,180), of them 82,044 flops and 1,710 clock gates | `make synth` |
| Setup slack at the slow corner before placement, data pins, small build, 440 MHz | not negative | +646.3 ps, hold +12.6 ps | `make synth BTP_BUILD=small` |
| Cells and macros, small build after synthesis | | 179,491 cells and 51 fakeram macros (control 71,453, FIR 35,950, readout 28,238, history 15,225, ingress 14,464, peak 8,183, framer 5,814) | `make synth BTP_BUILD=small` |
| Tests with `BTP_ASAP7`, on the macro models | pass | `smoke` and `raw_freeze` pass in both builds | `make test-asap7` |
| Gate-level tests, synthesized small netlist, platform cell models | pass | `smoke` and `tmr` pass: 79 and 214 crossings of both lanes, 2,528 and 6,848 energies checked against the model, latency 33 cycles, both copy upsets voted out, scrubbed and counted | `make netlist-test NETLIST_BUILD=small` |
| Dynamic power with 48 of 64 channels masked, routed netlist | below 40 % of all enabled | not measured | `make power` |
| One-line RTL faults of `dv/mutants.tsv` killed by their tests | all but at most two waived | 25 of 30 killed, 2 waived as equivalent, 3 listed below | `make mutants` |

## Known issues

| Issue | Reason |
|---|---|
| Playback from the test memory is not built | The test-memory window and playback registers complete with PSLVERR. |
| Power ratio not measured | `make power` simulates the synthesized large netlist on the power test and reads its SAIF into OpenSTA, but the Verilator build of the 549,000-cell netlist ran out of memory during verilation, so there is no activity and no figure. The flow was checked end to end on a small hand-written netlist only. The figure, when measured, comes from the synthesized netlist, not a routed one. |
| No layout | `make pnr` does not exist yet. Timing is pre-placement and data pins only. |
| No coverage or formal runs | Not yet set up. |
| CI takes about 30 minutes | The aim is ten. Every mutant rebuilds the whole testbench. |
| Netlist tests run on the small build only | `make netlist-test` runs `smoke` and a netlist variant of `tmr` (one mask copy bit and one coefficient copy bit flipped by flop name, voted value, energies, scrub and `TMR_ERR_COUNT` checked) on the synthesized netlist. The Verilator build of the large netlist ran out of memory on a 24 GB machine shared with other jobs, so the tests were run on the small build (`make netlist-test NETLIST_BUILD=small`). That build took about 38 minutes and 3.5 GB, most of it in verilation. Neither test has run on the large netlist. |
| Mutant 18 survives | The mutant copies two crossings for N = 4. That only shows when the second crossing was not recorded (the incomplete flag is then set wrongly), and no test accepts with N = 4 at a freeze boundary yet. |
| Mutants 23 and 24 survive | Both are believed equivalent (an unused extra word read, a write beyond an array) but are not proved with eqy. |
