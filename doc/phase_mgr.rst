Phase manager
=============

The phase manager (``ag_phase_mgr``) decides which phases switch, gives each
one an interleave slot, trims each phase's duty so that the phases share the
current, and adds and sheds phases. The active phases always form one window
of consecutive phases, modulo eight, that starts at a base phase. Adds and
sheds lengthen and shorten the window at its top end, and a rotation moves its
base up by one. Without rotation the active set is therefore always phases
0 to n-1.

Every change of the window is made at a switching-cycle boundary (the clock
after ``wrap_i``), with three exceptions. A fast add is made in the clock after
the ``oc_i`` or ``trip_i`` pulse, a commit is acted on two clocks after
``commit_i``, and the end of a rotation is timed against the next wrap (see
Rotation). A phase is never cut while it carries current. A phase that leaves
is handed over: it keeps switching while the balance loop takes its current to
zero, and it is gated off only near zero.

The committed limits (COUNT and MIN as clamped, the mode, the dwells and the
rotation interval) are decoded into registers of their own in the clock after
they change, and every decision reads only these registers. The commit is
therefore acted on one clock later, in the clock when they first hold the new
values, so that no decision mixes old and new fields. While the converter
switches, a commit lands one clock after a wrap and the master period is at
least 167 clocks, so the extra clock moves no other decision. An assertion
checks that the registers match the configuration whenever it held still in
the clock before.

The unit is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ag_phase_mgr``
     - Top, wiring and the cross-unit assertions
   * - ``ag_pm_set``
     - Window, slots, add and shed dwell, rotation interval, handover start and
       end, wrap prediction for the end of a rotation
   * - ``ag_pm_cycle_avg``
     - Per-phase accumulators, one shared divide-by-count pipeline
   * - ``ag_pm_balance``
     - Latest averages, the two means, trim integrators and proportional path,
       join cut and carrier-move corrections, trimmed duties, deviations
   * - ``ag_pm_handover``
     - Ramps of the leaving and incoming phases' targets, the gate-off condition
       and timeout
   * - ``ag_pm_recip``
     - Constant table round(2^16/n) for n = 1..255

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_core_i``
     - in
     - Committed ``MODE``, ``PHASES.COUNT`` and ``PHASES.MIN``
   * - ``cfg_i``
     - in
     - Committed ``PM_*`` fields
   * - ``commit_i``
     - in
     - One-clock pulse when a commit is applied
   * - ``run_i``
     - in
     - The converter may switch. Low resets the unit to the committed set.
   * - ``duty_i``
     - in
     - Compensator duty, Q0.16. Taken every clock.
   * - ``duty_update_i``
     - in
     - Not used, because the duty is taken every clock
   * - ``iph_i[p]``
     - in
     - Phase current verdicts. Only beats with ``ok`` high are used.
   * - ``cstart_i[p]``
     - in
     - Carrier start of phase p. Also times the join cut and the carrier-move
       corrections.
   * - ``wrap_i``
     - in
     - Master carrier wrap, the switching-cycle boundary. The count between two
       wraps is taken as the master period.
   * - ``oc_i[p]``
     - in
     - OC cut started on phase p
   * - ``trip_i``
     - in
     - Transient detector trip (tied low in the top for now)
   * - ``event_open_i``
     - in
     - A transient event is open
   * - ``phase_duty_o[p]``
     - out
     - Trimmed duty of phase p, registered
   * - ``active_o``
     - out
     - Phases that switch, the leaving phase of a handover included
   * - ``carry_o``
     - out
     - Phases in the current sum. Equal to ``active_o`` (see Handover).
   * - ``slot_o[p]``
     - out
     - Interleave slot of an active phase, 0 for an idle phase
   * - ``n_slots_o``
     - out
     - Slot spacing divisor. The DPWM offsets phase p by slot x period / n_slots.
   * - ``n_active_o``
     - out
     - Number of phases in ``active_o``
   * - ``override_busy_i``
     - in
     - The override owns the gates (see Cycle averages).
   * - ``iph_avg_o[p]``
     - out
     - Current of phase p for the DPWM's dead-time compensation (see Cycle
       averages).
   * - ``deviation_o[p]``
     - out
     - Deviation of phase p's mean from the average of the phases, summed-current
       LSB, for the transient solver's current window (see Deviations)

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``MODE``
     - LINEAR_SHED enables automatic add and shed. LINEAR, TOB and
       TOB_ADAPTIVE run a fixed count.
   * - ``PHASES.COUNT``
     - Fixed count, and the upper limit of shedding. 0 is taken as 1 and values
       above 8 as 8.
   * - ``PHASES.MIN``
     - Lower limit of shedding. 0 is taken as 1 and values above COUNT as COUNT.
   * - ``PM_ROTATE``
     - Switching cycles between rotations, 0 turns rotation off
   * - ``PM_BALANCE``
     - Integrator shift s (0..15) and trim limit L in duty LSB
   * - ``PM_SHED_THRESH``
     - ADD and SHED thresholds, signed, current LSB per active phase
   * - ``PM_DWELL``
     - Add and shed dwell in switching cycles. 0 is taken as 1.
   * - ``PM_HANDOVER``
     - Ramp length H in switching cycles and zero band Z in current LSB

Window and slots
----------------

The state is the base phase b and the window length n (1 to 8), which counts
a leaving and an incoming phase while a handover runs. Phase p is active when
(p - b) mod 8 < n. After reset, and while ``run_i`` is low, b = 0 and n is the
committed count.

Whenever the window changes it is re-spaced: the phase at window position j,
that is phase (b + j) mod 8, takes slot j, and ``n_slots_o`` = n. The base
phase therefore always has slot 0, and idle phases show slot 0. A shed keeps
the spacing of n phases until the leaving phase is gated off, and the
remaining phases are re-spaced in the same clock.

The one exception is the drain at the end of a rotation (see Rotation). The
staying phases then already have their final slots, n - 1 of them, and the
leaving phase shares slot 0 with the next base phase until it drops out, so
``n_slots_o`` = n - 1 for that short time.

A phase whose slot fraction changes while it stays active gets a one-time duty
correction (see Carrier moves).

Cycle averages
--------------

Each phase accumulates the current of its ``iph_i`` beats that have ``ok`` high
(the sum S and the count c) from one of its own ``cstart_i`` pulses to the next.
A beat in the clock of a carrier start belongs to the new window. The count
stops at 255 and later samples of the window are dropped. At the carrier start
the window closes, and its average is

::

    R[c] = round(2^16 / c)            (round half up, R[1] = 65536)
    A    = (S * R[c] + 2^15) >>> 16   (saturated to -1024..1023)

Samples are placed by the clock of their verdict, not by their strobe time,
which shifts the window by about one sample period. A window gives no average
when it was not opened by a carrier start (the first window after the phase
joins, or after ``run_i`` rises) or holds no valid sample. Every other window
gives one, and it is clean unless one of the following holds. The balance loop
and the handover take clean averages only, while ``iph_avg_o`` takes every
average, because after an event the DPWM needs the new current at once. A
window is not clean when:

- ``event_open_i`` was high in any clock of it, from the opening carrier start
  to the closing one, both included,
- the phase's slot, ``n_slots_o`` or the phase's membership of ``active_o``
  changed in any clock of it, again with both carrier starts included (the
  clock in which the new value is first shown counts).

In every clock in which ``override_busy_i`` is high the open windows drop their
samples and count, so the window in which an override ends averages only the
samples after it. Such a window is never clean.

``iph_avg_o[p]`` is 0 while phase p is not in ``active_o`` or ``run_i`` is low.
Otherwise, while ``override_busy_i`` is high it takes every valid sample of the
phase, and at other times every average of the phase, clean or not. An
override moves the currents far inside one window, and in a hold each phase's
current stays within half its ripple of its latest sample.

From the clock in which a phase joins ``active_o`` until its first sample or
average is taken, ``iph_avg_o[p]`` is 1023, the largest positive value. The
phase's inductor starts from zero, so its first valleys are not below zero,
and a value of 0 would make the DPWM take the low-to-high dead time from
pulses that do not lose it. The first window after a join gives no average,
so this covers at least the first two pulses.

Carrier starts of idle phases are ignored, and their accumulators are held
clear. The closed windows wait for one shared pipeline (lowest phase first),
so an average is ready 5 clocks after its carrier start when no other phase
waits, and at most 12 clocks after it. The divide by the count multiplies by
two halves of the reciprocal in one clock and adds them in the next.

Balance loop
------------

Two means are formed from the latest average A[p] of each phase, with the
constant table K[N] = 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096 for
N = 1..8::

    mean = (sum * K[N] + 2^14) >>> 15

- The balance mean M sums the active phases that have an average and are
  neither leaving nor the incoming phase of a rotation, and N is their number.
- The load per phase P sums all active phases (a phase without an average yet
  counts as zero), and N = ``n_active_o``. P is only used when every active
  phase has an average.

One multiplier serves both means on alternate clocks. Each is refreshed every
2 clocks and lags the averages by about 5 clocks.

When the average A of phase p arrives, its trim is updated. The integrator
is a signed accumulator with 15 fraction bits, and the trim adds the error of
the same average with a fixed proportional gain of 8 duty LSB per current LSB::

    target = M, the ramp target T for the leaving phase,
             or P0 - T for the incoming phase of a rotation (see Rotation)
    e      = target - A
    acc    = clamp(acc + e * 2^(15 - s), -L * 2^15, L * 2^15)
    trim   = clamp(floor(acc / 2^15) + 8 * e, -L, L)

The leaving phase of a handover uses its own limit and shift in these
formulas, L = 8191 (one eighth of the period) and s = min(s, 1), and keeps
them for every average that arrives while it is leaving. The incoming phase of
a rotation uses the same limit and shift until the handover ends, because it
follows the leaving phase's ramp in mirror image. The leaving phase of a
rotation skips its updates until the incoming phase has its first average.
The reasons are given under Handover and Rotation.

The update is skipped for the first average of a phase after it joins, which
only seeds A[p], because the mean it would be compared with does not contain
the phase yet. It is also skipped while M has no phase in it. The trims of idle
phases are held at zero.

Deviations
----------

The transient solver bounds each phase's own current in an override, so it
needs to know how far each phase's mean lies from the average of the phases.
We give it ``deviation_o[p] = N W[p] - (sum of W over the active phases)``,
with N = ``n_active_o`` and ``W[p]`` the latest average of phase p from a
whole window, clean or not. A window is whole when no clock of it had
``override_busy_i`` high. The window in which an override ends averages only
the samples after it, over part of a period, so it is never whole.

An override moves every phase by the same current, but each phase resumes its
carrier at another position than at the takeover, so the deviations of before
it no longer hold exactly afterwards. Every phase is therefore marked stale in
each clock of ``override_busy_i``, and the outputs keep the set of before the
override until every active phase has a whole window after it. The set is
formed in three clocks from one clock's averages. It is frozen while
``event_open_i`` is high, so that every request of an event sees the same set.
A change of ``active_o`` clears the set, and so does a low ``run_i``. Until
every active phase has a whole window after that, the outputs are zero and the
solver takes the phases' offsets from their carriers alone. The output of an
idle phase is always zero.

The windows of the phases close at their own carrier starts, up to one period
apart, so a change of the common current within a period is read as a small
deviation.

Loop gains
----------

A duty offset of one LSB moves a phase current by
g = Vin T / (L_phase x 65536 x 93.75 mA) current LSB per switching cycle. This
is 0.0163 on the default plant and ranges from 0.003 (5 V, 2 MHz, 129 nH) to
0.036 (12 V, 0.5 MHz, 108 nH). The winding resistance adds a pull of only
T R / L_phase per cycle (0.0017 at 0.2 mOhm and 1 MHz), so over the time the
loop acts the plant is an integrator. A trim takes effect about one and a half
cycles after the middle of the window whose average produced it.

An integrator alone on this plant is a double integrator that only the winding
resistance damps, and the delay of the average takes that damping away. On the
default plant at s = 4 the phase currents would swing by several amperes with a
period of 150 to 200 us. The proportional term gives the loop a crossover at
about 8g rad per cycle (0.13 on the default plant) and puts the integrator's
zero at 2^-s / 8. With the delay included, the loop is stable for every s over
the range of g above, and its damping ratio is at least 0.6 for s >= 3 (the
lowest value is set by the delay at 12 V and 0.5 MHz). We use s = 4 to 6.

The leaving phase runs the same loop with s = min(s, 1). With the delay
included its damping ratio is 0.28 at g = 0.003, 0.76 on the default plant
and 0.41 at g = 0.036. That is less than the staying phases get, but the
handover ends the first time the phase is inside the zero band, so an
overshoot costs time rather than current.

The spread that remains is set by the compensator duty. Each phase latches the
duty at its own carrier start, and the duty varies from one latch to the next
(about 180 duty LSB rms at the default point, more at 5 V and with fewer
phases). Every phase therefore takes its own random steps of current, which the
loop suppresses only within its bandwidth. On the default plant this leaves
well under 1 A between phases averaged over 50 us.

Trimmed duty
------------

::

    phase_duty_o[p] = clamp(duty_i + trim[p] - cut[p] + move[p], 0, 0xFFFF)

The join cut ``cut`` applies only to the leaving phase of a rotation, for two
of its carrier starts, and the move correction ``move`` only to the first
carrier start of a phase at a new offset. Both are zero otherwise and are
described under Rotation and Carrier moves. The register follows ``duty_i``
one clock later. A trim changes 9 to 16 clocks
after the carrier start of its own phase and never near the next one (the
period is at least 167 clocks), so the DPWM latches a consistent pair at each
carrier start. Idle phases show ``duty_i`` from the previous clock.

The trim limit L is held in a register of the unit, so a committed change of
L reaches the clamps and the integrator one clock after the configuration
changes.

Add and shed
------------

In LINEAR_SHED a level v between MIN and COUNT sets the wanted count. v is
COUNT when ``run_i`` rises. At every ``wrap_i`` with no event open and with an
average from every active phase, two counters advance.

- The add counter counts wraps with P > ADD and clears on any other such wrap.
  When it reaches the add dwell, v rises by one (up to COUNT) and both counters
  clear.
- The shed counter counts wraps with P < SHED and clears on any other such
  wrap, and it is held at zero while a handover runs. When it reaches the shed
  dwell, v falls by one (down to MIN) and the counter clears.

Both comparisons are strict. A wrap at which some active phase has no average
yet leaves both counters as they are. A rise of v is applied in the same clock
(the window grows by one and is re-spaced), and a fall starts a shed handover
of the top phase of the window, (b + n - 1) mod 8. Only one handover runs at a
time, so a count that falls by more than one sheds phase after phase.

Fast add
--------

An ``oc_i`` pulse on an active phase, or a ``trip_i`` pulse, adds every enabled
phase in the next clock when no event is open. If fewer than COUNT phases are
active, not counting a leaving phase, any running handover is cancelled (its
leaving phase stays as a normal phase), the window grows to COUNT and is
re-spaced, v is set to COUNT, and both dwell counters clear. The DPWM starts
each new phase at its first carrier start with the new slot. When the add falls
after the DPWM's capture, that start is one master cycle later (DPWM and gate
guard, section Master carrier). Otherwise the pulse changes nothing. Sheds
after a fast add need the full shed dwell again.

Rotation
--------

Rotation runs when ``PM_ROTATE`` is not 0 and fewer than eight phases remain
after any running handover. A counter counts wraps with no event open and no
handover running, and stops at ``PM_ROTATE``. A rotation starts at the first
wrap at which the counter has reached ``PM_ROTATE``, no handover runs, and the
window has the wanted count, and the counter then restarts from zero. The end
of one handover and the start of the next rotation are therefore at least
``PM_ROTATE`` cycles apart, which lets the voltage loop settle in between.

A rotation adds the incoming phase (b + n) mod 8 at the top of the window and
hands over the base phase b. The window grows to n + 1 and is re-spaced, so
the base phase keeps slot 0, the incoming phase takes slot n, the slot just
ahead of the base phase's carrier start, and the phases between move a little
earlier (see Carrier moves). When the handover ends the base moves to b + 1
and the n staying phases are re-spaced again.

The incoming phase starts from zero current at its first carrier start, in
the master cycle after the rotation starts, because it joins the DPWM's
capture at the end of that cycle. Its first pulse lifts it to half its ripple
current, about 11 A at 0.5 MHz (12 V to 1.5 V, 120 nH), and it stays there
with its valley near zero. The leaving phase gives up the same current in the
join cut: its next two pulses are shortened by D (1 - D) / 2 of duty in all,
the amount that takes half the ripple current off a phase, with D taken as
``duty_i``. The cut is split 1 : n between the two pulses, because the
incoming phase's pulse falls n / (n + 1) of a period after the first of them,
and this split balances the charge of the pair over the join. The cut comes
from one multiplier for D squared and one for the split, which multiplies the
two halves of the cut by 1/N from the constant table in one clock and adds
them in the next. The cut therefore follows ``duty_i`` by three clocks.

From the incoming phase's first average on, the two phases follow ramps that
add up to the current P0 of the leaving phase when the rotation started::

    T  = ramp of the leaving phase, restarted at P0 - A1 when the
         incoming phase's first average A1 arrives (Handover)
    P0 - T = target of the incoming phase

The incoming phase is left out of the balance mean until the handover ends,
because its current is set by the ramp, and it has the leaving phase's range
(L = 8191, s = min(s, 1)) for as long as the handover runs. The leaving phase
skips its trim updates until A1 has arrived, because until then its ramp does
not account for the cut. At the end of the handover the incoming phase's trim
is clamped back to the balance limit.

The leaving phase is not gated off at a wrap, as a shed's is. As soon as its
handover is done, the staying phases take their final slots (n - 1 of them in
n - 1 slots, the leaving phase sharing slot 0), and the DPWM moves them at the
next wrap. The leaving phase drops out 3 clocks ahead of that wrap, before its
next carrier start, so that it ends on a whole cycle and the staying phases
close the gap in the same clock. The unit takes the master period as the count
between the last two wraps. The drop waits for a later wrap when the drain
started less than 15 clocks before this one, which keeps the new slots ahead
of the DPWM's capture. While an event is open the drop waits. It then comes 3
clocks ahead of the first wrap after the close, or ahead of the next wrap when
the close comes 4 clocks or fewer before the first. If the
period changes during the drain the leaving phase can still start a pulse at
the wrap, and it is then cut 1 clock later, as it was before.

Earlier versions kept both phases in the base phase's slot for the whole
handover. The pair then pulses together, which puts a ripple at the switching
frequency on the output and into the compensator's duty, and at 0.5 MHz the
duty latched at the shared slot sat about 2,000 LSB above the next slot. The
output left the 1% band by up to 10 mV in ``rotate_500k``. Spacing the window
evenly throughout the rotation removes that ripple, and the join cut, the move
corrections and the drain remove the steps that made the even spacing worse
before.

Carrier moves
-------------

The DPWM places phase p at slot x period / n_slots and moves a phase at a
wrap. A move earlier by d shortens one cycle of that phase by d and leaves its
current d x Vout / L higher than before, and a move later lengthens it.
Uncorrected, the moves of one rotation of four phases add about 20 A of
inductor current at 0.5 MHz.

Each phase keeps its slot fraction f = slot x ceil(2^16 / n_slots). When f
changes while the phase stays active, the phase's first pulse at the new
offset is corrected by::

    move = duty_i x (f_new - f_old) / 2^16      (f difference modulo 2^16, signed)

that is by D times the move, which takes the current back where it would have
been. The pulse at the new offset is the phase's first after the next wrap,
so the correction waits for the phase's own carrier start at the old offset if
that is still to come in the present master cycle. One multiplier serves the
phases in turn, lowest phase first. A move is seen one clock after the new
slot is shown, and its correction reaches ``phase_duty_o`` 5 clocks after its
phase is taken, ahead of the earliest moved carrier start
(an eighth of the period after the wrap at the least). A second move before
the first is applied adds to it. The corrections apply to every re-spacing with ``run_i`` high: adds, sheds,
fast adds, commits and rotations.

Handover
--------

A shed, a rotation and a commit that lowers the count are handovers. The
incoming phase, if any, is active from the start. The leaving phase stays in
``active_o`` and ``carry_o`` and keeps switching while its trim integrator
tracks a target that ramps from its latest average A0 (0 if it has none) to
zero over H counted wraps::

    start:    T_fix = A0 * 2^16,  k = 0,  step = A0 * R[H]
    each wrap with no event open, while k < H:
              T_fix = T_fix - step,  k = k + 1
    T = 0 when k >= H, else (T_fix + 2^15) >>> 16

With H = 0 the target is zero at once. In a rotation the ramp restarts once,
at the incoming phase's first average A1, from P0 - A1 with k = 0 and the step
taken anew (see Rotation). The handover is done after an average of the
leaving phase with both \|A\| <= Z and \|T\| <= Z. A shed's leaving phase is
then gated off at the next wrap with no event open, and it leaves
``active_o`` and ``carry_o`` in that clock, when the remaining phases are
re-spaced. A rotation's leaving phase drains and drops out just ahead of the
next wrap, and the base moves to b + 1. A handover under load therefore lasts at least H cycles, and
in practice as long as the loop takes to bring the phase to zero.

A phase resists being taken below half its ripple current. While its valley
current is positive it loses the low-to-high dead time from its duty. Once the
valley turns negative, the high-side body diode conducts in that dead time and
the phase gets its whole duty back, which is a step of dead_lh / P in duty
(787 LSB for 4 ticks at a period of 333, 1570 LSB at a period of 167). To
reach zero average current the leaving phase needs a trim beyond that step,
and its error near the step is only half the ripple. This is why the leaving
phase has the wide limit of 8191 and the faster integrator given under
Balance loop. With the balance limit (L = 512) and s = 6 it would park at half its
ripple, about 3.6 A on the default plant, and never reach a band of Z = 16.
The wide limit covers a dead time of up to one eighth of the period less what
the ramp needs.

A handover is bounded. When it has counted H + 128 wraps with no event open,
the leaving phase is gated off at the next counted wrap whatever its current.
This is meant for a phase that gives no usable average, for example one whose
samples are all suspect, or a dead time beyond the wide limit. The sum then
loses the current the phase carried, which the timeout does not bound.

In the closed-loop testbench on the default plant (1 MHz, 12 V to 1.0 V,
Z = 16) we measured over seeds 1 to 8:

.. list-table::
   :header-rows: 1

   * - Case
     - Handovers
     - Counted wraps
     - Plant current at gate-off
   * - Commit from 8 to 6 phases at 150 A, H = 32
     - 16
     - 50 to 68
     - 0.99 to 1.53 A
   * - Rotation of 4 phases at 100 A, H = 32
     - 124
     - 33 to 62
     - -0.37 to 1.56 A
   * - Sheds at 2 A, H = 16
     - 56
     - 1
     - below 0.8 A
   * - Sheds on a ramp down at about 7 A per phase, H = 16
     - 56
     - 59 to 67
     - 1.27 to 1.56 A

None ended on the timeout. At 2 MHz, commits from 8 to 6 phases at 12 V and
from 4 to 2 phases at 5 V took 36 to 55 wraps, and at 0.5 MHz (12 V to 1.5 V)
36 to 37 wraps.

Rotations at 0.5 MHz every 40 cycles (12 V in, 60 A on four phases, seeds
1 to 3 and 7) completed 7 handovers per run with no fault. Phases were gated
off at 0.19 to 1.54 A, and each incoming phase stayed above -1.9 A over its
first three periods.

.. list-table::
   :header-rows: 1

   * - Test
     - Output
     - Output band
   * - ``rotate_500k`` (4 phases, 1.5 V)
     - -8.4 to -10.4 mV, +12.2 to +13.3 mV
     - 15 mV
   * - ``rotate_500k_4ph_1v0`` (4 phases, 1.0 V)
     - -6.7 to -8.7 mV, +7.0 to +8.4 mV
     - 10 mV
   * - ``rotate_load`` (4 phases, 1 MHz, 1.0 V, 100 A, seeds 1 to 3)
     - -4.0 to -5.1 mV, +3.8 to +4.4 mV
     - 10 mV

Before the change ``rotate_500k`` reached -16.5 and +24.7 mV. The largest
excursion now follows the join by 3 to 5 us, so the band is kept with a
margin of under 2 mV at 1.5 V.

One phase at 0.5 MHz (``rotate_500k_1ph``, 12 V to 1.5 V, 15 A, seed 7) leaves
the band at -16.1 and +16.3 mV. Its compensator design leaves about 10 mV p-p
of ripple in steady state, so the handover has about 5 mV of the band left.
The mean of the output samples rises by about 13 mV within 10 us of each join
and returns over about 50 us, and it falls by about 6 mV when the leaving
phase drops out. The join itself is balanced: the two cuts (1,877 and 1,833
LSB) take 11.3 A off the leaving phase one period apart, with the incoming
phase's first pulse half a period after the first cut. After the join both
phases run with their valley current below zero, where each low-to-high dead
time adds about 4 / 667 of duty (393 LSB), and the compensator has to take
300 to 400 LSB off the duty. With a crossover of 38.4 kHz it takes tens of
microseconds to do so, and it has to put the duty back when the leaving phase
drops out. The DPWM now compensates the dead time of each phase from its own
current (DPWM and gate guard, section Dead-time compensation), which removes
the step, and the output stays within -15.7 and +10.5 mV. The low point now
comes 2 to 4 us after the leaving phase is gated off at about -9 A (its cycle
mean 1.5 A) at the end of each handover, when the staying phase alone takes the
load, so the rotation at one phase is still a known issue.

A handover is cancelled when more phases are wanted than remain after it: a
commit that raises the count, a rise of v in LINEAR_SHED, or a fast add. The
leaving phase then becomes a normal phase, and the window is re-spaced (a
cancelled rotation keeps both phases and ends with n phases in n slots). A
rotation cancelled during its drain also keeps the leaving phase.

``carry_o`` is equal to ``active_o``, because a leaving phase switches until
it is gated off and is not switched again afterwards. At gate-off its average
is within Z, unless the handover timed out, and the sum loses that current for
the time the driver takes to bring it to zero.

Commits and events
------------------

A commit is acted on in the clock after ``commit_i`` and at every later wrap.
A higher count is applied at once, with re-spacing. A lower count starts a
handover at the next wrap. A change of ``MODE`` keeps the window, and from
LINEAR_SHED to another mode the window grows to COUNT.

While ``event_open_i`` is high nothing in the window changes. In that time:

- commits, dwell decisions, rotation starts and handover ends wait, and
  the first wrap after the event applies them,
- a fast add request is kept and applied at the first wrap after the event,
- the dwell and rotation counters and the handover ramp do not advance,
- every open averaging window is marked unusable, so trims hold until the
  first full cycle after the event.

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Phase manager behaviour
   * - LINEAR
     - Fixed count COUNT, rotation if enabled, balance loop
   * - LINEAR_SHED
     - As LINEAR, with automatic add and shed between MIN and COUNT and fast adds
   * - TOB, TOB_ADAPTIVE
     - As LINEAR until the transient path is present

In the fixed-count modes every enabled phase is already active, so a fast add
changes nothing there.

Reset and run low
-----------------

After reset the outputs show phases 0 to 7, slot p for phase p, ``n_slots_o`` =
``n_active_o`` = 8 (the reset value of ``PHASES.COUNT``), and
``phase_duty_o`` = 0. From the first clock on they follow the committed count.

While ``run_i`` is low the window is phases 0 to COUNT-1 with canonical slots,
any handover, pending fast add and counter is cleared, v = COUNT, all trims,
averages and accumulators are cleared, and ``phase_duty_o[p]`` = ``duty_i`` of
the previous clock. A commit while ``run_i`` is low is shown in the next clock.

Assertions
----------

- ``active_o`` is contained in ``carry_o``, and its population count equals
  ``n_active_o``, which is between 1 and 8.
- ``active_o`` is the window of b and n.
- At most one phase is leaving, it is active, and it is present exactly while a
  handover runs.
- Every active phase's slot is below ``n_slots_o``, which equals n except
  during a drain (n - 1), and slots are unique among active phases outside a
  drain. A drain happens only in a rotation's handover.
- Every trim is within plus or minus L, or 8191 for the leaving phase and for
  the incoming phase of a rotation, and idle phases have zero trim.
- The incoming phase of a rotation is present exactly while a rotation's
  handover runs.
- The join cut runs only in a rotation, and a pending, waiting or armed move
  correction belongs to a carried phase.
- A timeout always ends the handover.
- The averaging arbiter grants one pending phase at a time.

Unit bench
----------

The bench (``dv/unit/pm``) drives the unit with a carrier model (period 167,
offsets slot x period / n_slots) and a cycle-level current model per phase.
At each of its carrier starts a phase moves by:

- 0.1 of the difference between the equal share and the mean of the active
  phases, which stands for the voltage loop,
- 0.002 of the difference between its open-loop share (the equal share plus a
  per-phase offset) and its current, which stands for the winding resistance,
- 0.02 current LSB per duty LSB of its duty against the mean duty.

A phase starts at its open-loop share when ``run_i`` rises and at zero when it
joins later. Samples arrive every 8 clocks with a symmetric ripple of plus or
minus 10 LSB, and one in sixteen is suspect. Two handover tests change the
model. One scales the ripple to plus or minus 40 LSB and adds the dead-time
step, 785 duty LSB (2 ticks of 167) taken off the duty of a phase whose
current is above half its ripple, and a share of it over the 12 LSB below.
The other makes every sample of one phase suspect. A scoreboard checks every
cycle average bit-exactly against the rules above. In ``pm_reset_run`` and
``pm_balance`` a second scoreboard repeats the trim arithmetic on every average
and checks ``phase_duty_o`` of every active phase in every clock, with the new
trim due 4 clocks after the average. Every test also checks that the active
set is one window, that slots are unique outside a rotation, that idle phases
carry ``duty_i``, and that every gated-off phase with valid samples is within
Z + 8 current LSB.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``pm_reset_run``
     - Reset set, run-low set following a commit, trims cleared with run low
   * - ``pm_balance``
     - Four phases with offsets of +60, -40, +20 and -40 LSB come within 8 LSB
       after 43 cycles and then stay within 3 LSB for 600 cycles
   * - ``pm_rotate``
     - Three phases, rotation every 40 cycles, each rotation steps the set by one
   * - ``pm_shed_add``
     - Shed from 6 to MIN = 2, add back to 6 under load, shed again, OC adds all six at once
   * - ``pm_commit_hold``
     - Commit from 8 to 6 held by an open event, two handovers, raise to 8 applied at once
   * - ``pm_handover_dead``
     - Commit from 8 to 6 at 200 LSB per phase with the dead-time step, both
       handovers end in the zero band within 72 counted wraps (56 to 62 seen)
   * - ``pm_handover_timeout``
     - Commit from 8 to 7 with phase 7 blind and a 20-cycle event inside, the
       phase is gated off at exactly H + 129 counted wraps (360 to 380 LSB in
       this model, where its trim is frozen)
   * - ``pm_deviation``
     - Four phases at +60, -40, +20 and -40 LSB with the trims held at zero
       give deviations within 4 LSB a phase of N times each current less the
       sum, summing to zero, frozen over a 3-cycle event and at its close,
       taken again within 4 cycles after it, and zero before run and with run low

The first seven tests pass in both simulators for seeds 1 to 3, and the whole
set runs in about 5 seconds in the simulator. ``pm_deviation`` was run in the
simulator at seed 1 only.
