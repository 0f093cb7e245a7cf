Compensator and plant terms
===========================

The linear loop is a 3p3z IIR in direct form I (``ag_comp``). It averages R valid
voltage samples, forms the error against the reference and runs the difference
equation of the interface specification (Compensator arithmetic) with one
time-shared multiplier. The plant terms (``ag_plant_terms``) are refreshed in the
background by a small sequencer around the shared Newton reciprocal. This note also
covers the Newton blocks, the RAM wrapper and the coefficient design script.

Compensator
-----------

Pipeline
~~~~~~~~

Every voltage beat with ``ok`` high passes the error step limit (below), and its
limited code is added to a running sum while ``run_i`` is high, ``freeze_i`` is low
and ``preset_i`` is low. The beat that completes R samples queues the average
``sum >> RATE`` and the reference of that clock, with the bank and the duty limits,
in a two-entry pending queue. The error ``e[n] = vref - (sum >> RATE)`` is formed
as the update starts, which keeps the subtract off the beat's path through the
step limit and the sum. Two entries are needed because a freeze can stall a running
update while the next one waits, and the first beat after the freeze can add
another. From there the update runs through a pipelined MAC with one 24 x 24 signed
multiplier:

- one product is issued per clock in the order b0, b1, b2, b3, a3, a2, a1, so seven
  clocks per update,
- operands are registered after the coefficient and history multiplexers,
- the four products of the 12-bit operand halves are registered without being added,
- a carry-save accumulator of two 60-bit words adds the four parts of ``b_i e 2^20``
  or subtracts those of ``a_i u``,
- the two words are added in two clocks, the low 30 bits first,
- the clamp stage compares x = ``acc >>> 20`` with the limits, registers ``duty_o``,
  ``sat_o`` and ``bank_o`` and writes the history entry of the interface
  specification (Compensator arithmetic) into the output history.

A product is subtracted as its four inverted parts, and the four missing ones enter
at the free low bits of the carry words. No stage holds a carry chain of more than
about 30 bits, to keep the MAC inside the clock at the slow corner.

The integrator step g has a multiplier of its own. The sum of the running bank's
four b_i is registered in the clock after the start, its two 13-bit halves are
multiplied by e[n] into registered part products, and their 40-bit sum is ready
three clocks after the start. It is taken with the duty limits at the last MAC
step. The accumulator's two words, with g 2^20 taken off in one more carry-save
level, are resolved alongside the words themselves, so the clamp stage has x and
x - g in the same clock and only compares and selects. The accumulator cannot
overflow, because the seven terms stay below 2^59 in magnitude with and without
g 2^20.

The output history moves down when the u[n-1] product is issued, and the clamp
writes u[n] into its first entry. A new update can therefore start seven clocks
after the previous one. Its a3 and a2 products read entries that have already
moved, and its a1 product is issued two clocks after the previous clamp.

Timing
~~~~~~

We count clocks from the clock in which the last beat of an average is taken.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - vref, ``COMP_CFG.BANK`` and the duty limits are sampled
     - 0
   * - first MAC step, when the MAC is idle
     - 1
   * - ``update_o`` high, new ``duty_o``, ``sat_o`` and ``bank_o``
     - 13
   * - earliest first step of the next update
     - 8

In general an update starts one clock after its last beat or seven clocks after the
start of the previous update, whichever is later, and ``update_o`` follows twelve
clocks after the start. At R = 1 the beats are eight clocks apart on average, so the
MAC keeps up with the verdict jitter of the sense front end. The coefficients are
read while the steps are issued, so software must write only the bank that is not in
use (``bank_o``) and must not write a bank that a pending update has selected.

Rules
~~~~~

- A beat that is suspect, or arrives while ``run_i`` is low, ``freeze_i`` is high or
  ``preset_i`` is high, is not counted.
- A change of ``COMP_CFG.RATE`` restarts the average with the next valid beat, and a
  RATE above 4 is taken as 4.
- ``run_i`` low clears the partial average. An update whose last beat was already
  taken still completes.
- ``freeze_i`` stalls the whole compensator, the running update included, and the
  update completes after the freeze with the values it sampled.
- ``preset_i`` loads u[n-1..n-3] with ``preset_duty_i << 6``, clears the error
  history and the partial average, sets ``duty_o`` to ``preset_duty_i`` and clears
  ``sat_o``. It cancels every update that has not yet pulsed ``update_o``, and it
  does not pulse ``update_o`` itself.
- ``sat_o`` is set when ``acc >>> 20`` lies above ``DUTY_MAX << 6`` or below
  ``DUTY_MIN << 6``. If DUTY_MIN is above DUTY_MAX the output is DUTY_MAX.
- ``bank_o`` is the bank of the last completed update (0 after reset).

Error step limit
~~~~~~~~~~~~~~~~

The front end's confirmation passes the first sample of an outlier pair of equal
codes as valid (Sense front end, Confirmation). Taken at full size, a pair of
-2697 LSB clamped to code 0 drives the duty to its limit, and the output climbs to an
OV kill. The compensator therefore limits how far its input may move from one valid
sample to the next, to ``COMP_STEP.STEP`` LSB. It limits the step and not the level,
because a level clamp would also cap the loop's own large-signal recovery after a
fallback, during ramps and in soft start.

The limiter holds one code, c, which is the limited code of the last valid beat. For
a beat with ``ok`` high and code x:

- c = x on the first valid beat after reset, on every valid beat while ``run_i`` is
  low, and while STEP is 0,
- otherwise c = min(max(x, c - STEP), c + STEP).

The average takes c in place of x, so ``e[n] = vref - (sum of R limited codes >>
RATE)``, and that e enters the error history. The following cases are settled by the
rule as it stands:

- A beat with ``ok`` low leaves c unchanged. The first valid sample after one or
  more suspect samples is limited against the last valid sample, by STEP and not by
  a multiple of it.
- The limiter follows every valid beat, also those that the average does not count
  because ``freeze_i`` or ``preset_i`` is high. A freeze does not hold c, so at the
  handback c is the last valid sample of the event and not a stale pre-event one.
  A preset neither loads nor clears c.
- ``run_i`` is high during soft start, and the limit applies as in steady state.
- The limit acts on the voltage code before the error is formed, so the reference's
  own move is not inside it. A reference step or ramp enters e in full at the next
  update. With vref held the rule is a limit on the step of e.

The bounds c - STEP and c + STEP are formed from the newest c and registered in every
clock, so the clock of the beat only compares the code with them and selects. STEP is
therefore read in the clock before the beat, and a change of STEP acts from the second
clock after it. The timing above is unchanged.

The reset value of 32 is well above any real move of the output between two samples
(24 ns) on the default plant:

- the reference at the largest ``VREF_SLEW`` (65.5 mV/us) moves 3.1 LSB a sample,
  and the output follows it no faster, so ramps and soft start are not limited,
- a 100 A load step with the testbench's 100 ns edges puts 60 LSB across the ESR
  over four samples, about 15 LSB a sample, and a 40 A step about 6 LSB,
- the difference of two samples with 2 LSB rms of noise has 2.8 LSB rms.

A load step with an edge shorter than two samples and above about 100 A is limited
for a sample or two, which delays part of its ESR jump in the average by one sample.

We ran the closed-loop tests with the reset value while the testbench's compensator
checker still held the unlimited arithmetic. Every update of ``cold_start``,
``prebias_start``, the ``steady_*`` points, ``vref_ramp``, ``ramp_steps``,
``load_step_linear``, ``current_balance``, the ``rotate_*`` tests,
``tob_handback_*``, ``tob_latency`` and ``tob_mode_pairs`` matched it, so the limit
never acted there and their results are those of the design without it. It acted
only on the injected outlier pairs of ``sensor_noise_loop`` and at the tone starts
of the frequency-response drive (``comp_freq``), where the forced code steps by
tens of LSB as one tone ends and the next begins. The tones are measured after 256
samples of settling and still agree with the programmed coefficients within 0.01 dB
and 0.1 degree.

With STEP at 32 a full-scale pair enters as one sample 32 LSB off. The first sample
moves c by 32, the second is suspect, and the next valid sample brings c back, since
the output has moved by far less than 32 LSB in between. One average at R = 4 is then
8 LSB (4 mV) off for one update, wherever the pair falls. The reset bank turns that
into duty steps of +1.35%, +0.72% and -0.72% on the next three updates (b0 e =
56,656 LSB of Q2.22 first). A phase takes a duty only at its own carrier start, and
the starts are 125 ns apart against 96 ns between updates, so each step reaches one
phase at most. The phase that takes the +1.35% gains 13.5 ns of on-time, which is
12 V x 13.5 ns / 120 nH = 1.35 A, and the next one 0.72 A. Until the loop takes the
2.1 A back, within about a crossover period, the output moves by 0.6 mV across the
0.3 mOhm ESR and by up to about 0.7 mV on the 1000 uF.

``dv/scripts/comp_outlier.py`` runs this on a per-clock model of the default plant:
eight phases that latch the duty at their carrier starts, the integer arithmetic at
R = 4 with the reset bank, 26 clocks from the strobe to a duty that a carrier start
can take, at 40 A and without noise, dither or dead time. It places the pair at 336
successive samples, which covers every alignment with the average and the carriers,
and compares each run with one without the pair. The excursion is 0.42 to 1.38 mV.
A full-scale equal outlier pair therefore moves the output of the default plant by
at most 1.4 mV with the reset coefficients and STEP at its reset value. Without the limit
the same model climbs by 551 to 661 mV.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Format
   * - e
     - signed 14 bits, 0.5 mV per LSB
   * - u history
     - signed Q2.22, saturated to -2 and just below 2 (x, or x - g past a limit)
   * - b_i
     - signed 24 bits, u LSB per e LSB (an integer gain of 2097.152 duty/V per unit)
   * - a_i
     - signed Q3.20
   * - accumulator
     - signed 60 bits, as a sum and a carry word

Note that b_i has no fraction bits. The four b_i of a type-III with zeros near the LC
resonance nearly cancel, and their sum (the integrator gain) is only a few units at
the default plant. The design script therefore rounds them so that the sum is kept.

Plant terms
-----------

The sequencer takes a snapshot of Vin, vref, the effective L and C, ESR and N,
computes the eleven terms one after another and publishes them together. The four
terms of the transient path are given in the transient path note (Plant terms).
``terms_o.valid`` rises with the first complete set, about 246 clocks after reset,
and a refresh takes about 245 clocks. Vin is
four times the code of the latest valid Vin sample, or ``PLANT_VIN`` before any.

Each term is the exact floor of an integer quotient, saturated to its field. The
quotient is estimated with the Newton reciprocal of the denominator and a 26-bit cut
of the numerator, then corrected by a few add or subtract steps against the
remainder, so no divide is built. The shared 26 x 26 multiplier registers its
operands, the four products of their 13-bit halves, the low half of the sum with
its carry and then the high half. The remainder is kept to 29 bits and the
correction steps change only the low 26 bits of the quotient, since the estimate is
within a few denominators of the result.

.. list-table::
   :header-rows: 1

   * - Term
     - Quotient (Vin in mV, vref code, L in nH, ESR in uOhm)
     - Field
   * - ``inv_vin``
     - 2^32 / Vin
     - 24 bits
   * - ``duty_ff``
     - vref 2^15 / Vin
     - Q0.16
   * - ``slope_up``
     - (2 Vin - vref) 65536 / (1000 L), 0 when Vo is not below Vin
     - Q6.12
   * - ``slope_down``
     - vref 65536 / (1000 L)
     - Q6.12
   * - ``inv_m1``
     - 2^20 1000 L / (16 N (2 Vin - vref)), full scale when Vo is not below Vin
     - Q4.20
   * - ``inv_m2``
     - 2^20 1000 L / (16 N vref)
     - Q4.20
   * - ``inv_esr``
     - 16000 4096 / (3 ESR)
     - Q8.12

A zero denominator gives full scale. The inverse slopes use the exact slope, not the
rounded ``slope_up`` and ``slope_down``.

Newton reciprocal and square root
---------------------------------

Both blocks accept one operand per clock. They count leading zeros, normalize and
read a 64-entry seed of 10 bits (``ag_newton_seed``, written by
``rtl/common/gen_newton_seed.py``) in one clock, and take two Newton steps, the
first at about 18 bits and the second at full width. The wide products are formed
from registered part products of the operand halves and added up in the next clock,
and the last two square root products cut the mantissa into thirds. The square root
runs the inverse square root iteration and multiplies by the mantissa at the end. A
power of two gives an exact reciprocal of 1.0, and a power of four an exact root of
1.0. A root that the last product leaves under 1.0 is raised to 1.0.

.. list-table::
   :header-rows: 1

   * - Block
     - Result
     - Latency
     - Error against double precision (LSB of Q1.24)
   * - ``ag_newton_recip``
     - ``recip_o`` = 1/m with x = m 2^(InW-1-shift_o), m in [1, 2)
     - 8
     - -1.25 to +0.35 measured, -1.5 to +0.5 checked
   * - ``ag_newton_sqrt``
     - ``root_o`` = sqrt(x) / 2^shift_o, in [1, 2)
     - 15
     - -2.04 to +0.22 measured, -2.5 to +0.5 checked

The errors are measured by the testbench over 54,000 operands of every magnitude for
InW of 32 (and 16 for the reciprocal) with FracW of 24. ``zero_o`` flags a zero
operand. The root of zero is 0 and the reciprocal of zero has no meaning.

RAM wrapper
-----------

``ag_ram_sp`` has one port with a read latency of one clock. ``rdata_o`` keeps the
word of the last read through idle and write clocks. An array of up to 4,096 bits is
built from flops. A larger one must tile onto the kit's 256 x 64 single-port macro
(``fakeram_256x64``, pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and
``rd_out``), with rows on the top address bits and 64-bit columns. The macro has no
write mask. Our own behavioural model of it is ``rtl/common/fakeram_256x64.sv``,
listed in ``rtl/common/macro_models.f`` for simulation only.

Coefficient design
------------------

``dv/scripts/comp_design.py`` designs the type-III for a plant. The compensator
has an integrator, two zeros at 0.7 of the LC resonance (1.0 or 0.5 if that does
better), a pole at the ESR zero and a second pole. It is mapped with the bilinear
transform prewarped at the crossover, and the modulator gain Vin and the 0.5 mV
and Q2.22 scales are folded into the register values.

With few phases the switching ripple at the sampler is large, and the ripple
frequency N fsw is not far above the crossover. Every gain that the compensator
has there turns into duty ripple, which the latching modulator folds down to low
frequencies, so the script tries the structures below in this order:

- R = 4, 8 and 16, since a longer average covers more of the ripple period,
- for each R, the second pole at half the control rate and, when it is lower, at
  half the ripple frequency, N fsw / 2.

The loop delay is made of 29 clocks of pipeline (24 clocks from the strobe to a
duty that a carrier start can latch when the table was made, plus margin; the
registered part products have since made it 26, which the margin covers), the
group delay of the
average, (R - 1) / 2 strobes, and D / fsw for the trailing-edge modulator that
latches the duty at its carrier start. The last term agrees with the switched
simulation below, whose load-step undershoot and rebound follow it closely also at
D = 0.3.

For each structure and for crossovers from 1.3 times the LC resonance up to fsw/4
(or a quarter of the control Nyquist rate) the script rounds the registers and
keeps a design when all of the following hold on the rounded values:

- the sampled closed loop is stable, with at least 50 degrees of phase margin and
  10 dB of gain margin,
- the sum of the b_i, which is the integrator gain, is within 15% of its exact
  value, because it is only a few units and the integrator gets slow when it
  rounds down,
- the duty ripple estimated from the fundamental of the stage ripple, the average
  and the compensator gain at N fsw is below 1.5% p-p.

The designs are ranked by crossover, and a later structure must beat an earlier
one by more than 5%. The first one that passes the switching check is taken.

Switching check
~~~~~~~~~~~~~~~

The check runs the closed loop against the switched stage. The summed phase
current and the capacitor voltage are stepped exactly between switch-node edges,
with 4 ticks of dead time, a 0.7 V body diode and 0.2 mOhm of DCR per phase. The
sampler adds 2 LSB rms of noise every strobe, the compensator averages R samples
and runs the interface arithmetic in integers, and the duty reaches the modulator
24 clocks after the last strobe. The block now takes 26 clocks; the table has
not been regenerated with that figure. Each phase latches the newest duty at its carrier
start and applies its own 4-bit dither. The run starts from zero with a soft start
at the testbench slew (a quarter of the rated 25 A per phase into the capacitor,
at most 20 mV/us), applies 40% of the rated load at the end of the ramp and
measures a 20 us window 80 us later, for seeds 1 to 3.

.. list-table::
   :header-rows: 1

   * - Quantity in the window
     - Limit
   * - compensator duty p-p, without noise
     - 2%
   * - output ripple p-p, with noise
     - ripple of the stage alone plus 0.5% of Vout
   * - mean output error, with noise
     - 1.5 mV

The ripple of the stage alone is the periodic steady state with a fixed on-time.
Without noise the duty p-p holds the ripple that passes the compensator and the
dither.

Table
~~~~~

``--table FILE`` writes the default bank and a table for 1, 4 and 8 phases, 0.5, 1
and 2 MHz, 5 and 12 V in and 0.5, 1.0 and 1.5 V out
(dv/tests/cases/comp_coef.txt). The default bank is designed at R = 4, the reset
value of ``COMP_CFG.RATE``. The run takes three to six minutes on eight cores::

    python3 dv/scripts/comp_design.py --table dv/tests/cases/comp_coef.txt

At twelve points no design passes these checks:

- one phase at 0.5 MHz, every input and output,
- one phase at 1 MHz from 5 V to 1.0 and 1.5 V,
- four and eight phases at 0.5 MHz from 5 V to 1.0 and 1.5 V.

We ran the candidates of these points through the switching check again with
240 us of settling instead of 80 us. Two different limits show up.

- With four and eight phases from 5 V, the modulator delay D / fsw (400 to
  600 ns at 0.5 MHz) holds the phase margin to 45 to 48 degrees at crossovers
  of 57 to 99 kHz. These designs regulate well (error under 0.2 mV at
  1.0 V, 1.4 mV at 1.5 V with four phases), and only the script's own
  50-degree target and its 80 us window rejected them. At eight phases from
  5 V to 1.5 V no candidate reaches 45 degrees, so that point is limited by
  the modulator delay of the block.
- With one phase the ripple sits at fsw itself, where the average of R = 16
  strobes (384 ns) takes little of it off. The usable crossovers are 20 to
  47 kHz, not far above the 14.5 kHz LC resonance, so the integrator is still
  settling 80 us after the ramp, and the duty carries 0.3 to 2.8% p-p of
  ripple. The mean
  error and the output ripple then sit close to the limits of the closed-loop
  tests (3 mV and 1% p-p), and the script's tighter limits (1.5 mV, the
  stage ripple plus 0.5%, 2% of duty) reject every candidate. This is a limit
  of the control rate, which cannot average over a whole switching period.

The script therefore has a second tier. Where no design passes the checks
above, it takes the candidates with at least 45 degrees of phase margin, 10 dB
of gain margin and the integrator within 15%, least duty ripple first, and
runs up to six of them through the switching check with 240 us of settling and
only the limits of the closed-loop tests: mean error within 3 mV and output
ripple under 1% of Vout p-p. The first that passes is written to the table
below a comment line of its own. The designs of the first tier are unchanged.

With one phase the second tier also tries every rate with the second pole at a
third of the switching frequency. The compensator updates the duty every 8R
clocks, which is not locked to the switching period, so each carrier start
latches the ripple in the duty at a drifting phase. At 0.5 MHz from 12 V to
1.0 V that ripple is about 400 LSB, and the latched values wander by about a
tick and add 2 to 3 mV p-p to the 4.7 mV of the stage. The lower pole takes
most of the ripple out of the duty for a few degrees of phase margin.

.. list-table::
   :header-rows: 1

   * - Point
     - R
     - Crossover
     - Phase margin
     - Error and ripple in the 240 us check
   * - 1 phase, 0.5 MHz, 5 V to 0.5 V
     - 16
     - 27.7 kHz
     - 48.7 deg
     - 2.53 mV, 4.79 mV p-p
   * - 1 phase, 0.5 MHz, 5 V to 1.0 V
     - 16
     - 27.7 kHz
     - 46.7 deg
     - 2.66 mV, 8.32 mV p-p
   * - 1 phase, 0.5 MHz, 5 V to 1.5 V
     - 16
     - 36.0 kHz
     - 45.9 deg
     - 0.54 mV, 8.51 mV p-p
   * - 1 phase, 0.5 MHz, 12 V to 1.0 V
     - 16
     - 38.4 kHz
     - 47.8 deg
     - 0.65 mV, 8.91 mV p-p
   * - 1 phase, 0.5 MHz, 12 V to 1.5 V
     - 16
     - 38.4 kHz
     - 46.6 deg
     - 0.40 mV, 10.87 mV p-p
   * - 1 phase, 1 MHz, 5 V to 1.0 V
     - 16
     - 32.1 kHz
     - 52.3 deg
     - 2.16 mV, 3.87 mV p-p
   * - 1 phase, 1 MHz, 5 V to 1.5 V
     - 16
     - 32.1 kHz
     - 51.1 deg
     - 1.87 mV, 4.00 mV p-p
   * - 4 phases, 0.5 MHz, 5 V to 1.0 V
     - 8
     - 56.7 kHz
     - 46.4 deg
     - 0.10 mV (0.80 mV of ripple over the stage's own)
   * - 4 phases, 0.5 MHz, 5 V to 1.5 V
     - 4
     - 59.3 kHz
     - 47.2 deg
     - 1.38 mV (4.59 mV of ripple over the stage's own)
   * - 8 phases, 0.5 MHz, 5 V to 1.0 V
     - 4
     - 90.0 kHz
     - 45.7 deg
     - 0.08 mV (1.30 mV of ripple over the stage's own)

In the closed-loop testbench (``make test TEST='steady_.*'``, 240 us of
settling) nine of the ten pass. Four of them used to fail, and the cause was in
the soft start, not in the designs. These designs have a velocity gain (the loop
gain times s at low frequency) of only 3 x 10^4 to 1.2 x 10^5 per second, so
the output lags the soft-start ramp by the slew over that gain, 150 to 300 mV
at the testbench slews. Power good rose at the end of the reference ramp and
armed the UV check with the output still below the UV threshold (80% of the
target in the testbench):

- ``steady_4ph_500k_5v_1v0`` and ``steady_1ph_500k_5v_0v5`` tripped UV as the
  ramp ended, at 0.78 V and 0.37 V, and showed no power good,
- ``steady_8ph_500k_5v_1v0`` reached 0.797 V, just above the threshold, and
  tripped UV on the 80 A load step that the testbench applies at power good,
- ``steady_1ph_500k_1v5`` took the load about 100 mV below the target and was
  still creeping up 240 us later, with an error of 3.02 mV.

Power good now waits for the output average to come within a window of the
target (Reference sequencer, Soft start). The four tests measure:

.. list-table::
   :header-rows: 1

   * - Test
     - Error
     - Ripple
   * - ``steady_1ph_500k_5v_0v5``
     - -0.19 mV
     - 4.43 mV p-p
   * - ``steady_1ph_500k_1v5``
     - +0.31 mV
     - 10.52 mV p-p (15 mV allowed)
   * - ``steady_4ph_500k_5v_1v0``
     - +0.38 mV
     - 2.14 mV p-p
   * - ``steady_8ph_500k_5v_1v0``
     - -0.10 mV
     - 1.88 mV p-p

The switching check of the script still applies the load at the end of the
ramp, without the wait, and its figures above are those of that check.

``steady_1ph_500k_1v0`` has no margin on ripple. Its output carries a wander of
about 4 mV p-p with a period of tens of microseconds, because the duty that
each carrier start latches samples the duty ripple at a phase that moves from
cycle to cycle. Over seeds 1 to 4 the test measured 7.7 to 9.9 mV p-p before
the wait for power good and 8.4 to 10.3 mV after it, against 10 mV, and
seed 1 now fails at 10.29 mV. It is a known issue until this point has a
design with less duty ripple.

Two points still have no design, and they are known issues:

- one phase at 0.5 MHz from 12 V to 0.5 V, where the best candidate (R = 16,
  31.6 kHz, 51.7 degrees) leaves 5.13 mV p-p of output ripple against the
  5.0 mV of 1% and a mean error of 1.95 mV. The stage alone gives 2.43 mV p-p,
  and the rest is duty ripple at fsw that R = 16 does not average out,
- eight phases at 0.5 MHz from 5 V to 1.5 V, where no candidate has 45 degrees
  of phase margin and 10 dB of gain margin.

At the second point the modulator delay D / fsw is 600 ns, against 87 ns of
pipeline and 36 ns of average. It comes from the rule that each phase latches
its on-time at its own carrier start (DPWM and gate guard, Modulator),
because a trailing edge then acts D / fsw after the duty was taken, whatever
the number of phases. Interleaving only shortens the wait for the next carrier
start, to an eighth of the period at most, and the script does not count that
wait. The multiply by the period takes one clock. A shorter delay needs a
modulator that moves the trailing edge of a pulse already under way, which the
on-time rule and the testbench's on-time check do not allow, so we left the
rule as it is.

The figures of this table were taken from the switching check of the first six
candidates of each point. A full run of ``--table`` with the second tier was
not repeated for lack of machine time, so the ten rows were written from the
script's own candidate order and check. After the lower pole was added, the
seven one-phase points were designed again one by one. Four rows changed (both
points at 0.5 MHz from 12 V and both at 1 MHz), and all four now have a second
pole at a third of the switching frequency. The script run alone for one phase
at 0.5 MHz from 12 V to 1.0 V gives the registers of that row exactly::

    python3 dv/scripts/comp_design.py --phases 1 --fsw 5e5 --vin 12 --vout 1.0

The steady-state tests of the second-tier points wait 240 us instead of 80 us
before they measure (``+SETTLE_US=240``). The script still exits 1 while any
point is missing.

The operating points of the closed-loop tests get these designs.

.. list-table::
   :header-rows: 1

   * - Point
     - R
     - Second pole
     - Crossover
     - Phase margin
   * - 8 phases, 1 MHz, 12 V to 1.0 V (default bank)
     - 4
     - 5.2 MHz
     - 249 kHz
     - 52.0 deg
   * - 1 phase, 1 MHz, 12 V to 1.0 V
     - 8
     - 500 kHz
     - 94 kHz
     - 55.4 deg
   * - 4 phases, 2 MHz, 5 V to 0.5 V
     - 4
     - 5.2 MHz
     - 244 kHz
     - 58.7 deg
   * - 8 phases, 0.5 MHz, 12 V to 1.5 V
     - 4
     - 5.2 MHz
     - 125 kHz
     - 52.7 deg
   * - 8 phases, 1 MHz, 5 V to 1.5 V
     - 4
     - 5.2 MHz
     - 113 kHz
     - 50.8 deg

The default plant (8 x 120 nH, 1000 uF, 0.3 mOhm, 12 V, 1.0 V, 1 MHz, R = 4) gives a
crossover of 249 kHz with 52.0 degrees of phase margin and 22.6 dB of gain margin.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
     - Hex
   * - ``COEF0_B0``
     - 7082
     - 0x001BAA
   * - ``COEF0_B1``
     - -6838
     - 0xFFE54A
   * - ``COEF0_B2``
     - -7080
     - 0xFFE458
   * - ``COEF0_B3``
     - 6840
     - 0x001AB8
   * - ``COEF0_A1``
     - -1573652
     - 0xE7FCEC
   * - ``COEF0_A2``
     - 355906
     - 0x056E42
   * - ``COEF0_A3``
     - 169170
     - 0x0294D2

For a single plant the script prints the design, the switching check and a 50 A
load step run with the integer arithmetic against the averaged plant. It exits 1
unless the design passes with at least 45 degrees and the step settles.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``comp_linear``, ``comp_rates``, ``comp_suspect``, ``comp_r1``
     - every update bit-exact against the C model of the interface arithmetic, every R
       and RATE changes, suspect samples, back-to-back updates at R = 1, the latency
   * - ``comp_sat``
     - saturation and anti-windup with wild coefficients and crossed limits
   * - ``comp_windup``
     - on the reset bank, error pulses of -300 and +300 LSB that clamp after a preset
       leave the duty no further than 16 LSB past the preset against the pulse once
       the error is gone
   * - ``comp_preset``
     - presets, freezes and run drops, also during an update
   * - ``comp_bank``
     - bank swaps under load while the idle bank is rewritten
   * - ``comp_reset_flags``
     - reset values of the bank flags behind ``bank_o``, then bank swaps
   * - ``newton``
     - both Newton blocks against double precision, and their latency
   * - ``plant_terms``
     - every term against exact quotients, saturation and the Vin source
   * - ``plant_terms_reset``
     - reset values of the divider's zero, saturation and limit flags, first set
   * - ``ram_sp``
     - the flop and the macro mappings against a reference memory
