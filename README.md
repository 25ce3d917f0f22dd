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
| `make ci` | The CI run: `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`, with the suite run once on the coverage builds |
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers |
| `make elab` | Yosys elaboration of both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | Every top-level test and the FIR and readout unit tests in both builds, with assertions on, from random initial state |
| `make coverage` | The same tests on builds with line and user coverage, then RTL line and branch coverage and the cover points of `doc/verification.rst` |
| `make mutants` | Runs the one-line RTL faults of `dv/mutants.tsv` against their tests |
| `make test-raw-load` | The full accept-rate run, 20,000 accepts |
| `make readout-rate` | The same rate on the readout unit testbench |
| `make synth` | OpenROAD flow synthesis of the large build for ASAP7, then OpenSTA at the slow corner |
| `make power` | Activity of the power test, then OpenSTA dynamic power on the netlist |

The CI entry point is `.ci/run`. It installs the Python packages and runs
`make ci`, which writes the time of each step to `build/ci_times.txt`. Without
the mutant step, `make ci` took 17 minutes on 8 cores and 30 minutes on 2
cores of a shared machine, most of it the two top-level coverage builds.

## Measured results

The figures below were measured with the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, every frame of every test, both builds | constant, at most 66 cycles | 33 cycles | `make test` |
| Energy against the double-precision NumPy model | within 1 LSB | all exact: 38,400 energies (large), 6,400 (small) | `make test` (`numpy`) |
| FIR outputs against SciPy `lfilter` | exact | all exact: 26,217 outputs (large), 17,463 (small) | `make test` (`fir_unit`) |
| Pulses above 10 counts assigned to the right crossing, 1 LSB rms noise | at least 99 % | 99.90 % (2,090 of 2,092, large), 99.80 % (1,482 of 1,485, small), misses printed | `make test` (`pulses`) |
| Accepts dropped, mean spacing 60 crossings, 8 samples, all energies still checked | below 1 in 1,000 | 0 of 20,000 (large build), 0 of 600 in the CI run of each build | `make test-raw-load`, `make test` (`raw_load`) |
| Setup slack at the slow corner before placement, data pins, large build, 440 MHz | not negative | +387 ps (worst path: timer phase to readout slot data) | `make synth` |
| Hold slack before placement | not negative | +12.6 ps at the slow corner, fast corner not run | `make synth` |
| Cells and macros, large build after synthesis | | 540,333 cells and 151 fakeram macros (control 269,481, FIR 136,209, ingress 51,167, readout 28,053, peak 24,860, history 15,504, framer 14,895) | `make synth` |
| Dynamic power with 48 of 64 channels masked, routed netlist | below 40 % of all enabled | not measured | `make power` |
| RTL line and branch coverage, both builds | 90 % each | lines 97.8 % (large and small), branches 99.2 % (large), 99.3 % (small), no exclusions | `make coverage` |
| One-line RTL faults of `dv/mutants.tsv` killed by their tests | all but at most two waived | 25 of 30 killed, 2 waived as equivalent, 3 listed below | `make mutants` |

## Known issues

| Issue | Reason |
|---|---|
| Playback from the test memory is not built | The test-memory window and playback registers complete with PSLVERR. |
| Power ratio not measured | `make power` maps the RTL activity onto the synthesized netlist, and only the 675 port pins match, so it stops without a figure. A gate-level simulation of the netlist is needed. |
| No layout | `make pnr` does not exist yet. Timing is pre-placement and data pins only. |
| No formal runs | `make formal` is not set up yet, so that step of `make ci` fails. |
| Cover points missed | The four playback cover points wait for playback. |
| CI time with the mutants not measured | The steps before the mutants take 17 minutes on 8 cores and 30 on 2 cores. Every mutant still rebuilds the whole testbench. |
| TMR upset test on the netlist not run | The three copies survive synthesis (checked by flop count), but no simulation of the netlist flips one. |
| Mutant 18 survives | The mutant copies two crossings for N = 4. That only shows when the second crossing was not recorded (the incomplete flag is then set wrongly), and no test accepts with N = 4 at a freeze boundary yet. |
| Mutants 23 and 24 survive | Both are believed equivalent (an unused extra word read, a write beyond an array) but are not proved with eqy. |
