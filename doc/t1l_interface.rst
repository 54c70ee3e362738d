T1L receiver interface specification
====================================

The T1L receiver (top ``amq_t1l``) is the receive DSP of one 10BASE-T1L port.
It takes one 10-bit ADC sample per PAM-3 symbol at 7.5 MBd and the symbols
that the local transmitter sends on the same pair, cancels the echo of the
local transmitter, equalizes the far-end signal of up to 1,000 m of cable and
delivers one ternary decision per symbol at a fixed latency. It steers the
PGA and, in the SLAVE role, the clock phase of the analog front end, and
software reaches it through an APB4 slave on the same clock. This document
states what you see at the ports and registers, with enough detail to verify
the block from it. The block is independent of Amlune-EQ and builds from its
own file list, ``rtl/amq_t1l.f``.

Clock and symbol frame
----------------------

The block has one clock, ``clk``, at 60 MHz, which is eight cycles per symbol.
There is no second clock and no clock crossing. One ADC sample arrives per
symbol, qualified by ``adc_valid``, which is high in exactly one cycle of
eight.

Cycle i is the clock period that follows rising edge i. The values on
``adc_data``, ``tx_symbol`` and ``tx_active`` in a cycle i with ``adc_valid``
high are captured at the end of cycle i. The eight cycles that follow are the
symbol frame of that sample, and cycle i + 1 + s is slot s of the frame (slot 0
to slot 7). Samples are numbered n, so frame n follows the capture of sample n.
Every unit works on a fixed schedule within the frame, so the arithmetic is
shared over the eight cycles.

Frame check
~~~~~~~~~~~

The first ``adc_valid`` after reset aligns the slot counter. From then on, an
``adc_valid`` in any slot other than slot 7, or a slot 7 that passes without
``adc_valid``, is a frame error. On a frame error the block:

* sets ``STICKY_FLAGS.FRAME_ERROR`` and the interrupt status bit
  ``FRAME_ERROR``;
* drops the sample of an early ``adc_valid``, which is itself the error, and
  realigns the slot counter on the next ``adc_valid``, so slot 0 follows it;
* treats the error as signal loss, so the sequencer returns to IDLE.

The check is armed again by the next ``adc_valid``, so an ADC that stops gives
one frame error, not one per frame.

Roles
-----

10BASE-T1L uses loop timing. ``CTRL.ROLE`` selects the role, normally from
auto-negotiation, and the sequencer takes it when it leaves IDLE.

SLAVE
    The clock generator of the analog front end follows ``pi_code``, so
    ``clk``, the ADC and the transmit DAC all run on the recovered far-end
    timing. The timing loop steers ``pi_code``. Because the ADC and the DAC
    move together, the echo path is fixed relative to ``clk``. The far-end
    frequency offset is up to ±100 ppm, which is 0.0128 codes per symbol.

MASTER
    ``clk`` comes from the local reference and the far end is loop-timed, so
    the far-end signal has no frequency offset and a fixed phase. ``pi_code``
    sets only the ADC sampling phase. It follows the phase register
    ``MASTER_PHASE``, apart from the half-symbol move of a MASTER preset retry
    (see Transitions), and there is no timing loop. The timing detector still
    runs and its mean is readable in ``TR_MEAN``, so software can choose the
    phase.

``pi_code`` has 128 codes per symbol, so one code is 1.0417 ns, and it wraps
modulo 128. In every role and state, reset included, ``pi_code`` changes by at
most one code (modulo 128) per frame, so two changes are at least 8 cycles
apart. The only exception is the power-up force described under Reset.

A new ``MASTER_PHASE`` is approached one code at a time, counting up or down
and never across the wrap between 127 and 0, because ``adc_valid`` stays on
``clk`` and a step across the wrap would sample one far-end symbol twice or
skip one. In IDLE and ECHO the phase steps one code per frame. In TRAIN and
TRACK each step is followed by a dwell of ``PHASE_DWELL`` symbols, in which the
echo canceller updates on every frame and the MSE alarm is held, because one
code moves the echo by up to -17 dB relative to the far end at 1,000 m.
``STATUS.PHASE_BUSY`` is high in TRAIN and TRACK from a step until its dwell
ends, and low during the steps of IDLE and ECHO and of a preset retry's move,
which take no dwell. The interrupt status bit ``PHASE_DONE`` is set when
``pi_code`` has reached ``MASTER_PHASE`` and the last dwell has ended.

Ports
-----

All outputs are driven by registers, except ``dec_valid``, which is the AND of
a register and the frame-alignment register, so that no decision is shown in
the cycle after an early ``adc_valid``. All inputs are sampled on the rising
edge of ``clk``.

==============  =====  =====  ========================================================
Port            Width  Dir    Description
==============  =====  =====  ========================================================
``clk``         1      in     Clock, 60 MHz, eight cycles per symbol
``rst_n``       1      in     Synchronous reset, active low
``adc_data``    10     in     ADC sample, two's complement, valid with ``adc_valid``
``adc_valid``   1      in     ``adc_data`` holds a new sample, one cycle in eight
``pga_gain``    5      out    PGA gain code, gain in dB = code - 16
``pi_code``     7      out    Phase code, 128 codes per symbol
``tx_symbol``   2      in     Symbol that the local transmitter sends in this symbol
                              period, two's complement, valid with ``adc_valid``
``tx_active``   1      in     The local transmitter is on, valid with ``adc_valid``
``dec_valid``   1      out    ``dec_symbol`` holds a new decision, one cycle per frame
``dec_symbol``  2      out    Ternary decision, two's complement
``rx_ready``    1      out    The receiver has trained, the local transmitter may start
``lock``        1      out    Decision-directed lock, high exactly in the TRACK state
``mse``         16     out    Slicer MSE estimate, see Number formats
``irq``         1      out    OR of the enabled interrupt status bits
``paddr``       12     in     APB byte address, bits 1:0 ignored
``psel``        1      in     APB select
``penable``     1      in     APB enable
``pwrite``      1      in     APB write
``pwdata``      32     in     APB write data
``pstrb``       4      in     APB byte strobes
``pprot``       3      in     APB protection, accepted and ignored
``prdata``      32     out    APB read data
``pready``      1      out    APB ready, low in reset, high otherwise
``pslverr``     1      out    APB error response
==============  =====  =====  ========================================================

Ternary symbols are two's complement: +1 is 01, 0 is 00 and -1 is 11. The
block never drives 10 on ``dec_symbol``, and ``tx_symbol`` must never be 10.
While ``tx_active`` is low the block takes ``tx_symbol`` as 0.

Number formats
--------------

A format sI.F is a two's complement number with I integer bits besides the sign
and F fractional bits. UI.F is unsigned. Values are in units of the ADC full
scale, so the ADC code c stands for c/512.

==================  =====  =======  ===================================================
Quantity            Bits   Format   Notes
==================  =====  =======  ===================================================
ADC sample          10     s0.9     code c is c/512
Conditioned sample  14     s3.10    x(n) after offset removal and digital gain
Echo estimate       14     s3.10    subtracted from x(n)
Echo-cancelled      14     s3.10    x_c(n) = x(n) - echo(n), the FFE and timing input
EC coefficient      16     s3.12    sample units per symbol
FFE coefficient     16     s3.12
Equalized signal    16     s3.12    f(n), slicer input y(n) and error e(n)
DFE coefficient     16     s3.12    equalized units per decision
Tail gain           16     s3.12    readback of either tail section
Level A             16     U4.12    slicer level, thresholds at ±A/2
MSE                 16     U-2.18   mean(e²)/A² · 2^18, saturating at 0xFFFF
Digital gain        16     U4.12    10^(d/20) for d dB of compensation
Line level          8      U6.2     mean \|x_c\| at the line, dB below 1 V
==================  =====  =======  ===================================================

Before the echo canceller has converged, x_c carries the residual echo, which
at 1,000 m is up to 12 dB over the far-end signal. The conditioned sample and
x_c have three integer bits for this reason, and a clipped subtraction sets the
saturation flag ``SAT_EC_SUB``. Every narrowing in the block saturates and sets
its bit in ``STICKY_FLAGS``.

Latency
-------

The decision for the symbol whose main sample was presented in cycle i appears
on ``dec_valid`` and ``dec_symbol`` in cycle i + L, with

    L = 48 cycles.

The main sample of a symbol is the one that the FFE cursor tap (tap 3)
multiplies. L holds in every state, role and gear, because none of them adds or
removes a register on the path. With regular ``adc_valid`` it splits into
the front end (4 cycles, x_c(n) in slot 3 of frame n), the look-ahead of the
three precursor taps (24 cycles, x_c(n + 3) in slot 3 of frame n + 3), the FFE
(11 cycles, f(n) in slot 6 of frame n + 4) and the slicer with the output
register (9 cycles, ``dec_valid`` in slot 7 of frame n + 5). The split is
informative only.

``dec_valid`` is high in TRAIN and TRACK, in both roles. In IDLE, AGC and
ECHO it is low, and ``dec_symbol`` keeps its last value. Inside the block the
decision, its error, the level and the MSE reach every adaptive loop in slot 0
of the next frame, so the broadcast in slot 0 of frame k carries the symbol
whose main sample is x_c(k - 6).

Analog front-end models
-----------------------

The testbench stands in for the line, the analog front end and the local PCS.
Its models are fixed here so that the tests, the reference model and the MMSE
bounds all see the same channel. Every voltage is referred to the line, and
1 V at the line is full scale at the ADC at 0 dB of PGA gain. The statistics,
levels, echo taps and bounds in this section are computed by the generators of
the test inputs, which ``make gen-check`` reruns and compares with the
committed files.

Far-end transmitter
~~~~~~~~~~~~~~~~~~~

The far end sends PAM-3 symbols at 7.5 MBd. Its PCS scrambles each 4-bit
nibble with a self-synchronizing scrambler, bit 0 first, and codes the
scrambled nibble into three ternary symbols with the 4B3T code table of
IEEE Std 802.3cg-2019, Clause 146. The coder keeps a running disparity state
between 1 and 4 and picks the positive or negative code group of a pair from
it. The scrambler polynomial is 1 + x^13 + x^33 for a MASTER and
1 + x^20 + x^33 for a SLAVE, and the far end always uses the polynomial of the
role opposite to the block's, so the far-end and local symbol streams are
uncorrelated.

Idle is a run of scrambled zero nibbles. Frames carry 15 preamble nibbles, the
SFD and 64 to 1,518 random octets, low nibble first, with 12 to 96 octets of
idle between frames. The stream delimiters are not modelled, because they do
not change the symbol statistics. The idle stream has these statistics.

.. list-table::
   :header-rows: 1

   * - Statistic
     - Value
   * - Nonzero symbols
     - 68.8 %
   * - Share of +1 among nonzero symbols
     - 50 %
   * - Autocorrelation R(0), R(1), R(2), R(3)
     - 0.688, -0.121, -0.058, -0.058

The negative correlation at small lags is the DC balance of the code. The
bounds and the model use the measured autocorrelation of the idle stream up to
lag 255.

.. list-table:: Transmit levels
   :header-rows: 1

   * - Level
     - Symbol +1 at the line
   * - 2.4 Vpp
     - +1.2 V
   * - 1.0 Vpp
     - +0.5 V

An amplitude tolerance factor scales the level (1.0 by default, 0.85 and 1.05
at the corners). The far end can stop sending and start again, and it can
return with a new phase. While it is away it sends 0 and its PCS pauses. The
testbench keeps every far-end symbol as truth.

Cable
~~~~~

The cable is a parametric loss model whose 1,000 m loss is meant to be the
insertion-loss limit of the 1,000 m link segment of IEEE Std 802.3cg-2019,
Clause 146. For a length L and f in MHz the model's insertion loss is

.. math::

   IL(f) = \frac{L}{1000\,\mathrm{m}}
           \left(12.3\sqrt{f} + 0.1 f + \frac{2.0}{\sqrt{f}}\right)\ \mathrm{dB}

Note that this formula is the model's own. It was entered without the text of
the clause at hand and has not been checked against the clause's equation, so
check it there before you use the cable set as evidence of compliance. The
formula covers 0.1 MHz to 20 MHz. Below 0.1 MHz the last term rolls off
smoothly to its 0.1 MHz value. The square-root term is applied as
exp(-a sqrt(jf)), and the other two terms get a minimum phase. The flat
propagation delay of 5 ns/m is removed, so t = 0 is the start of the symbol at
the far-end transmitter.

The pulse response of one symbol includes the transmit pulse (a rectangle of
one symbol through a critically damped two-pole filter with a 40 ns rise time,
10 % to 90 %) and the receive anti-alias filter (a second-order Butterworth
low-pass at 6 MHz). Each response is stored at 128 points per symbol, one
point per ``pi_code`` step, so the ADC can sample it at any phase.

.. list-table:: Cable set
   :header-rows: 1

   * - Cable
     - Loss at 1 MHz
     - Loss at 3.75 MHz
     - Line level, 1.0 Vpp
     - Line level, 2.4 Vpp
     - Best bound, 1.0 Vpp
     - Best bound, 2.4 Vpp
   * - 1 m
     - 0.01 dB
     - 0.03 dB
     - 8.9 dB
     - 1.3 dB
     - -38.5 dB
     - -46.0 dB
   * - 10 m
     - 0.14 dB
     - 0.25 dB
     - 9.1 dB
     - 1.5 dB
     - -38.4 dB
     - -45.9 dB
   * - 50 m
     - 0.72 dB
     - 1.26 dB
     - 9.9 dB
     - 2.3 dB
     - -37.7 dB
     - -45.2 dB
   * - 100 m
     - 1.44 dB
     - 2.52 dB
     - 10.8 dB
     - 3.2 dB
     - -36.8 dB
     - -44.3 dB
   * - 200 m
     - 2.88 dB
     - 5.05 dB
     - 12.6 dB
     - 5.0 dB
     - -35.0 dB
     - -42.4 dB
   * - 400 m
     - 5.76 dB
     - 10.09 dB
     - 16.1 dB
     - 8.5 dB
     - -31.3 dB
     - -38.8 dB
   * - 600 m
     - 8.64 dB
     - 15.14 dB
     - 19.7 dB
     - 12.1 dB
     - -27.6 dB
     - -35.1 dB
   * - 800 m
     - 11.52 dB
     - 20.18 dB
     - 23.3 dB
     - 15.7 dB
     - -23.9 dB
     - -31.4 dB
   * - 1,000 m
     - 14.40 dB
     - 25.23 dB
     - 26.8 dB
     - 19.2 dB
     - -20.2 dB
     - -27.7 dB
   * - 1,000 m, skin 0.92, dielectric 3, low 0.5
     - 12.62 dB
     - 23.55 dB
     - 25.0 dB
     - 17.4 dB
     - -22.0 dB
     - -29.5 dB
   * - 500 m, skin 1.5, dielectric 3
     - 10.38 dB
     - 18.94 dB
     - 22.1 dB
     - 14.5 dB
     - -25.1 dB
     - -32.6 dB

The line level is the mean magnitude of the far-end signal at the line in dB
below 1 V, as ``LINE_LEVEL`` shows it, sampled at the pulse peak. Note that it
does not tell the length from the transmit level. 1,000 m at 2.4 Vpp and
600 m at 1.0 Vpp are within 0.5 dB of each other.

The two variants scale the three coefficients as named. Both stay inside the
1,000 m formula at every frequency from 0.1 MHz to 20 MHz. The line transformer
is not modelled apart from the coupling high-pass below.

Coupling high-pass
~~~~~~~~~~~~~~~~~~

A first-order high-pass with a corner of 50 kHz acts on the sum of the
far-end signal, the echo and any burst, before the noise is added. The corner
tests use 20 kHz and 100 kHz. The testbench applies it on the sample times as
y(n) = a(n) y(n-1) + x(n) - x(n-1) with a(n) = exp(-2 pi fc (t(n) - t(n-1))).

.. list-table::
   :header-rows: 1

   * - Corner
     - Decay per symbol
     - Time constant
   * - 20 kHz
     - 0.9834
     - 59.7 symbols
   * - 50 kHz
     - 0.9590
     - 23.9 symbols
   * - 100 kHz
     - 0.9196
     - 11.9 symbols

Hybrid echo
~~~~~~~~~~~

The local DAC sends the symbol s(n) presented with sample n during symbol
period n, at the local transmit level. The echo in sample n is

.. math::

   e(n) = g\,V_{local} \sum_{d \ge 0} q(dT + \varphi)\, s(n-d)

followed by the coupling high-pass. Here q is the echo of one local symbol of
amplitude 1 at the ADC, T is the symbol period, and phi is the delay of the
ADC sample after the start of the DAC symbol (64 steps of T/128 in SLAVE role,
``pi_code`` steps in MASTER role). The first tap q(phi) is not zero.

The standard hybrid passes the transmit pulse through a low-frequency mismatch
term (gain 0.6, corner 250 kHz) and a damped resonance (gain 0.4 at
f0 = 1.5 MHz, Q of 1.2),

.. math::

   H(f) = 1 + \frac{0.6}{1 + jf/250\,\mathrm{kHz}}
        + 0.4\,\frac{jf/(1.2 f_0)}{1 + jf/(1.2 f_0) - (f/f_0)^2}

and the echo is received through the anti-alias filter. At phase 64 its first
taps, per volt of local level, are 0.152, 0.176, -0.006, -0.010 and 0.010, and
all its energy lies in the first 64 symbols. Two variants are built on it. One
adds the reflection of a splice 200 m down the cable (reflection coefficient
0.2, through 400 m of cable, 15 symbols later), and the other delays the whole
echo by 20 symbols for the bulk delay.

At g = 1 and 2.4 Vpp sent locally, the echo at phase 64 is 12 dB over a far
end at 1.0 Vpp on the 1,000 m cable, in power at the ADC. The testbench sets g
from a requested echo-to-far-end ratio on the 1,000 m cable at the present
levels, so the maximum echo of 12 dB is reached with the far end at either
level. The echo power depends on the sampling phase by up to 3.4 dB over the
128 phases, and phase 64 is close to its minimum. In MASTER role the echo
therefore changes with every ``pi_code`` step. In SLAVE role it does not.

.. list-table:: Levels on 1,000 m, rms at the line
   :header-rows: 1

   * - Signal
     - 1.0 Vpp
     - 2.4 Vpp
   * - Far end
     - 52.9 mV
     - 127 mV
   * - Echo of the standard hybrid (g = 1)
     - 87.8 mV
     - 211 mV

Noise and bursts
~~~~~~~~~~~~~~~~

White Gaussian noise of 6.0 mV rms is added to every sample at the line,
independent from sample to sample. This is the standard noise that the bounds
assume. The noise comes from the testbench's own seeded generator, so both
simulators see the same stimulus.

Impulsive bursts are damped oscillations that start at switching edges of a
given rate, with a given amplitude, ringing frequency and length, and with the
sign alternating from edge to edge. They pass through the coupling high-pass.

PGA and ADC
~~~~~~~~~~~

The PGA gain follows ``pga_gain`` as the port table gives it, from -16 dB to
+15 dB. The range reaches a 1 m link at 2.4 Vpp with the echo on top (about
-14 dB at the AGC target) and a 1,000 m link at 1.0 Vpp with a 15 % amplitude
tolerance (about +14 dB). The sample presented with ``adc_valid`` in cycle i
is taken at the code that ``pga_gain`` held in cycle i - 16, so a change in any
slot of frame n applies from sample n + 3 on. The ADC code is
clamp(round(512 v), -512, 511), where v is the PGA output in full-scale units,
and codes 511 and -512 count as clipped.

Sampling clock
~~~~~~~~~~~~~~

``adc_valid`` is high one cycle in eight. In the testbench ``clk`` stays uniform
and the physical sampling times are carried as real numbers, because the block
has a single clock. One step of ``pi_code`` is T/128.

In SLAVE role the clock generator follows ``pi_code``. Each step up delays every
later clock edge, ADC sample and DAC symbol by one step, and each step down
advances them. The sample of cycle i is taken 64 steps after the edge of cycle
i, which is also where the DAC symbol starts, so the echo as sampled never
depends on ``pi_code``. The far end runs on its own clock, with the frequency
offset that Roles gives.

In MASTER role ``clk`` runs on the local reference, and the far end is
loop-timed with no offset and a phase that each test draws from its seed. The
sample of frame n is taken at the frame's nominal instant plus ``pi_code``
steps, and the DAC stays on ``clk``. A step across the wrap (127 to 0) would
take the next sample one step after the previous one instead of a symbol later,
so one far-end symbol would be sampled twice, and a step from 0 to 127 would
skip one. The block therefore never steps across the wrap in the MASTER role
(see Roles).

The testbench presents the first sample in cycle 7. It can also shift, drop or
add an ``adc_valid`` strobe, or move strobes by one cycle at random, for the
frame-error tests. It checks that ``pi_code`` changes by at most one code
within any 8 cycles, and it accepts the one power-up force to code 0 in the
first 2,048 cycles.

Truth and bounds
~~~~~~~~~~~~~~~~

The testbench takes as the main sample of a far-end symbol the sample that lies
within half a symbol of the symbol's pulse peak, and the scoreboard checks the
decision for that symbol at latency L after the sample's ``adc_valid`` cycle.
It is the sample that the FFE cursor tap multiplies as long as the equalizer
centres on the pulse peak. Every best phase of the bounds lies between 45 and
64, well inside that half symbol, but a MASTER phase set near 0 or 127 can make
the equalizer decide the neighbouring symbol. The phase of a sample is counted
in steps from half a symbol before that peak, so phase 64 samples the peak.

The MMSE bound is the mean of e^2 over A^2 of a 16-tap FFE with its cursor at
tap 3 and a 16-tap DFE, for the 4B3T symbol statistics, the standard noise and
the quantization of the ADC. The quantization noise is LSB^2/12 referred to the
line at the PGA code that brings the mean magnitude of the far-end signal
alone to 96 codes, which changes the bound by less than 0.01 dB. The bound
leaves out the echo and the coupling high-pass, whose tail the tail sections
cancel. It is given for every cable, both levels and all 128 phases. The SLAVE
target uses the best phase, and the MASTER target uses the phase that the test
sets.

.. list-table:: Bounds on 1,000 m
   :header-rows: 1

   * - Level
     - Best phase
     - Bound at the best phase
     - Bound at phase 64
   * - 1.0 Vpp
     - 47
     - -20.21 dB
     - -19.96 dB
   * - 2.4 Vpp
     - 47
     - -27.69 dB
     - -27.43 dB

The plant's own testbench (suite ``t1l_plant`` of ``make test``) checks each
model of this section against its committed inputs and its definition here.

Test inputs
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tests/cases/t1l_cable_<length>m[_<variant>].txt``
     - Cable pulse responses
   * - ``dv/tests/cases/t1l_echo_hybrid.txt``, ``t1l_echo_splice.txt``, ``t1l_echo_delay20.txt``
     - Echo responses
   * - ``dv/tests/cases/t1l_mmse_<cable>_<level>.txt``
     - Bound by phase, taps and channel at the best phase
   * - ``dv/tests/cases/t1l_pcs_vectors.txt``
     - Scrambler and 4B3T reference vectors for both roles

``gen_t1l_cables.py`` writes the first two kinds and the vectors, and
``t1l_mmse.py`` writes the bounds. A response file has the header keys
``points_per_symbol``, ``points``, ``zero_point`` (the point of t = 0),
``peak_point`` and ``mean_square`` (per unit symbol level, averaged over the
phases for a cable and at phase 64 for an echo), then the values one per line.

Operating states
----------------

======  ========  ===================================================================
Code    State     Behaviour
======  ========  ===================================================================
0       IDLE      Waits for far-end signal detect (SLAVE) or ``tx_active``
                  (MASTER). Every entry re-initializes the adaptive state as
                  a restart does (see Reset). Digital gain at unity.
                  ``dec_valid``, ``lock`` and ``rx_ready`` low.
1       AGC       SLAVE only. The AGC settles on the far-end signal.
2       TRAIN     Preset load, timing acquisition, FFE, DFE, level and far-end
                  tail adapt on every symbol. The echo canceller runs its direct
                  gear whenever ``tx_active`` is high and its converged flag is
                  clear. ``rx_ready`` rises once the MSE stays below
                  ``MSE_READY`` for ``READY_DWELL`` symbols. ``dec_valid`` high.
3       ECHO      SLAVE: entered while ``tx_active`` is high with the converged
                  flag clear. On the first entry of a link the gain backs off.
                  The echo canceller runs its direct gear, the equalizer is
                  frozen and timing holds, ``dec_valid`` is low and
                  ``rx_ready`` stays high. Once the converged flag is set, the
                  equalizer and the timing loop run again in their acquisition
                  gears. MASTER: entered when ``tx_active`` rises, with the far
                  end silent. The AGC settles on the echo alone, then the echo
                  canceller runs its direct gear.
4       TRACK     ``lock`` high. Tracking gears, coefficient updates on one
                  symbol in ``DECIM``. ``dec_valid`` high.
======  ========  ===================================================================

Transitions
~~~~~~~~~~~

The sequencer evaluates the transitions once per frame, in slot 7, so a new
state starts with slot 0 of the next frame. ``CTRL.ENABLE`` = 0, a restart and
a frame error are the exceptions, and they take every state to IDLE in any
slot. After a write that clears ``CTRL.ENABLE`` the sequencer is in IDLE from
the second cycle after the access phase (a restart: see Reset). These and
signal loss are not repeated in the table. Where several rows of one state hold
in the same frame, the first of them in the table wins.

===================  ================================================================
From, to             Condition
===================  ================================================================
IDLE, AGC            SLAVE: far-end signal detect
IDLE, ECHO           MASTER: ``tx_active`` high
AGC, TRAIN           the AGC has settled, and a preset is loaded
TRAIN, TRACK         the MSE below ``MSE_LOCK`` for ``LOCK_DWELL`` symbols in
                     frames with the converged flag set or ``tx_active`` low
TRAIN, ECHO          SLAVE: ``tx_active`` high and the converged flag clear,
                     outside a retrain
TRAIN, TRAIN         preset retry after ``TRAIN_TIMEOUT`` symbols without TRACK,
                     counted from the entry into TRAIN or the last preset load.
                     The preset of the next class is loaded (class 0 follows
                     class 3), at most ``CLASS_THR.RETRIES`` times in a row. In
                     the MASTER role each retry also clears the converged flag
                     and moves the sampling phase half a symbol, as described
                     below
ECHO, IDLE           MASTER: ``tx_active`` low, without ``SIGNAL_LOST``
ECHO, TRAIN          MASTER: far-end signal detect after at least ``ECHO_MIN``
                     symbols of the direct gear, and a preset is loaded. With an
                     echo near its largest (12 dB, 2.4 Vpp sent locally on
                     1,000 m) the residual after ``ECHO_MIN`` symbols at its reset
                     value can read as the far end, and TRAIN then starts while
                     the far end is silent. Its decisions are then mostly 0, so
                     the activity check declares signal loss after
                     ``LOSS_DWELL`` symbols, and the sequencer returns through
                     IDLE to ECHO with the echo taps kept
ECHO, TRAIN          SLAVE: ``tx_active`` low, with the flag and the taps kept
ECHO, TRACK          SLAVE: the converged flag set, then the MSE below
                     ``MSE_LOCK`` for ``LOCK_DWELL`` symbols
ECHO, TRAIN          SLAVE: ``ECHO_TIMEOUT`` symbols after the converged flag was
                     set without TRACK, with the flag kept
ECHO, ECHO           SLAVE: ``ECHO_TIMEOUT`` symbols in ECHO without the
                     converged flag, the first time since the link started or
                     the flag was last set. The echo taps are cleared and ECHO
                     restarts
TRACK, TRAIN         retrain on the MSE above ``MSE_ALARM`` for ``ALARM_DWELL``
                     symbols, and a preset is loaded. The count restarts in
                     every frame of a MASTER phase dwell, so the alarm needs
                     ``ALARM_DWELL`` symbols after the dwell has ended
TRACK, ECHO          SLAVE: ``tx_active`` high with the converged flag clear
===================  ================================================================

``LOCK_DWELL`` must be less than ``TRAIN_TIMEOUT``, because the lock dwell
restarts at every preset load. The preset class on entry into TRAIN and on a
retrain comes from the line level (see Front end) or from ``CLASS_THR.CLASS``
while ``CLASS_THR.FORCE`` is set, and the retry count starts again there.

Signal loss is any of the following. It drops ``rx_ready`` and ``lock`` and
sets the interrupt status bit ``SIGNAL_LOST``.

* In every state but IDLE and MASTER ECHO, the far-end signal detect low, or
  in TRAIN, ECHO and TRACK a window with fewer nonzero decisions than
  ``ACTIVITY.MIN``, in every frame for ``LOSS_DWELL`` symbols. The far end of
  a MASTER ECHO is silent by design, so it is left out.
* A frame error outside IDLE.
* A preset retry due after ``CLASS_THR.RETRIES`` retries.
* A second ECHO timeout without the converged flag.
* An AGC that has not settled within ``TRAIN_TIMEOUT`` symbols, in AGC or in
  the AGC part of MASTER ECHO.

A retrain is the TRAIN state entered from TRACK on an MSE alarm, and it lasts
until TRACK is reached again or the link ends. It drops ``lock``, keeps
``rx_ready``, keeps the echo taps and clears the converged flag. A retrain
never enters ECHO. With ``tx_active`` high the echo canceller runs its direct
gear beside the decision-directed training until the MSE sets the flag again.

A MASTER preset retry moves the phase that ``pi_code`` steps toward between
``MASTER_PHASE`` and the code 64 from it, which is ``MASTER_PHASE`` - 64 when
``MASTER_PHASE`` is 64 or above and ``MASTER_PHASE`` + 64 otherwise, so the
move never crosses the wrap. The first retry moves it away from
``MASTER_PHASE``, the next one back, and so on. The move steps one code per
frame without dwells, and the interrupt status bit ``PHASE_DONE`` is not set at its end. The phase stays
where the last retry left it until the sequencer returns to IDLE, where
``pi_code`` returns to ``MASTER_PHASE``. The retry moves the phase because the
equalizer, started from any preset, can settle at a wrong point above
``MSE_LOCK`` when the far-end cursor falls about half a symbol from the fixed
cursor tap, and the MASTER phase does not move by itself.

Echo canceller gears
~~~~~~~~~~~~~~~~~~~~

The echo canceller keeps a converged flag (``STATUS.EC_CONVERGED``). It is set
when the MSE stays below ``MSE_EC`` for ``EC_DWELL`` consecutive symbols while
``tx_active`` is high and the transmit history is full (64 + ``EC_DELAY``
symbols with ``tx_active`` high since it last rose). The dwell counts in
TRAIN, TRACK and SLAVE ECHO, and not in MASTER ECHO, whose far end is
silent. IDLE, every retrain and every MASTER preset retry clear the flag and
keep the echo taps, and an ECHO restart clears both. While the flag is clear the
canceller runs its direct gear, whose error is x_c itself. Once it is set the
canceller runs its decision-directed gear, whose error is the slicer error. The
decision-directed gear takes a decision only while the MSE that comes with it
is below ``MSE_EC``, so it stands still while the eye is closed, for example
after a SLAVE preset retry in TRAIN, which keeps the flag.

The canceller adapts only while ``tx_active`` is high. ``tx_active`` falling
freezes it with its taps kept. In SLAVE ECHO it also returns the sequencer to
TRAIN with the flag still clear. In TRAIN and TRACK the flag is kept, and
``tx_active`` rising again resumes the canceller in the gear that the flag
selects.

Gain back-off
~~~~~~~~~~~~~

When the sequencer first enters ECHO on a link in the SLAVE role, which
follows the first rise of ``tx_active``, the gain steps down by ``BACKOFF`` dB
at once, so the echo does not clip the ADC. A link starts when the sequencer
leaves IDLE and ends when it returns there, so the back-off happens once per
link and never on a later rise of ``tx_active``. With ``CTRL.AGC_EN`` at 0
the code is held and there is no back-off.

Startup schedule
~~~~~~~~~~~~~~~~

With the reset values of every dwell and timeout the startup schedule takes
the symbols below. The AGC settling and the convergence of the loops come on
top of the fastest figures. The limits are the worst case that the sequencer
allows before it gives up, with ``tx_active`` held high once it has risen and
no preset retry used before it.

======  ==================================  =======  ====================================
Role    Phase                               Fastest  Limit
======  ==================================  =======  ====================================
SLAVE   AGC                                 512      40,960, then signal loss
SLAVE   TRAIN to ``rx_ready``               4,096    163,840 (four presets), then signal
                                                     loss
SLAVE   ``tx_active`` to TRACK              12,352   360,447, then signal loss (ECHO
                                                     65,536 without the flag, a restart
                                                     that sets it after at most 65,535,
                                                     65,536 after it, then TRAIN with
                                                     four presets, 163,840)
MASTER  ECHO, AGC part                      512      40,960, then signal loss
MASTER  ECHO, direct gear before TRAIN      8,192    none, ECHO waits for the far end
MASTER  far-end detect to TRACK             12,288   163,840 (four presets), then signal
                                                     loss
======  ==================================  =======  ====================================

Front end
---------

Offset removal is a slow loop on the sample mean with the step shift
``OFFSET_CFG``. It updates on every frame outside TRACK and on the update
strobe in TRACK.

The AGC measures the mean magnitude of the ADC codes and counts clipped codes
over a window of 2^``AGC_CFG.WINDOW`` symbols. In AGC (SLAVE) and in the AGC
part of ECHO (MASTER) it steps ``pga_gain`` toward ``AGC_TARGET`` after each
window whose level lies outside a dead band of ``AGC_CFG.DEADBAND`` quarter dB.
The step is the level error rounded to whole dB, at least 1 dB and at most
8 dB. The AGC has settled once ``AGC_CFG.SETTLE`` consecutive windows fall
inside the dead band (a setting of 0 acts as 1). The code at
that moment is the reference code. From then until IDLE the AGC steps only on
clipping, in both directions. It steps down 1 dB after a window with more than
``AGC_CFG.CLIP`` clipped samples, and up 1 dB after a window without a clipped
sample whose mean magnitude is below the target less the dead band, while the
code is below the reference.

From the reference on, every change of ``pga_gain``, the back-off included, is
undone by a digital gain of 10^((reference - code)/20) that applies exactly
from the first sample taken at the new code, so no loop downstream sees the
step. The digital gain returns to unity in IDLE. ``GAIN_PHASE`` shows the
signed compensation in dB, which ranges from -8 dB to +23 dB. A step that
would leave codes 0 to 31, or move the code outside reference - 23 to
reference + 8, is cut at the end of the range (the back-off too), only the part
applied is compensated, and the interrupt status bit ``AGC_LIMIT`` is set. With
``CTRL.AGC_EN`` at 0 the code is held and every window counts as settled, so
the startup goes on at the held code. While the AGC settles, a window whose
wanted step points beyond the end of the range counts as a window inside the
dead band, so the AGC settles at code 0 on a link too strong for the range and
at code 31 on one too weak.

The far-end signal detect cannot use the ADC energy, because the echo
dominates it. It uses the mean magnitude of x_c referred to the line through
the gain code and the digital gain, shown in ``LINE_LEVEL`` in dB below 1 V.
The level is taken over windows of 4,096 samples counted from the first
sample after reset, and it reads 255 until the first window ends. The far end
is present when ``LINE_LEVEL`` is at or below ``SD_THRESHOLD``. Signal detect
is taken from each window's ``LINE_LEVEL`` when the window ends and holds until
the next window ends, a return to IDLE included. An ``SD_THRESHOLD`` write
therefore acts at the next window end, and a new MASTER link with ``ECHO_MIN``
below 4,096 can leave ECHO on the last window of the previous link.
The sequencer chooses the preset class from the same line level against
``CLASS_THR``, because in the MASTER role the gain code is set by the echo.

Equalizer
---------

The FFE has 16 taps with the cursor at tap 3, and the DFE has 16 taps on the
past decisions and a tail section on them. A preset load, on entry into TRAIN
from AGC or MASTER ECHO, on a retrain and at every preset retry, sets the FFE
taps from the row of the chosen cable class and the DFE taps and the level A
from the same row multiplied by 2^-s, and it clears the far-end tail gain and
state and restarts the MSE. The preset scale s (-3 to 3) is the power of two
nearest to 192 / mean \|x_c\| (x_c in its LSB, so 192 is a mean of 96 ADC codes,
and the mean a leaky one over 256 symbols), because in the MASTER role the AGC
settles on the echo and the far end reaches the FFE up to 12 dB below the level
the presets were made for. s is computed in both roles, and it is 0 while the
mean is at least 135.75 and below 271.5 (192 within a factor of sqrt(2)). In the
SLAVE role the AGC settles on the far end at ``AGC_TARGET``, so s comes out 0
when the mean has followed the settled gain, as it does with the reset values of
``AGC_CFG`` and ``AGC_TARGET``. Short windows with a small settle count (for
example 16-symbol windows and a settle count of 1) can load a SLAVE preset with
s = 1.
The cursor tap keeps its preset value and never adapts, so the level A is the
gain reference.

The FFE step shift is min(max(MU - 2s, 0), 31), with MU the ``MU_FFE`` field
of the gear in use and s the scale of the last preset load, because a far end
2^-s low shrinks both the error and the sample by 2^-s. In TRAIN every free tap
updates on every symbol. In TRACK one free tap updates on each strobe, in turn.
After a squash (preset load, freeze, flush) the FFE takes no update for three
frames. Every coefficient write of a strobe, in every unit, lands within the
frame of that strobe.

Every return to IDLE, a restart included, returns the level to 0 and restarts
the MSE at 0xFFFF. It keeps the FFE and DFE taps and the tail gains until the
next preset load. In IDLE the MSE estimate runs on the level in use, so it
stays at 0xFFFF unless software writes a level.

Timing recovery
---------------

The timing detector is the Mueller-Muller detector on x_c and the decisions,
z(m) = x_c(m) a(m-1) - x_c(m-1) a(m) - beta x_c(m) a(m), with the bias factor
beta of the preset class in use (``TR_MEAN.BETA``). ``TR_MEAN.MEAN`` is a leaky
mean of z with a time constant of 1,024 symbols, in s0.15 full-scale units, in
both roles. In the SLAVE role a second-order loop steers ``pi_code`` with the
acquisition gains (``TR_GAIN``) in TRAIN and ECHO and the tracking gains in
TRACK. For ``TR_HOLD`` symbols after each preset load and gear change, and in
every state where the sequencer holds timing, the detector is ignored and the
frequency keeps turning the phase. In the SLAVE role the frequency integrates
only while the slicer MSE is below ``MSE_LOCK``, and above it only the phase
follows the detector. The frequency saturates at ±2^-5 codes per symbol
(±244 ppm) and then sets the saturation flag ``TR``. At the start of each hold
the frequency takes its mean over about the last 512 updates. In the SLAVE role,
after 4,096 symbols of TRAIN with the detector in use and the MSE above
``MSE_LOCK``, ``pi_code`` moves 64 codes up, one per frame, with the detector
ignored, and the count starts again, because the loop and the adapting
equalizer can settle together half a symbol from the lock point. A preset load,
a flush or leaving TRAIN ends the count and the move. ``CTRL.TR_EN`` at 0
freezes the loop with its phase and frequency kept. In the MASTER role
``pi_code`` follows ``MASTER_PHASE``, or the code 64 from it after an odd
number of preset retries in the link, as Roles describes, from IDLE on whenever
``CTRL.ROLE`` is 1, and ``CTRL.TR_EN`` does not stop those steps.

Reset
-----

``rst_n`` is synchronous and active low. Hold it low for at least 513 cycles,
and for at least 1,024 cycles after power-up. While it is low:

* ``pready``, ``dec_valid``, ``lock``, ``rx_ready``, ``irq`` and ``pslverr``
  are low;
* ``pga_gain`` holds its reset value 16 (0 dB) from the first rising edge in
  reset;
* ``pi_code`` walks toward 0 by one code per 8 cycles along the shorter way
  (codes 64 and above step up through 127), and is forced to 0 after 512
  cycles of reset, so it reads 0 once the minimum reset width has passed;
* every other output and every register shows its reset value from the first
  rising edge in reset (``prdata`` is 0 and ``mse`` is 0xFFFF).

The force timer counts the rising edges at which ``rst_n`` is sampled low. It
has no reset of its own. From the widest distance, code 64, the walk reaches 0
within 512 cycles, so the force never moves a known code. After power-up the
timer can hold any value, and if it already reads full, ``pi_code`` is forced
from an unknown code to 0 in one step. That jump is the one exception to the
one-code rule. It can happen only during the first reset after power-up, at
most once, and no later than the 512th cycle of that reset. Hold the first
reset after power-up for at least 1,024 cycles, so that every register takes
its reset value again after the shortened clock period. The timer clears at the
first rising edge at which ``rst_n`` is sampled high.

Reset ends at the first rising edge at which ``rst_n`` is sampled high. From
that edge ``pready`` is high, so an APB transfer whose setup phase is in the
first cycle after reset completes normally. The sequencer starts in IDLE, and
in the MASTER role ``pi_code`` then steps toward ``MASTER_PHASE``.

A software restart (``CTRL.RESTART``) returns the sequencer to IDLE and
re-initializes the adaptive state (level, MSE, offset estimate, timing detector
mean, counters, converged flag, digital gain). It keeps every register of the
APB map, the coefficients until the next preset load, the echo taps, the phase
and the timing frequency. The far-end tail keeps its gain and state until the
next preset load clears them, and the echo tail state keeps following the local
symbols. The sequencer is in IDLE from the cycle after the access phase of the
restart write. Every other return to IDLE re-initializes the same state and
keeps the same values.

Registers
---------

APB port
~~~~~~~~

The APB4 slave has no wait states. ``pready`` is low from the first rising
edge in reset and high from the first rising edge after it. The address is
decoded in the setup phase, and the read data and the error response are
registered at its end, so they are valid in the access phase and the read data
are the values held in the setup phase. A write takes effect at the end of its
access phase. The byte strobes select the bytes of a write, a W1C register
clears only in strobed bytes, and an action bit takes effect only if its byte
is strobed and the bit is 1. A write with all strobes low to a writable
register changes nothing and completes without error, while such a write to a
read-only or unmapped address still gets ``PSLVERR``. ``prdata`` keeps the
last read data between reads. ``paddr[1:0]`` and ``pprot`` are ignored.

A transfer whose setup phase falls in reset waits in its access phase, because
``pready`` is low, and completes in the first cycle after reset with read data
0, no error and no effect. Start transfers after reset has ended to avoid
this.

Error cases
~~~~~~~~~~~

=======================================================  ===============================
Case                                                     Outcome
=======================================================  ===============================
Read or write of an unmapped address                     ``pslverr`` high, no change,
                                                         read data 0
Write to a read-only register                            ``pslverr`` high, no change
``TAP_WRITE`` with byte 2 strobed while                  ``pslverr`` high, no change
``STATUS.TAP_WRITE_OK`` is 0 in the setup phase
``TAP_WRITE`` with byte 2 strobed and an index above 98  ``pslverr`` high, no change
``TAP_WRITE`` without byte 2 strobed                     no change, no error, in any state
Write to unlisted bits of a mapped register              ignored, no error
Read of unlisted, write-only or action bits              0
=======================================================  ===============================

A write that gets ``PSLVERR`` changes no register, clears no flag and starts
no action.

Register map
~~~~~~~~~~~~

Access types: RW read and write, RO read only, W1C write 1 to clear, A action
(a write triggers it, the bit reads 0). Offsets are byte addresses. Every
unlisted offset is unmapped.

======  =====================  ======  ================================================
Offset  Name                   Access  Contents
======  =====================  ======  ================================================
0x000   ID                     RO      0x414D5401
0x004   CTRL                   RW, A   enable, role, freeze, loop enables, restart
0x008   STATUS                 RO      state and flags
0x00C   MSE                    RO      [15:0] MSE estimate, as the ``mse`` port
0x010   GAIN_PHASE             RO      [4:0] ``pga_gain``, [14:8] ``pi_code``, [23:16]
                                       digital gain in dB
0x014   LEVEL                  RO      [15:0] level A
0x018   TR_MEAN                RO      [15:0] timing detector mean, [25:16] beta
0x01C   LINE_LEVEL             RO      [7:0] line level of x_c
0x020   STICKY_FLAGS           W1C     [8:0] saturation flags, [16] frame error
0x024   IRQ_STATUS             W1C     [10:0] interrupt status
0x028   IRQ_ENABLE             RW      [10:0] interrupt enables
0x030   TAP_WRITE              RW, A   [22:16] index, [15:0] value, software tap write
0x034   TAP_INDEX              RW      [6:0] index of the shadow value read at TAP_DATA
0x038   TAP_DATA               RO      shadow value at TAP_INDEX
0x03C   SHADOW_CTRL            A       [0] CAPTURE
0x100   MU_EC                  RW      echo canceller step shifts per gear
0x104   MU_FFE                 RW      FFE step shifts
0x108   MU_DFE                 RW      DFE step shifts
0x10C   MU_LEVEL               RW      level step shifts
0x110   MU_TAIL                RW      tail gain step shifts
0x114   TAIL_POLE              RW      tail poles as shifts
0x118   TR_GAIN                RW      timing loop gains
0x11C   TR_HOLD                RW      [15:0] timing hold length in symbols
0x120   DECIM                  RW      [7:0] tracking decimation
0x124   MASTER_PHASE           RW      [6:0] MASTER sampling phase
0x128   PHASE_DWELL            RW      [15:0] echo re-adapt dwell per phase step,
                                       symbols
0x12C   EC_DELAY               RW      [5:0] echo canceller bulk delay, symbols
0x130   BACKOFF                RW      [4:0] gain back-off in dB
0x134   OFFSET_CFG             RW      [4:0] offset removal step shift
0x140   AGC_TARGET             RW      [8:0] AGC target mean magnitude, ADC codes
0x144   AGC_CFG                RW      AGC window, dead band, clip limit, settling
0x148   SD_THRESHOLD           RW      [7:0] signal detect threshold, line level
0x14C   CLASS_THR              RW      preset class thresholds, forced class, retries
0x150   MSE_READY              RW      [15:0] ``rx_ready`` threshold
0x154   MSE_LOCK               RW      [15:0] TRAIN and ECHO to TRACK threshold
0x158   MSE_ALARM              RW      [15:0] retrain threshold
0x15C   MSE_EC                 RW      [15:0] echo converged threshold
0x160   MSE_CFG                RW      [3:0] MSE time constant
0x170   READY_DWELL            RW      [19:0] symbols
0x174   LOCK_DWELL             RW      [19:0] symbols
0x178   ALARM_DWELL            RW      [19:0] symbols
0x17C   EC_DWELL               RW      [19:0] symbols
0x180   ECHO_TIMEOUT           RW      [19:0] symbols
0x184   ECHO_MIN               RW      [19:0] symbols
0x188   TRAIN_TIMEOUT          RW      [19:0] symbols
0x18C   LOSS_DWELL             RW      [19:0] symbols
0x190   ACTIVITY               RW      nonzero decision window and minimum
======  =====================  ======  ================================================

Fields
~~~~~~

Bits not listed read 0 and ignore writes. The reset column gives the value
after reset, for a read-only field the value that its unit holds after reset.
A dwell or timeout of 0 acts as 1. The register header ``sw/amq_t1l_regs.h``
gives every offset, field shift and mask, and the reset value of every
register whose reset value is fixed.

====================  ======  ==============  ========  ==============================================
Register              Bits    Field           Reset     Meaning
====================  ======  ==============  ========  ==============================================
CTRL                  0       ENABLE          1         0 holds the sequencer in IDLE
CTRL                  1       ROLE            0         0 SLAVE, 1 MASTER, taken when the sequencer
                                                        leaves IDLE
CTRL                  2       FREEZE          0         stops every coefficient update and allows tap
                                                        writes
CTRL                  3       TR_EN           1         timing loop enable, 0 keeps phase and
                                                        frequency
CTRL                  4       AGC_EN          1         AGC enable, 0 holds ``pga_gain``
CTRL                  5       EC_EN           1         echo canceller enable, 0 stops its updates and
                                                        its estimate
CTRL                  6       TAIL_EN         1         tail sections enable
CTRL                  16      RESTART         0         A: software restart
STATUS                2:0     STATE           0         sequencer state
STATUS                3       ROLE            0         role in use
STATUS                4       GEAR            0         0 acquisition, 1 tracking
STATUS                5       LOCK            0         as the ``lock`` port
STATUS                6       RX_READY        0         as the ``rx_ready`` port
STATUS                7       DEC_VALID       0         decisions valid in this state
STATUS                8       SIGNAL_DETECT   0         far-end signal detect
STATUS                9       EC_CONVERGED    0         echo canceller converged flag
STATUS                10      TIMING_HOLD     1         the sequencer holds the timing loop
STATUS                11      PHASE_BUSY      0         a MASTER phase step or its dwell runs
STATUS                12      TAP_WRITE_OK    1         a tap write would be accepted
STATUS                17:16   CABLE_CLASS     0         class of the last preset load
MSE                   15:0    MSE             0xFFFF    MSE estimate, as the ``mse`` port
GAIN_PHASE            4:0     PGA_GAIN        16        ``pga_gain``
GAIN_PHASE            14:8    PI_CODE         0         ``pi_code``
GAIN_PHASE            23:16   DGAIN_DB        0         digital gain compensation in dB, two's
                                                        complement
LEVEL                 15:0    LEVEL           0         level A, U4.12
TR_MEAN               15:0    MEAN            0         timing detector mean, two's complement
TR_MEAN               25:16   BETA            91        timing detector bias factor in use, U1.9,
                                                          the class 0 preset value after reset
LINE_LEVEL            7:0     LEVEL           255       line level of x_c, U6.2 dB below 1 V
STICKY_FLAGS          8:0     SATURATION      0         one bit per group, see Interrupts
STICKY_FLAGS          16      FRAME_ERROR     0         a frame error
IRQ_STATUS            10:0    STATUS          0         one bit per interrupt, see Interrupts
IRQ_ENABLE            10:0    ENABLE          0         enable of the ``IRQ_STATUS`` bit of the same
                                                        position
TAP_WRITE             15:0    VALUE           0         value in the format of the target
TAP_WRITE             22:16   INDEX           0         tap index, 0 to 98, the write acts when this
                                                        byte is strobed
TAP_INDEX             6:0     INDEX           0         index of the shadow value read at TAP_DATA
TAP_DATA              31:0    DATA            0         shadow value at TAP_INDEX, extended to 32 bits
SHADOW_CTRL           0       CAPTURE         0         A: copy every tap index value into the shadow
MU_EC                 4:0     DIRECT          10        step shift, direct gear
MU_EC                 12:8    DD              9         step shift, decision-directed gear outside
                                                        TRACK
MU_EC                 20:16   TRACK           11        step shift, decision-directed gear in TRACK
MU_FFE                4:0     TRAIN           10        step shift outside TRACK
MU_FFE                12:8    TRACK           12        step shift in TRACK
MU_DFE                4:0     TRAIN           10        step shift outside TRACK
MU_DFE                12:8    TRACK           12        step shift in TRACK
MU_LEVEL              4:0     TRAIN           10        step shift outside TRACK
MU_LEVEL              12:8    TRACK           12        step shift in TRACK
MU_TAIL               4:0     EC              5         echo tail gain step shift
MU_TAIL               12:8    DFE_TRAIN       10        far-end tail gain step shift outside TRACK
MU_TAIL               20:16   DFE_TRACK       12        far-end tail gain step shift in TRACK
TAIL_POLE             3:0     EC              5         echo tail pole 1 - 2^-EC
TAIL_POLE             11:8    DFE             5         far-end tail pole 1 - 2^-DFE
TR_GAIN               4:0     KP_ACQ          6         proportional shift, acquisition
TR_GAIN               12:8    KI_ACQ          13        integral shift, acquisition
TR_GAIN               20:16   KP_TRACK        8         proportional shift, tracking
TR_GAIN               28:24   KI_TRACK        17        integral shift, tracking
TR_HOLD               15:0    LENGTH          64        timing hold after a preset load or gear
                                                        change, symbols
DECIM                 7:0     DECIM           16        one update strobe in DECIM symbols in TRACK, 0
                                                        acts as 1
MASTER_PHASE          6:0     PHASE           64        MASTER sampling phase
PHASE_DWELL           15:0    DWELL           2048      dwell after each MASTER phase step, symbols
EC_DELAY              5:0     DELAY           0         echo canceller bulk delay, symbols
BACKOFF               4:0     BACKOFF         12        gain back-off in dB
OFFSET_CFG            4:0     SHIFT           14        offset removal step shift
AGC_TARGET            8:0     TARGET          96        mean \|ADC code\| target
AGC_CFG               3:0     WINDOW          8         window of 2^WINDOW symbols
AGC_CFG               7:4     DEADBAND        4         dead band in 1/4 dB
AGC_CFG               15:8    CLIP            4         clipped samples per window
AGC_CFG               19:16   SETTLE          2         windows inside the dead band to settle
SD_THRESHOLD          7:0     THRESHOLD       120       far end present at a line level at or below
                                                        this, U6.2
CLASS_THR             7:0     THR1            46        class 0 below THR1, U6.2
CLASS_THR             15:8    THR2            66        class 1 below THR2
CLASS_THR             23:16   THR3            99        class 2 below THR3, else class 3
CLASS_THR             24      FORCE           0         use CLASS instead of the line level
CLASS_THR             27:26   CLASS           0         forced class
CLASS_THR             29:28   RETRIES         3         preset retries in TRAIN
MSE_READY             15:0    THRESHOLD       10436     -14 dB
MSE_LOCK              15:0    THRESHOLD       10436     -14 dB
MSE_ALARM             15:0    THRESHOLD       26214     -10 dB
MSE_EC                15:0    THRESHOLD       16540     -12 dB
MSE_CFG               3:0     SHIFT           8         MSE time constant of 2^SHIFT symbols
READY_DWELL           19:0    DWELL           4096      symbols, 0 acts as 1
LOCK_DWELL            19:0    DWELL           8192      symbols, 0 acts as 1
ALARM_DWELL           19:0    DWELL           16384     symbols, 0 acts as 1
EC_DWELL              19:0    DWELL           4096      symbols, 0 acts as 1
ECHO_TIMEOUT          19:0    TIMEOUT         65536     symbols, 0 acts as 1
ECHO_MIN              19:0    MIN             8192      symbols, 0 acts as 1
TRAIN_TIMEOUT         19:0    TIMEOUT         40960     symbols, 0 acts as 1, also bounds AGC settling
LOSS_DWELL            19:0    DWELL           16384     symbols, 0 acts as 1
ACTIVITY              3:0     WINDOW          10        window of 2^WINDOW symbols
ACTIVITY              27:16   MIN             384       fewest nonzero decisions in a good window
====================  ======  ==============  ========  ==============================================

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by events and cleared by writing 1.
``IRQ_ENABLE`` resets to 0. A state event sets its bit at the end of the first
cycle of the new state, so the bit reads 1 from the second cycle in which
``STATUS.STATE`` shows the new state. The ``SATURATION`` bit is set in every
cycle with a saturation, not only when a ``STICKY_FLAGS`` bit first becomes
set. An event in the same cycle as the clear of its bit wins, so the bit stays
set. ``irq`` is high one cycle after any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, so in the access phase of a read of ``IRQ_STATUS``, ``irq``
equals the OR of the enabled status bits that the read returns.

===  ==============  ================================================================
Bit  Name            Event
===  ==============  ================================================================
0    LOCK_GAINED     entry into TRACK
1    LOCK_LOST       exit from TRACK
2    SIGNAL_LOST     signal loss sends a state other than IDLE to IDLE
3    RETRAIN         TRACK to TRAIN on the MSE alarm
4    READY           ``rx_ready`` rises
5    EC_CONVERGED    the echo canceller converged flag is set
6    ECHO_TIMEOUT    SLAVE ECHO reaches ``ECHO_TIMEOUT`` without the converged flag,
                     both on the restart and on the second timeout
7    FRAME_ERROR     a frame error
8    SATURATION      any narrowing saturates
9    AGC_LIMIT       the AGC cuts a step at the end of the code range or of the
                     compensation range
10   PHASE_DONE      ``pi_code`` has reached ``MASTER_PHASE`` and the last dwell has
                     ended. The move of a preset retry never sets it
===  ==============  ================================================================

A restart, ``CTRL.ENABLE`` = 0 and ``tx_active`` falling in MASTER ECHO return
to IDLE without ``SIGNAL_LOST``.

``STICKY_FLAGS`` holds one bit per saturation group and the frame error. A
saturation or frame error sets its bit at the end of the cycle in which its
unit flags it, and only a write of 1 clears it.

===  ===========  ==============================================
Bit  Name         Narrowing
===  ===========  ==============================================
0    FE_GAIN      digital gain output
1    EC_SUB       echo subtraction x - echo
2    EC_COEF      echo canceller coefficients
3    FFE_OUT      FFE output
4    FFE_COEF     FFE coefficients
5    DFE_OUT      slicer input or error
6    DFE_COEF     DFE coefficients and level
7    TAIL         either tail section
8    TR           timing frequency or detector mean
16   FRAME_ERROR  frame error (not a narrowing)
===  ===========  ==============================================

Tap index space
~~~~~~~~~~~~~~~

``TAP_WRITE``, ``TAP_INDEX`` and ``TAP_DATA`` address the coefficients by one
index. Every value has 16 bits in the format of its quantity (see Number
formats).

=========  ===========================  ============
Index      Value                        Format
=========  ===========================  ============
0 to 63    echo canceller tap k at k    s3.12
64 to 79   FFE tap k (0 to 15) at 64+k  s3.12
80 to 95   DFE tap k (1 to 16) at 79+k  s3.12
96         echo tail gain               s3.12
97         far-end tail gain            s3.12
98         level A                      U4.12
99         MSE, read only               U-2.18
=========  ===========================  ============

Software tap write
~~~~~~~~~~~~~~~~~~

A write to ``TAP_WRITE`` with byte 2 strobed loads one value of the tap index
space (0 to 98) in the target unit at the end of its access phase. Value bytes
that are not strobed keep the value of the last accepted write. The write is
accepted in IDLE and in any state with ``CTRL.FREEZE`` set, as
``STATUS.TAP_WRITE_OK`` shows in the setup phase. A later preset load
overwrites every FFE and DFE tap and the level and clears the far-end tail
gain, and a later ECHO restart clears the echo taps and the echo tail gain.
A later return to IDLE sets the level to 0. Reading ``TAP_WRITE`` returns the
last accepted write.

Shadow capture
~~~~~~~~~~~~~~

Writing 1 to ``SHADOW_CTRL.CAPTURE`` copies every value of the tap index space
(64 echo taps, 16 FFE taps, 16 DFE taps, both tail gains, the level and the
MSE) into the shadow at the end of the access phase, in one cycle. The shadow
holds the values of the access cycle, from before any update that lands at the
same edge, keeps them until the next capture and reads 0 after reset.
``TAP_DATA`` returns the shadow value at ``TAP_INDEX``, sign-extended except
the level and the MSE, which are zero-extended, and 0 for an index above 99. A
read of ``TAP_DATA`` whose setup phase follows a write of ``TAP_INDEX`` or a
capture returns the new value.

Where requests meet
~~~~~~~~~~~~~~~~~~~

=================================================  ====================================
Requests in the same cycle                         Outcome
=================================================  ====================================
Capture and a coefficient update                   the shadow holds the value from
                                                   before the update
Preset load and an update strobe                   the load wins, and every update in
                                                   flight is dropped, also after the
                                                   load
Freeze, restart or echo clear and an update        the update is dropped, also one in
                                                   flight
Preset load and a tap write of the same            the load wins, the write completes
coefficient                                        without error
W1C clear and a new event of the same bit          the bit stays set
Restart write with other CTRL bits                 the bits are written, and the
                                                   restart acts with the new values:
                                                   ``ENABLE`` = 0 holds IDLE, a new
                                                   ``ROLE`` is taken on leaving IDLE
Restart and a frame error outside IDLE             IDLE, one flush, ``SIGNAL_LOST``
Restart and the end of a loss dwell or a           IDLE, one flush, no ``SIGNAL_LOST``
failed retry
Signal loss and another transition in the same     IDLE with ``SIGNAL_LOST``
frame
``TAP_WRITE`` setup phase and the state leaving    the write is accepted and lands in
IDLE at its end                                    the first cycle of AGC or ECHO
``CTRL.ROLE`` written outside IDLE                 taken when the sequencer next leaves
                                                   IDLE
``MASTER_PHASE`` write while a step or its dwell   the step and its dwell complete,
runs                                               then the steps head for the new
                                                   value
=================================================  ====================================
