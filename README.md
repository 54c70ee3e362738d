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

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL, file list `rtl/amq_eq.f`, top `amq_eq` |
| `dv/` | testbench, reference model, checkers, tests, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design notes |
| `syn/` | timing constraints, synthesis settings, and the layout settings and constraints of the units in `syn/pnr/` |
| `sw/` | C register header |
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

The test command of the continuous integration is `make ci`. It needs Python
3 with NumPy and SciPy, Verilator, slang and the tools of `tools/`. `make pnr`
also needs OpenROAD-flow-scripts with its ASAP7 platform in `$FLOW_HOME`.
The tests run on every core unless you set `JOBS` (for example `JOBS=4 make ci`). `make ci` took 46 minutes on 8 cores that a second full `make test` and a `make pnr` shared at the same time, so it was not timed on an idle machine, and whether it stays within half an hour there is not known.

## Features

- Fixed latency of 12 cycles from `adc_data` to the decision ports in every
  state, gear, pruning state and tone cell state.
- Front end with offset removal, AGC with window, dead bands and clip limit,
  signal detect referred to the line, gain compensation of every AGC step after
  lock, a baseline-wander predictor from the decisions with an adaptive gain
  and trim, and a long-run detector.
- 16-tap transposed FFE with 14-bit coefficients, per-tap power-down with
  operand isolation, preset load per cable class, and one time-shared LMS
  engine with squash of updates in flight.
- 10-tap DFE from add and subtract with a one-cycle tap-1 loop,
  adaptive-threshold slicer, error, erasure with a guard window, MSE estimate
  and MLT-3 decoding.
- Mueller-Müller timing recovery on the samples before the FFE with an
  amplitude-proportional bias, two gears, a one-code phase-step limiter, a hold
  that keeps the frequency turning, and a reset walk of `pi_code` to 0.
- Two tone cells (NCO, interpolated sine table, leaky complex LMS weight,
  second-order PLL with a narrow crossing gear driven by a learned drift, and a
  coast on the measured slope of the word through the centre of a crossing)
  and a 64-bin windowed Goertzel scan, whitened against the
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
are those of the customer's requirements, and every figure was taken with the
reset configuration, pruning and decimation included.

| Target | Measured | Measured by |
| --- | --- | --- |
| Latency constant in every mode | exactly 12 cycles on every checked decision, in TRAIN, TRACK, before and after decimation, in every pruning state and after a failed prune step | `make test`: scoreboard of every top-level test, `top/loops_latency`, `top/latency_prune` |
| Converged MSE within 1 dB of the 16/10-tap MMSE bound, 100 m | -23.85 dB against a bound of -23.98 dB (0.13 dB over) with every tap live; -23.84 dB against -23.94 dB (0.10 dB over) after the prune policy has ended with 23 of 26 taps live | `make test`: `top/accuracy_100m`, `top/power_accuracy_100m` |
| SER below 1e-5 over 2,000,000 symbols, 100 m | 0 errors in 2,000,000 symbols at +200 ppm, transformer at 100 kHz, both before the policy ends and after it, with 23 taps live | `make test`: `top/ser_100m`, `top/power_ser_100m` |
| Two drifting tones each suppressed by 25 dB within 40,000 symbols, 10 m and 100 m | 35.7 to 41.9 dB for each tone on all 16 runs: 10 m and 100 m with at least five seeds each, a tone at a quarter of the symbol rate, and acquisition at -200 and +200 ppm | `make test`: `top/tone_target_*` |
| Lock within 250,000 symbols, 1 m to 100 m, ±200 ppm | every one of 63 runs locks, in 14,907 to 22,886 symbols: 100 m at ±200 ppm with amplitude 95 % and 105 % (five seeds per corner), 1 m, 10 m, 50 m and both loss variants at ±200 ppm (three seeds each), one run on each other cable, and a second seed at 1 m, +200 ppm and amplitude 105 %. Worst per cable: 100 m 18,956, 90 m loss variant 22,886, 65 m 21,858, 50 m 16,947, 30 m loss variant 16,945, 10 m 17,638, 1 m 17,871. The startup schedule's worst case is 210,802 symbols | `make test`: `top/startup_*` |
| At most 9 of 26 taps live and coefficient updates on at most 1 symbol in 16, 10 m | 2 of 26 taps live (the cursor and DFE tap 1) and coefficient enables (FFE, DFE, level and BLW) in 0.0625 of the cycles, exactly one in 16, on all 19 runs (standard and quiet noise, -200, 0 and +200 ppm, three seeds each), with 0 decision errors over 1,048,576 symbols after the policy ends. The tone cells change no weight there, because no tone is present | `make test`: `top/power_10m*` |
| 8 ns at the ASAP7 slow corner | 77,247 cells, 10,188.0 um², worst setup slack +1,213.4 ps (the gear flag of tone cell 0's detector into its drift register), no memory over 4,096 bits | `make synth` |
| Layout of every unit at 8 ns, slow and fast corners | every unit routed with no unrouted net and no router DRC or antenna violation, worst setup slack +432.2 ps (WC) and worst hold slack +13.5 ps (BC) per unit, +1,966.3 ps and +13.5 ps for the routed units together, each routed netlist proved equal to its RTL | `make pnr` |
| Netlist of the whole design | `top/manual_100m_0` passes on the synthesized netlist, and after a reset from X every control output is known | `make pnr` |
| 90 % line and branch coverage | 98.7 % of lines (2,141 of 2,169), 96.7 % of branches (1,119 of 1,157), 32 of 32 cover points, with only the packages and interfaces excluded | `make coverage` |
| 30 planted faults, at most two waived | 28 killed by their tests, M04 and M35 proved equivalent, none waived | `make mutants` |
| Formal properties | retrain and signal-loss bounds, the outcome of a BLIND round and the IDLE hold-off, FFE latency in every pruning state, one PI code per cycle from an unknown start with the single power-up jump, tone lock only above the threshold and after the confirmation dwell, the crossing gear only in tracking, the learned drift held while the cells are merged, and a coasting cell only in tracking and without PLL steps: all proved | `make formal` |

## Physical design

Synthesis of the whole design (`make synth`) keeps every unit as a module of
its own and times it at the ASAP7 slow corner (WC) against the constraints of
`syn/amq_eq.sdc`. Slack is the worst setup slack over the register inputs of
the unit, and the reg-reg column leaves out the paths that start at a port.

| Unit | Cells | Registers | Area (um²) | Setup slack (ps) | Reg-reg setup slack (ps) |
| --- | --- | --- | --- | --- | --- |
| `u_fe` | 6,258 | 635 | 796.3 | +3,149.0 | +3,149.0 |
| `u_ffe` | 12,263 | 1,343 | 1,626.2 | +3,397.7 | +4,533.8 |
| `u_rfi` | 20,951 | 1,824 | 2,735.2 | +1,213.4 | +1,213.4 |
| `u_dfe` | 6,731 | 776 | 863.1 | +1,414.4 | +3,797.9 |
| `u_tr` | 2,280 | 373 | 305.8 | +3,715.1 | +4,594.1 |
| `u_acq` | 17,055 | 2,014 | 2,382.3 | +4,144.3 | +4,144.3 |
| `u_seq` | 4,301 | 326 | 499.4 | +2,753.5 | +4,330.7 |
| `u_regs` | 7,397 | 1,422 | 978.2 | +2,788.7 | +6,520.5 |
| whole design | 77,247 | 8,713 | 10,188.0 | +1,213.4 | |

The worst path runs from the gear flag of tone cell 0's detector into its
drift register. The verdicts on the distance between the two cells' words
are registered, so no comparison of both words reaches the oscillator's
adders. The worst slack of the paths to the outputs is +3,607.3 ps, the
layout estimate of synthesis meets the clock with 1,478 ps to spare, and the
only inferred memory holds 248 bits.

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
| `amq_fe` | 6,090 | 770.9 | 848.5 | +1,315.5 | +24.3 | +1,404.4 | +17.5 | 7,755 | 0 | equivalent |
| `amq_ffe` | 10,749 | 1,445.3 | 1,586.0 | +2,581.7 | +60.0 | +3,692.9 | +17.5 | 13,862 | 0 | equivalent |
| `amq_rfi` | 19,890 | 2,576.8 | 2,777.9 | +521.3 | +57.4 | +1,179.8 | +15.2 | 25,241 | 0 | equivalent |
| `amq_dfe` | 6,643 | 859.3 | 943.3 | +2,359.3 | +62.1 | +3,558.4 | +17.1 | 8,362 | 0 | equivalent |
| `amq_tr` | 2,289 | 304.5 | 341.4 | +2,605.1 | +30.5 | +3,701.0 | +14.3 | 2,919 | 0 | equivalent |
| `amq_acq` | 17,123 | 2,378.0 | 2,505.2 | +2,984.7 | +55.5 | +3,885.6 | +13.5 | 21,350 | 0 | equivalent |
| `amq_seq` | 4,176 | 492.4 | 590.8 | +432.2 | +60.9 | +988.5 | +17.8 | 6,187 | 0 | equivalent |
| `amq_regs` | 7,073 | 922.3 | 1,335.4 | +1,455.5 | +31.7 | +1,676.6 | +17.4 | 12,705 | 0 | equivalent |

Cells and synthesis area are those of the unit netlist, and placed area is the
standard-cell area after layout, buffers and repair included. Slacks are
taken on the extracted wires of the routed unit. DRC counts the router's
violations, and no net has an antenna violation. The equivalence checker
proves each routed netlist equal to the RTL of its unit.
The `amq_rfi` row was laid out before the coast of passing tone cells was
added, and `make pnr` has not been run on it since. The synthesis table above
includes the coast.

Timed together, the routed units have a worst setup slack of +1,966.3 ps at WC
and +3,839.1 ps at BC, and a worst hold slack of +28.6 ps at WC and +13.5 ps
at BC. The whole-design netlist of `make synth` runs in the simulator with
the platform's cell models and without the checkers and probes that bind into
the RTL: it passes `top/manual_100m_0`, and `dv/tb/tb_reset_x.sv`, which starts
every register at X, finds every control output known after reset. `make pnr`
took 28 minutes on 8 cores shared with other runs, with the flow on 3 of them,
and `build/pnr/summary.txt` gives the time of every step.

## Release

This version is not release 1.0. Every feature of the requirements is built,
and the accuracy, SER, startup, interference and power targets hold on every
seed of their tests. Two seeds of a slow crossing of two tones still cost
decisions or suppression, a tone just below half the symbol rate is not
locked, and a far-end amplitude step of 1.5 dB or more in TRACK on 100 m still
costs decisions, as the list below says.

## Known issues

Tests that fail on the design as it stands stay in the suites. They are listed
in `dv/tests/known_failures.txt`, which the test runner reads so that they do
not fail `make ci`, and below. Each target of the requirements that a listed
test misses is named in its row.

| Item | Reason |
| --- | --- |
| `top/tone_cross_slow_s4`, `_s5` | Two tones crossing at 5 kHz/ms, seeds 4524 and 4525. Both passed with the slope coast of the tone cells alone, but on the integrated design 6 decisions are wrong inside the crossing window on the first, and on the second tone 0 is 24.7 dB down at 78.0 kHz apart, just outside the window, with wrong decisions. The other 38 crossing lines pass. |
| `top/nyquist_tone` | A tone at 62.45 MHz, just below half the symbol rate, on 10 m in TRACK. No cell word passes half the symbol rate, as the test checks, but no cell reports lock within 60,000 symbols, because the scan hands over bins far from the tone (about 7.8 and 45 MHz) and the cells are freed again. The test passed with the tracking proportional shift of the timing loop at 9. At 9 the loop is damped only to about 0.35 on 1 m, where the detector slope is lowest, so the phase settles more than 4 codes off the detector zero on three of eight seeds at +200 ppm and amplitude 105 %, and a weak tone (`top/tone_weak`) and an amplitude-modulated tone (`top/tone_am_bursts_s2`) fail to lock, so the reset value is 8. The same test on a second seed passes. |
| `top/loops_amplitude_step_100m_p3`, `_100m_m3`, `_100m_m1p5` | A far-end amplitude step in TRACK on 100 m. The DFE taps there add up to about 1.7 times the level, so after a +3 dB step about 0.41 of that sum is left as postcursor error while the level and the taps follow with a time constant of about 16,000 symbols. 6,888 decisions are wrong after +3 dB, 9,787 after -3 dB and 6 after -1.5 dB. The -1.5 dB step passed until the first reset of the testbench grew to the 128 cycles that the specification asks after power-up, which moved the step against the data. The first wrong decision can come within a few symbols of the step, before any loop driven by the decisions sees it. |
| Wires between units | The units are laid out apart and never placed in one floorplan, so the timing of the routed units together takes the wires between them as ideal, and the clock trees of the units are not balanced against each other. |
| MSE port below 64 LSB | At -46 dB the port holds about 6 LSB, so its own resolution approaches the specification's 0.5 dB tolerance, which therefore starts at 64 LSB. |
