# Amlune-EQ

Amlune-EQ is the receive DSP of one 100BASE-TX port. It takes one 8-bit ADC
sample per symbol, steers the PGA and the phase interpolator of the analog
front end, and delivers one ternary decision and its MLT-3 bit per symbol, 12
cycles after the sample, in every mode. It runs on one 125 MHz clock, the
recovered symbol clock, and software reaches it through an APB4 slave.

```
            +--------+   +---------+   +---------+   +-------------------+
adc_data -->| amq_fe |-->| amq_ffe |-->| amq_rfi |-->| amq_dfe           |--> dec_valid
            | offset |   | 16 taps |   | 2 tone  |   | 10 taps, slicer,  |    dec_symbol
pga_gain <--| AGC    |   | LMS     |   | cells   |   | error, MSE, MLT-3 |    dec_bit
            | BLW    |   +---------+   +---------+   +-------------------+
            +--------+        ^           ^   ^            |
                 |            +-----------+---+-- decision broadcast
                 v                        |                |
            +--------+               +---------+      +---------+
pi_code  <--| amq_tr |               | amq_acq |      | amq_seq |--> lock
            +--------+               +---------+      +---------+
                                                           |
APB4 <---------------------------------------------> amq_regs --> irq
```

The specification of the ports, registers, formats and latency is
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/design.rst](doc/design.rst), and the software register header is
[sw/amq_regs.h](sw/amq_regs.h).

The repository also holds the T1L receiver, the receive DSP of a 10BASE-T1L
port, which is a companion block usable alone with its own top, file list,
specification, register header, constraints and tests (see
[T1L receiver](#t1l-receiver) below).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL, file lists `rtl/amq_eq.f` (top `amq_eq`) and `rtl/amq_t1l.f` (top `amq_t1l`), with the leaf `amq_regs_sticky` in both lists and the leaves `amq_sat`, `amq_tail` and `amq_apb_slave` in the T1L list |
| `dv/` | testbench, reference model, checkers, tests, test inputs in `dv/tests/cases/`; the T1L receiver's testbench in `dv/t1l/` |
| `doc/` | specification and design notes |
| `syn/` | timing constraints, synthesis settings, and the layout settings and constraints of the units in `syn/pnr/`; the T1L receiver's in `syn/t1l/` |
| `sw/` | C register headers `amq_regs.h` and `amq_t1l_regs.h` |
| `tools/` | everything that names the synthesis, layout, simulation and equivalence tools (see [tools/README.rst](tools/README.rst)) |

## Build and test

| Command | What it does |
| --- | --- |
| `make ci` | the continuous-integration checks: `lint`, `elab`, `gen-check`, `formal`, `test`, `coverage` and `mutants`, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `lint/verilator.vlt` |
| `make elab` | structural lint of the whole design: no latch, loop, undriven or multiply driven net |
| `make gen-check` | regenerates the cable responses, the MMSE bounds, the presets and the whitening table of the tone scan, and compares them with the committed files |
| `make test` | every test suite in the simulator and in Verilator |
| `make synth` | synthesis of the whole design at the ASAP7 slow corner and 8 ns, with a report per unit |
| `make pnr` | synthesis and layout of every unit at the ASAP7 slow and fast corners, equivalence of each routed netlist with its RTL, and the whole-design netlist in the simulator (not in `make ci`) |
| `make coverage` | line and branch coverage of the RTL over every suite in Verilator, with the test plan's cover points |
| `make formal` | SymbiYosys proofs of the sequencer, FFE, timing recovery and tone cell |
| `make mutants` | the planted-fault table of `dv/mutants/`, each fault on a copy of the RTL against its test, and the equivalence check of each equivalent row |
| `make sweep` | more seeds and longer runs of two T1L 1,000 m target tests, in the simulator only (not in `make ci`) |

The test command of the continuous integration is `make ci`. It needs Python
3 with NumPy and SciPy, Verilator, slang and the tools of `tools/`. `make pnr`
also needs OpenROAD-flow-scripts with its ASAP7 platform in `$FLOW_HOME`.
The tests run on every core unless you set `JOBS` (for example `JOBS=4 make ci`). `.ci/run` (`make ci` for both blocks, 1,338 checks, of which 128 test runs are known issues) took 28 minutes on a clean clone on 8 cores with no other test run, against the aim of half an hour. The Verilator models of the two top-level benches take most of it: each test sequence becomes one large coroutine that is compiled without optimization, and the four T1L SER runs (2,000,000 symbols after lock) take about 10 minutes each in Verilator.

## Features

- Fixed latency of 12 cycles from `adc_data` to the decision ports in every
  state, gear, pruning state and tone cell state.
- Front end with offset removal, AGC with window, dead bands and clip limit,
  signal detect referred to the line, gain compensation of every AGC step after
  lock, a baseline-wander predictor from the decisions with an adaptive gain
  and trim, and a long-run detector that tells the swings of a low tone from
  a run.
- 16-tap transposed FFE with 14-bit coefficients, per-tap power-down with
  operand isolation, preset load per cable class, and one time-shared LMS
  engine with squash of updates in flight.
- 10-tap DFE from add and subtract with a one-cycle tap-1 loop,
  adaptive-threshold slicer, error, erasure with a guard window, MSE estimate
  and MLT-3 decoding.
- Mueller-Müller timing recovery on the samples before the FFE with an
  amplitude-proportional bias, two gears, a tracking gear that skips symbols
  of large slicer error, a one-code phase-step limiter, a hold
  that keeps the frequency turning, and a reset walk of `pi_code` to 0.
- Two tone cells (NCO, interpolated sine table, leaky complex LMS weight,
  second-order PLL with a narrow crossing gear driven by a learned drift, and a
  coast on the measured slope of the word through the centre of a crossing, a
  pull-in that adds nothing to the slicer input until its weight shows a tone,
  and the release of an empty pull-in) and a 64-bin windowed Goertzel scan, whitened against the
  MLT-3 spectrum, that hands tones to free cells.
- Sequencer with IDLE, AGC, BLIND, TRAIN, TRACK and MANUAL, preset retries,
  retrain on an MSE alarm, a decision activity and MLT-3 order check,
  tracking decimation and a stepwise prune policy with thresholds relative to
  the cursor and a guarded re-adapt, settle and measure window.
- APB4 registers with byte strobes, error responses, W1C interrupts, sticky
  saturation flags, software tap write and shadow capture.

## Measured results

Every figure below was measured by the test or target named beside it, with
the standard line noise (sigma 0.0155 at the line) unless noted. The targets
are those of the customer's requirements, followed by the tolerances that the
specification states, and every figure was taken with the reset
configuration, pruning and decimation included. The two simulators give the
same figures.

| Target | Measured | Measured by |
| --- | --- | --- |
| Latency constant in every mode | exactly 12 cycles on every checked decision, in TRAIN, TRACK, before and after decimation, in every pruning state and after a failed prune step | `make test`: scoreboard of every top-level test, `top/loops_latency`, `top/latency_prune` |
| Converged MSE within 1 dB of the 16/10-tap MMSE bound, 100 m | -23.82 dB against a bound of -23.98 dB (0.16 dB over) with every tap live; -23.76 dB against -23.94 dB (0.18 dB over) after the prune policy has ended with 23 of 26 taps live | `make test`: `top/accuracy_100m`, `top/power_accuracy_100m` |
| SER below 1e-5 over 2,000,000 symbols, 100 m | 0 errors in 2,000,000 symbols at +200 ppm, transformer at 100 kHz, both before the policy ends and after it, with 23 taps live | `make test`: `top/ser_100m`, `top/power_ser_100m` |
| Two drifting tones each suppressed by 25 dB within 40,000 symbols, 10 m and 100 m | 32.9 to 43.3 dB for each tone on all 16 runs: 10 m and 100 m with at least five seeds each, a tone at a quarter of the symbol rate, and acquisition at -200 and +200 ppm. Keyed 11,000 symbols into TRACK: one tone from 0.6 to 1.74 MHz on 10 m at +200 ppm, 40.5 to 42.8 dB on all 11 runs, and two tones on 100 m at +200 ppm, 34.1 to 39.7 dB for each tone on all 16 runs, with the sampling phase moved by at most 0.11 symbol and every decision right after cancellation. After a locked tone is removed on 30 m, every decision is right from the end of its release on all 6 runs | `make test`: `top/tone_target_*`, `top/tone_track_low_*`, `top/tone_track_two_100m*`, `top/tone_track_removed_30mk*` |
| Lock within 250,000 symbols, 1 m to 100 m, ±200 ppm | every one of 69 runs locks, in 14,900 to 24,169 symbols: 100 m at ±200 ppm with amplitude 95 % and 105 % (five seeds per corner), 1 m at +200 ppm and amplitude 105 % (eight seeds), 1 m, 10 m, 50 m and both loss variants at ±200 ppm (three seeds each), and one run on each other cable. Worst per cable: 100 m 21,625, 90 m loss variant 24,169, 80 m 22,856, 65 m 17,925, 50 m 18,071, 30 m loss variant 17,376, 10 m 17,650, 1 m 17,761. The startup schedule's worst case is 210,802 symbols | `make test`: `top/startup_*` |
| At most 9 of 26 taps live and coefficient updates on at most 1 symbol in 16, 10 m | 2 of 26 taps live (the cursor and DFE tap 1) and coefficient enables (FFE, DFE, level and BLW) in 0.0625 of the cycles, exactly one in 16, on all 19 runs (standard and quiet noise, -200, 0 and +200 ppm, three seeds each), with 0 decision errors over 1,048,576 symbols after the policy ends. The tone cells change no weight there, because no tone is present | `make test`: `top/power_10m*` |
| 8 ns at the ASAP7 slow corner | 78,716 cells, 10,365.7 um², worst setup slack +1,122.1 ps (the tracking flag of tone cell 0's detector into its drift register), no memory over 4,096 bits | `make synth` |
| Layout of every unit at 8 ns, slow and fast corners | every unit routed with no unrouted net and no router DRC or antenna violation, worst setup slack +405.4 ps (WC) and worst hold slack +13.2 ps (BC) per unit, +2,407.1 ps and +14.6 ps for the routed units together, each routed netlist proved equal to its RTL | `make pnr` |
| Netlist of the whole design | `top/manual_100m_0` passes on the synthesized netlist, and after a reset from X every control output is known | `make pnr` |
| 90 % line and branch coverage | 98.8 % of lines (2,202 of 2,228), 97.2 % of branches (1,169 of 1,203), 32 of 32 cover points, with only the packages and interfaces excluded | `make coverage` |
| 30 planted faults, at most two waived | 28 killed by their tests, M04 and M35 proved equivalent, none waived | `make mutants` |
| Settled sampling phase within the tolerance of the specification (section Settled link) | every one of the 69 startup runs after the prune policy, at most 0.67 of its tolerance (2.19 codes from the detector zero on 100 m, against 3.27) | `make test`: `top/startup_*` |
| Settled slicer MSE within the tolerance of the specification | 62 of the 69 startup runs, the other 7 up to 1.26 dB above it with every decision right (see Known issues) | `make test`: `top/startup_*` |
| BLW estimator as the specification states it | the reference model's s, g, t, mean level error, estimate and saturation flag equal the design's in every one of 151,333 (10 m) and 206,395 (100 m) cycles, and `BLW_GAIN` and `BLW_TRIM` equal its g and t on every read | `make test`: `top/blw_model`, `top/blw_model_100m` |
| Formal properties | retrain and signal-loss bounds, the outcome of a BLIND round and the IDLE hold-off, FFE latency in every pruning state, one PI code per cycle from an unknown start with the single power-up jump, tone lock only above the threshold and after the confirmation dwell, the crossing gear only in tracking, the learned drift held while the cells are merged, and a coasting cell only in tracking and without PLL steps: all proved | `make formal` |

## Physical design

Synthesis of the whole design (`make synth`) keeps every unit as a module of
its own and times it at the ASAP7 slow corner (WC) against the constraints of
`syn/amq_eq.sdc`. Slack is the worst setup slack over the register inputs of
the unit, and the reg-reg column leaves out the paths that start at a port.

| Unit | Cells | Registers | Area (um²) | Setup slack (ps) | Reg-reg setup slack (ps) |
| --- | --- | --- | --- | --- | --- |
| `u_fe` | 6,723 | 701 | 850.0 | +2,956.1 | +2,956.1 |
| `u_ffe` | 12,231 | 1,343 | 1,625.3 | +3,162.3 | +4,665.8 |
| `u_rfi` | 21,514 | 1,909 | 2,803.0 | +1,122.1 | +1,122.1 |
| `u_dfe` | 6,739 | 783 | 866.8 | +1,343.0 | +3,882.9 |
| `u_tr` | 2,439 | 390 | 325.7 | +3,779.1 | +4,132.7 |
| `u_acq` | 17,043 | 2,014 | 2,380.8 | +4,180.2 | +4,180.2 |
| `u_seq` | 4,400 | 346 | 515.0 | +2,922.5 | +4,168.4 |
| `u_regs` | 7,614 | 1,442 | 997.1 | +2,924.1 | +6,596.7 |
| whole design | 78,716 | 8,928 | 10,365.7 | +1,122.1 | |

The worst path runs in the tone unit (+1,122.1 ps), from the tracking flag of
tone cell 0's detector into its drift register, because the
verdicts on the distance between the two cells' words are registered and no
comparison of both words reaches the oscillator's adders. The worst path
outside it runs from an APB address input through the tap write into a DFE tap
accumulator (+1,343.0 ps). The worst slack of the paths to the outputs is
+3,650.9 ps, from the MSE estimator's accumulator through its rounding to the
`mse` port, the layout estimate of synthesis meets the clock with 1,404 ps to
spare, and the only inferred memory holds 248 bits.

The synthesized design is larger than the 40,000 cells up to which a block is
laid out whole, so `make pnr` lays it out unit by unit, each of the eight units
at full size as its own top. Synthesis turns every interface port of a unit
into one port for each member of its modport, so the units need no wrapper.
All units share one layout configuration (`syn/pnr/config.mk`, the make
variable `UNIT` selects the unit) and one constraints file
(`syn/pnr/unit.sdc`). Every port has a minimum and a maximum delay. A port
between two units gets 40 % of the period on the far side and a minimum delay
of 0, and because the two sides of a crossing path can together claim more
than one period, `make pnr` also times the routed units together under the
top with the whole-design constraints and ideal wires between the units. The
reset is timed from the clock tree on. No timing exception is used.

| Unit | Cells | Synthesis area (um²) | Placed area (um²) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Routed nets | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `amq_fe` | 6,525 | 823.8 | 900.9 | +1,317.3 | +23.5 | +1,405.3 | +18.4 | 8,138 | 0 | equivalent |
| `amq_ffe` | 10,745 | 1,443.8 | 1,574.0 | +2,641.2 | +58.9 | +3,705.9 | +17.3 | 13,691 | 0 | equivalent |
| `amq_rfi` | 22,016 | 2,858.1 | 3,082.9 | +496.1 | +36.3 | +1,186.1 | +15.7 | 27,745 | 0 | equivalent |
| `amq_dfe` | 6,725 | 867.3 | 958.3 | +2,322.5 | +65.9 | +3,540.2 | +19.3 | 8,521 | 0 | equivalent |
| `amq_tr` | 2,488 | 327.9 | 367.1 | +2,629.9 | +56.0 | +3,717.2 | +13.2 | 3,168 | 0 | equivalent |
| `amq_acq` | 17,111 | 2,377.8 | 2,506.5 | +2,845.5 | +57.0 | +3,820.7 | +14.6 | 21,375 | 0 | equivalent |
| `amq_seq` | 4,324 | 509.3 | 602.6 | +405.4 | +60.6 | +978.9 | +16.4 | 6,271 | 0 | equivalent |
| `amq_regs` | 7,207 | 935.8 | 1,317.4 | +1,392.4 | +39.8 | +1,646.8 | +15.0 | 12,603 | 0 | equivalent |

Cells and synthesis area are those of the unit netlist, and placed area is the
standard-cell area after layout, buffers and repair included. Slacks are
taken on the extracted wires of the routed unit. DRC counts the router's
violations, and no net has an antenna violation. The equivalence checker
proves each routed netlist equal to the RTL of its unit.

Timed together, the routed units have a worst setup slack of +2,407.1 ps at WC
and +3,786.6 ps at BC, and a worst hold slack of +27.6 ps at WC and +14.6 ps
at BC. The whole-design netlist of `make synth` runs in the simulator with
the platform's cell models and without the checkers and probes that bind into
the RTL: it passes `top/manual_100m_0`, and `dv/tb/tb_reset_x.sv`, which starts
every register at X, finds every control output known after reset. `make pnr`
took 12 minutes on 8 cores shared with a `make ci` run, with the flow on 4 of
them, and `build/pnr/summary.txt` gives the time of every step.

## Release

This is release 1.0. Every feature of the requirements is built, and every
target of the requirements holds on every seed of its tests (see Measured
results), with one gap in the tone frequency that the interference target
covers (third row below). The block is built for the operating conditions of
the specification, section Operating conditions. The three limitations below
fall outside them. Each costs decisions or suppression for a while and ends by
itself, with no hang and no corruption of the block's state. The recovery
tests of the amplitude step and of the tone near half the symbol rate check
this against a stated bound. The slow crossing has no recovery test yet, and
its figures come from the failing tests. The tests that found the limitations
stay in the suites, and those that still fail are in the known-issues list.

| Limitation | Reason | Recovery, measured |
| --- | --- | --- |
| Far-end amplitude step in TRACK on 100 m beyond -0.8 dB or +1.2 dB (`top/loops_amplitude_step_100m_p3`, `_m3`, `_m1p5`) | Decisions survive -0.8 dB to +1.2 dB on 100 m (specification, Operating conditions). Beyond that the DFE taps, whose magnitudes add up to about 1.6 times the level there, leave the scaling error of their sum until they follow. | Decisions right again 33,844 (+3 dB), 34,355 (-3 dB) and 2,526 (-1.5 dB) symbols after the step, with no retrain, against the stated 491,520 (three time constants of the DFE taps). `make test`: `top/loops_amplitude_recovery_100m_*` |
| Two tones crossing at 5 kHz/ms (`top/tone_cross_slow_s4`, `_s5`) | The crossing gear is built for relative sweeps of 20 kHz/ms and more (specification, Operating conditions). At 5 kHz/ms the coast lasts about 1.5 million symbols, and the error of the measured slopes carries the words off their tones. | Seed 4524: 12 wrong decisions inside the window, both tones at 26.9 dB or more at every point checked outside it and at 37.3 dB where it ends. Seed 4525: no wrong decision, both tones down to 20.4 dB at six points near the window and at 38.9 dB where it ends. `make test`: `top/tone_cross_slow_s4`, `_s5` |
| Tone at 62.45 MHz, just below half the symbol rate (`top/nyquist_tone`, `_s2`, `top/nyquist_tone_recovery`) | A cell acquires tones from 0.49 MHz to 62.0 MHz, half a bin above the top bin of the scan (specification, Operating conditions). A tone from 62.0 MHz to half the symbol rate, or below 0.49 MHz, is still in band and no cell is sure to cancel it, so the interference target is not guaranteed there. A pull-in from the top bin can reach such a tone, and on both seeds of `top/nyquist_tone` a cell locks on the tone at 62.45 MHz. The tests cover tones from 0.5 MHz up. | No retrain, and decisions right again 5,227 symbols after the tone is keyed (181 wrong before that), against the stated 40,000. `make test`: `top/nyquist_tone_recovery` |

The specification states when the phase and the MSE of a link have settled
and by how much they may stray (section Settled link). Seven of the 69
startup runs end the prune policy with a slicer MSE above that tolerance, by
0.03 to 1.26 dB, with every decision right. They are in the known-issues list.

## Known issues

Tests that fail on the design as it stands stay in the suites. They are listed
in `dv/tests/known_failures.txt` and below (the T1L receiver's in its own
section). Each line of that file names the message of the failure it waives,
and a listed test still fails `make ci` on any other failure. The runs of
`make sweep` are listed there too, and that target reads the list in the same
way. Each target of the requirements that a listed test misses is named in
its row.

| Item | Reason |
| --- | --- |
| `top/tone_cross_slow_s4`, `_s5` | Two tones crossing at 5 kHz/ms, seeds 4524 and 4525, below the relative sweep that the crossing gear is built for. Both passed with the slope coast of the tone cells alone and fail once the timing loop or the plant's step order changes the samples slightly, so they had little margin. On the first, the slope that each cell measures going into the coast is off by up to 75 of 176 units, and over the coast the words drift up to 1,800 LSB off their tones, so 12 decisions inside the window are wrong. On the second, the drift that each cell learned while the tones approached at 100 kHz/ms still turns the words toward each other in the crossing gear, so both tones are 20.4 dB down at 78.0 kHz apart, just before the window. The other 38 crossing lines pass. |
| `top/loops_amplitude_step_100m_p3`, `_100m_m3`, `_100m_m1p5` | A far-end amplitude step in TRACK on 100 m, outside the change that decisions survive there. The DFE taps add up to about 1.6 times the level, so after a +3 dB step about 0.41 of that sum is left as postcursor error until the taps follow. 4,016 decisions are wrong in the 40,000 symbols after +3 dB, 2,344 after -3 dB and 6 after -1.5 dB, and after +3 dB the scan hands 2 spurious bins to the cells. The first wrong decision can come within a few symbols of the step, before any loop driven by the decisions sees it. |
| `top/startup_20m_0`, `_30mk_p200_s2`, `_50m_m200_s2`, `_50m_m200_s3`, `_50m_p200_s3`, `_65m_p200`, `_80m_m200` | The settled slicer MSE is above the tolerance of the specification's settled link, by 1.26 dB on 20 m (3 taps live), 0.90 and 0.69 dB on 65 m and 80 m, 0.77 dB on the third 50 m seed at +200 ppm, and 0.16, 0.08 and 0.03 dB on the others. In the window after lock these runs were 1.1 to 7.5 dB above the bound, and the tolerance assumes an equalizer that has reached the bound when the prune policy measures its reference. Every decision is right. |
| Empty pull-in after its turn to the canceller output | A pull-in handed a bin with no tone, whose weight has reached `RFI_DET_THR` on noise or on the folded error of another uncancelled tone, adapts from v(n) and sits near `RFI_REL_THR`, so the release rule almost never frees it, and the stray rule or the pull-in timeout ends it after 2,100 to 16,384 symbols (design review R26). The decisions stay right, because its weight is small, but the cell is held from a real tone meanwhile. Skipping the unsafe symbols before the turn stopped a -6 dB tone 0.4 bin off from growing its weight, so it was not built. |
| Run detector margins | A rise is taken for a tone swing only while the opposite level was decided in the last 128 valid symbols. The longest gap seen under tones from 0.6 to 1.74 MHz was 79 symbols, a margin of about 1.6, and tones below 0.6 MHz or stronger than 6 dB below the signal are not covered by a test. No test sets a flag gap between four and five hold-offs (design review R24). |
| Clock slip under a tone that no cell takes | With the scan off, two tones on 100 m that stay uncancelled moved the sampling phase by 0.75 symbol or more within 40,000 symbols on 5 of 36 draws (at most 0.87 symbol), as the specification allows for such a tone (section Operating conditions). No test in the suites covers it. |
| Wires between units | The units are laid out apart and never placed in one floorplan, so the timing of the routed units together takes the wires between them as ideal, and the clock trees of the units are not balanced against each other. |
| MSE port below 64 LSB | At -46 dB the port holds about 6 LSB, so its own resolution approaches the specification's 0.5 dB tolerance, which therefore starts at 64 LSB. |

## T1L receiver

The T1L receiver (top `amq_t1l`) is the receive DSP of one 10BASE-T1L port:
PAM-3 at 7.5 MBd over one twisted pair in full duplex, up to 1,000 m. It takes
one 10-bit ADC sample per symbol and the symbols that the local transmitter
sends, cancels the local transmitter's echo, equalizes the far-end signal and
delivers one ternary decision per symbol, 48 cycles after the symbol's main
sample, in every state, role and gear. It runs on one 60 MHz clock, eight
cycles per symbol, in the MASTER or the SLAVE role of loop timing, and software
reaches it through an APB4 slave.

```
            +------------+         +-------------+   +-----------------------+
adc_data -->| amq_t1l_fe |--(+)--->| amq_t1l_ffe |-->| amq_t1l_dfe           |--> dec_valid
adc_valid   | slot, DC,  |   ^ -   | 16 taps,    |   | 16 taps, tail, slicer |    dec_symbol
pga_gain <--| AGC, gain  |   |     | 2+2 MACs    |   | error, MSE            |    mse
            +------------+   |     +-------------+   +-----------------------+
tx_symbol --------------->+------------+   |  FFE taps           |  decision broadcast
tx_active                 | amq_t1l_ec |<--+                     |
                          | 64 taps,   |<------------------------+--------+---------+
                          | tail       |                                  |         |
                          +------------+                        +------------+ +-------------+
pi_code  <------------------------------------------------------| amq_t1l_tr | | amq_t1l_seq |--> rx_ready
                                                                +------------+ +-------------+    lock
APB4 <----------------------------------------------------------> amq_t1l_regs --> irq
```

The specification of the ports, registers, formats, latency and analog
front-end models is [doc/t1l_interface.rst](doc/t1l_interface.rst), the
design notes are [doc/t1l_design.rst](doc/t1l_design.rst), and the software
register header is [sw/amq_t1l_regs.h](sw/amq_t1l_regs.h). The block builds
from `rtl/amq_t1l.f` alone. Both file lists hold the sticky-flag leaf
`amq_regs_sticky`. The leaves `amq_sat`, `amq_tail` and `amq_apb_slave` are
used by the T1L receiver only, because Amlune-EQ keeps its own inline logic
for these steps and does not change for this block.

### Build and test

The make targets of the table above cover both blocks: `make lint` and `make
elab` read `amq_t1l` too, `make gen-check` regenerates the T1L cable and echo
responses, MMSE bounds and presets, `make test` runs the T1L suites (`t1l`,
`t1l_plant`, `t1l_fe`, `t1l_tr`, `t1l_ec`, `t1l_ffe`) in both simulators,
`make coverage` holds each block to the target on its own, `make formal` runs
the T1L proofs beside Amlune-EQ's, and `make mutants` runs the T1L table
`dv/mutants/t1l_mutants.tsv` beside Amlune-EQ's. `make synth-t1l` synthesizes
the T1L receiver alone at 60 MHz, and `make synth` runs both blocks.
`make sweep` runs more seeds of two converged 1,000 m tests in SLAVE role,
400 of the MSE at 2.4 Vpp and 80 of the echo cost at 1.0 Vpp, and holds TRACK
to symbol 1,572,864 on 81 of the 2.4 Vpp seeds. It runs in the simulator
only, because in Verilator it would take hours. Its failing runs are in the
known-issues list too. It took 17 minutes on 8 cores, with a few other runs beside it.

### Features

- Front end with the slot counter and frame check on `adc_valid`, offset
  removal, an AGC that settles on the far end (SLAVE) or the echo (MASTER) and
  then steps only on clipping, a digital gain that undoes every PGA step from
  the end of settling until IDLE (the echo back-off included), echo
  subtraction with headroom, and a signal detect on the line-referred level of
  the echo-cancelled sample.
- Echo canceller with 64 taps after a programmable bulk delay on eight
  add/subtract lanes, a first-order tail section, a direct gear on the
  echo-cancelled sample and a decision-directed gear on the slicer error with
  the FFE-filtered local symbols, and a converged flag.
- 16-tap direct-form FFE on two filter and two update multipliers, fixed
  cursor, presets per cable class with a scale for a far end below the
  presets' level, every free tap updated each symbol in TRAIN.
- 16-tap DFE by add and subtract, far-end tail section, adaptive slicer level,
  MSE estimate and a count of nonzero decisions.
- Mueller-Muller timing recovery with a per-class bias, a SLAVE loop with two
  gears and a one-code-per-frame limiter, the MASTER phase register stepped one
  code at a time with an echo re-adapt dwell, and a 512-cycle reset walk.
- Sequencer with IDLE, AGC, TRAIN, ECHO and TRACK in both roles, preset
  retries, ECHO timeout and restart, retrain on an MSE alarm with the echo taps
  kept, signal loss, and update decimation in TRACK.
- APB4 registers with byte strobes, error responses, W1C interrupts, sticky
  saturation and frame flags, software tap write and a one-cycle shadow
  capture of all 100 coefficients read through an index.

### Measured results

Every figure below was measured by the test or target named beside it with
the reset configuration, on the committed cable and echo responses and the
noise of the specification (section Analog front-end models). The targets are
those of the customer's requirements for this block. Rows marked missed are
also in the known issues below. The two simulators give the same figures in
`make test`, and `make sweep` runs in the simulator only.

| Target | Measured | Measured by |
| --- | --- | --- |
| Converged MSE within 1 dB of the MMSE bound of a 16/16-tap FFE/DFE, 1,000 m | Missed on some seeds. Converged as the seeded tests measure it (the mean of `mse` over TRACK symbols 262,144 to 524,288, which must be within 0.2 dB of the mean over symbols 131,072 to 262,144), with the standard hybrid at g = 1, whose echo at phase 64 is 12 dB over a 1.0 Vpp far end and 4.4 dB over a 2.4 Vpp far end: SLAVE at 1.0 Vpp 0.71 to 1.32 dB over the bound of -20.21 dB on six seeds, within 1 dB on four. Missed on every seed: SLAVE at 2.4 Vpp 1.93 to 4.36 dB over -27.69 dB on the 394 of 405 seeds that converge, MASTER at 1.0 Vpp 1.11 to 2.70 dB over the bound at the phase in use with 0 to 170 wrong decisions (five seeds), MASTER at 2.4 Vpp 2.28 to 7.63 dB over (five seeds). On the other eleven SLAVE seeds at 2.4 Vpp the MSE still falls by 0.21 to 0.28 dB between the windows (eight seeds) or rises by 0.20 to 0.27 dB (three). At 2.4 Vpp the MSE also moves after the measure. Held to TRACK symbol 1,572,864, 33 of 81 seeds have a later window of 262,144 symbols more than 0.2 dB from the converged MSE, up to 0.55 dB below it on 32 and up to 0.45 dB above it on three (two seeds do both), with no wrong decision. On one of them (seed 10197) the mean over 65,536 symbols is more than 0.5 dB over the converged MSE from TRACK symbol 655,360 to 851,968 and reaches 1.06 dB over it. The shorter measure of the first tests (65,536 symbols after 131,072 of TRACK, one seed each) gives 0.90 dB over for SLAVE at 1.0 Vpp and -20.66 dB against -27.43 dB for MASTER at 2.4 Vpp at phase 64 | `make test`: `t1l/target_mse_*`, `t1l/master_1000m_2v4`. `make sweep`: `t1l/target_mse_slave_1000m_0_2v4_s6` to `_s405`, `_h1` to `_h81` |
| Echo costs at most 0.5 dB of MSE, echo 12 dB over the far-end signal, 1,000 m | Missed on some seeds. Converged as above: SLAVE at 1.0 Vpp 0.20 to 0.77 dB on the 70 of 86 seeds where both runs converge, within 0.5 dB on 59. The run without the echo converges on every seed, 0.44 to 0.56 dB over the bound. On the other 16 seeds the run with the echo does not converge. On ten of them its MSE still falls, by 0.21 to 0.47 dB between the windows, and the cost reads 0.28 to 0.58 dB. On six it rises, by up to 0.56 dB, and the cost reads 0.43 to 1.11 dB. MASTER at 1.0 Vpp -0.61 to 0.72 dB on five seeds, within 0.5 dB on two, while on two the run without the echo ends 1.71 and 2.70 dB over the bound and gives no reference. At 2.4 Vpp the run without the echo ends 1.81 to 6.88 dB over the bound on every seed, so no seed gives a clean reference (SLAVE 0.23 to 1.13 dB, MASTER -3.78 to 4.31 dB). The shorter measure of the first tests gives 0.28 dB (SLAVE) and 0.48 dB (MASTER) at 1.0 Vpp | `make test`: `t1l/target_echo_*`. `make sweep`: `t1l/target_echo_slave_1000m_0_1v0_s7` to `_s86` |
| SER below 1e-5 over 2,000,000 symbols, 1,000 m, both roles and levels | 0 errors at 2.4 Vpp in both roles, 8 errors (4.0e-6) for SLAVE at 1.0 Vpp. Missed for MASTER at 1.0 Vpp: 175 errors (8.75e-5), after TRACK 85,301 symbols from the far end's start | `make test`: `t1l/target_ser_*` |
| SLAVE `rx_ready` within 150,000 symbols of the far-end signal and TRACK within 150,000 symbols of `tx_active`, 1 m to 1,000 m at -100, 0 and +100 ppm, three seeds | every one of the 72 runs reaches `rx_ready` within 7,666 to 16,079 symbols and TRACK within 19,943 symbols. 71 runs then decide every one of the 16,384 symbols after lock right, and one run (10 m, 1.0 Vpp, first seed) locks at a wrong equalizer point with 11,194 wrong decisions | `make test`: `t1l/target_startup_slave_*` |
| MASTER TRACK within 150,000 symbols of the far-end signal after at most 30,000 symbols of ECHO, 1 m to 1,000 m, three seeds | every one of the 24 runs reaches TRACK within 82,829 symbols of the far end after at most 24,576 symbols of ECHO, four of them after a preset retry that moves the phase half a symbol. 20 runs then decide every one of the 16,384 symbols after lock right. Missed on 4 runs, which make 2 to 488 wrong decisions after lock (200 m, 800 m and twice 1,000 m) | `make test`: `t1l/target_startup_master_*` |
| Coefficient updates on at most one symbol in 16 in TRACK | 4,095 of 65,535 symbols carry an update of any coefficient (EC, FFE, DFE, both tails, level), one in 16.0, the closest two 16 symbols apart, on all four runs (1 m and 1,000 m, both roles). The MASTER 1,000 m run at 1.0 Vpp fails its own check of the decisions in the window, with 36 wrong | `make test`: `t1l/target_power_*` |
| Constant latency L | 48 cycles on every checked decision of every test, in every state, role and gear | `make test`: scoreboard of every `t1l` test |
| 60 MHz at the ASAP7 slow corner | 53,906 cells, 7,016.2 um², worst setup slack +7,864.8 ps (an APB input through the register decode into a DFE tap accumulator), no memory | `make synth-t1l` |
| 90 % line and branch coverage of the T1L RTL | 99.2 % of lines (1,432 of 1,443) and 98.5 % of branches (796 of 808), with only the packages and interfaces excluded, and 30 of 30 T1L cover points | `make coverage` |
| 30 planted faults, at most two waived, half in control logic | 30 killed by their tests (15 rows on control logic), none waived. Four rows left the table when their lines were rewritten and were drawn again (see `dv/mutants/mutants.rst`) | `make mutants` |
| Formal properties | the sequencer is in IDLE in the cycle after a disable, a restart or a frame error (unbounded) and reaches IDLE or TRAIN within its bound after signal loss or an MSE alarm (bounded, 96 cycles), the latency is the same in every state, role and gear (unbounded), and `pi_code` moves by at most one code per frame, reset included (step unbounded, power-up and reset walk bounded to 530 cycles): all proved | `make formal` |

### Known issues

The tests below fail on the design as it stands. They stay in the suites and
are listed in `dv/tests/known_failures.txt`. Each missed target had two rounds
of design work, unless its row says otherwise, and the best figure is given.

| Item | Reason |
| --- | --- |
| Converged MSE on 1,000 m at 2.4 Vpp (`t1l/target_mse_slave_1000m_0_2v4`, `_s1` to `_s405`, `_h1` to `_h81`, `t1l/slave_1000m_p100_2v4`, `t1l/master_1000m_2v4`) | With the echo of the standard hybrid, the SLAVE MSE ends 1.93 to 4.36 dB above the bound on the 394 of 405 seeds that converge, and on the other eleven it still falls (eight) or rises (three) at the end of the measure. Of the seeds that converge, the 18 that start from preset class 3 end 1.93 to 2.29 dB above, and the 376 that start from class 2 end 3.09 to 4.36 dB above. MASTER at phase 64 ends 6.8 dB above. No run makes a wrong decision. The reference receiver on the same samples reaches -27.40 dB. A mode in which the FFE postcursors and the DFE taps trade against each other has time constants above 100,000 symbols at the training step, so the floor that the preset leaves stays. Presets designed for that mode, with a longer lock dwell, reached -25.37 dB for MASTER at 2.4 Vpp but cost decisions at 1.0 Vpp. The MSE can also rise late in TRACK, by about 1 dB for about 200,000 symbols on one of 81 seeds held longer, and on others it moves by less, most often down (see the target row). The rise comes from the offset loop. In TRACK it takes only the ADC code of each update strobe (one symbol in 16 at the reset `DECIM`) at the step shift of 14, so its estimate averages one code in 16 and its error changes over about 262,144 symbols, the loop's time constant there. No later loop removes the DC that this leaves at the slicer. In a probe that held the estimate at 0 in TRACK, which is not in the project, seed 10197 converged lower and its MSE stayed steady up to TRACK symbol 1,572,864. An offset loop that takes every code in TRACK at a smaller step would hold the estimate closer, and is not built. |
| MASTER runs on 1,000 m after a preset retry (`t1l/target_mse_master_1000m_0_1v0`, `_0_2v4`, each also `_s1` to `_s5`, `t1l/target_ser_master_1000m_0_1v0`, `t1l/target_power_master_1000m_0_1v0`, `t1l/corner_max_echo_master`, `t1l/target_startup_master_1000m_0_1v0_s3`) | In the MASTER role the phase is fixed, and where the far-end cursor falls about half a symbol from the FFE's fixed cursor tap, TRAIN stays at -9 to -11.5 dB from every preset. Each preset retry now moves the phase half a symbol, so these runs reach TRACK within 85,301 symbols, but at the moved phase they make 6 to 175 wrong decisions (SER 8.75e-5 over 2,000,000 symbols at 1.0 Vpp) and end 1.1 to 7.6 dB above the bound, converged over the seeds. On the worst seed (2.4 Vpp, phase 78) the reference receiver itself reaches only -15.01 dB. A phase search with a finer step than half a symbol is not built. |
| Wrong decisions after lock (`t1l/target_startup_slave_10m_0_1v0_s1`, `t1l/target_startup_master_200m_0_2v4_s2`, `_1000m_0_1v0_s1`, `_800m_0_1v0_s3`, `t1l/slave_1000m_m100_1v0`) | The MSE criterion of lock passes while 2 to 11,194 of the 16,384 decisions after lock are wrong (2 of 100,000 for SLAVE at -100 ppm). On the SLAVE 10 m run and the MASTER 200 m and 800 m runs the preset class is chosen from a line-level window that started before the far end and reads several dB low, so the class is one or two too high. On 10 m the timing bias of that class then settles the phase past the half-symbol point, and every decision belongs to the next symbol. The two-error runs on 1,000 m sit within 1.3 dB of the reference receiver and are noise events at the bound. |
| Converged MSE on 1,000 m at 1.0 Vpp, SLAVE (`t1l/target_mse_slave_1000m_0_1v0_s2`, `_s5`) | 1.19 and 1.32 dB over the bound of -20.21 dB against the target of 1 dB, on two of six seeds. On both the mean rises by 0.23 dB from the first window to the second, so the MSE still creeps up late in TRACK and fails the convergence check too. A probe that held the offset estimate at 0 in TRACK, which is not in the project, brought both within 1 dB of the bound (one of them with 2 wrong decisions), so the offset loop described in the 2.4 Vpp row is the likely cause. The reference receiver reaches -19.95 dB there. This target had no design round of its own. It was found missed when the seeds were added. |
| Echo cost at 1.0 Vpp (`t1l/target_echo_slave_1000m_0_1v0_s1` to `_s3`, `_s5`, `_s10`, `_s15`, `_s23`, `_s25`, `_s27` to `_s29`, `_s38` to `_s40`, `_s42`, `_s44`, `_s46`, `_s49`, `_s51` to `_s53`, `_s57`, `_s63`, `_s64`, `_s68`, `_s73`, `_s75`, `t1l/target_echo_master_1000m_0_1v0_s1`, `_s4`, `_s5`) | SLAVE 0.20 to 0.77 dB where both runs converge, over 0.5 dB on 11 of those 70 seeds. On 16 more seeds the run with the echo fails the convergence check. On ten its MSE still falls at the end of the measure, and on six it rises by up to 0.56 dB, so the MSE with the echo can creep up late in TRACK, and the cost read there reaches 1.11 dB. MASTER 0.72 dB on one seed, and on two the run without the echo ends 1.71 and 2.70 dB over the bound and gives no reference. This target had no design round of its own. It was found missed when the seeds were added. |
| Echo cost at 2.4 Vpp (`t1l/target_echo_slave_1000m_0_2v4`, `_s1` to `_s5`, `t1l/target_echo_master_1000m_0_2v4`, `_s1` to `_s5`) | 1.30 dB and 1.00 dB on the first seed against the target of 0.5 dB, and on the added seeds the run without the echo ends 1.81 to 6.88 dB over the bound, because of the MSE floor in the first row, so no seed gives a clean reference. |
| MASTER phase write of 16 codes in TRACK on 1,000 m (`t1l/t3_master_phase_write_1000m_1v0`, `_2v4`) | After the walk the MSE is 2.1 dB (1.0 Vpp) and 5.9 dB (2.4 Vpp) worse than before it, against 1 dB plus the change of the bound, and the 1.0 Vpp run makes 7 wrong decisions in the 50,240 checked. |
| Checkers right after a reset | In the simulator, a planted assertion failure written with `disable iff (!rst_n)` fired on only 4 of 8 transfers completed in the first cycle after reset, so the checkers that use that form can miss a failure there. The port checker puts `rst_n` in each antecedent instead. The other checkers were not changed, and Verilator was not checked for this. |
| Lock before `rx_ready` | The specification does not say whether `lock` implies `rx_ready`, and a bound checker asserts that it does. With `LOCK_DWELL` set below `READY_DWELL` a MASTER link on 100 m locks 527 cycles before `rx_ready` and the assertion fires. With the reset values `rx_ready` always comes first. |
| Back-off in a retrain | A retrain stays in TRAIN and runs the echo canceller's direct gear beside the training. If the local transmitter starts for the first time on a link during such a retrain, the gain back-off waits until the link next enters ECHO, and until then the AGC's clip steps keep the echo in range. No test covers this. |
| Cable model | The insertion loss of the cable model follows the formula that the specification attributes to IEEE Std 802.3cg-2019, Clause 146, which was not checked against the clause's text. |

### Not built yet

The layout of the T1L receiver and its release come later. Its synthesized
size is above the plan's guideline of 40,000 cells for one layout block.
