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
after ``wrap_i``), except a fast add, which is made in the clock after the
``oc_i`` or ``trip_i`` pulse, and a commit, which is acted on in the clock after
``commit_i``. A phase is never cut while it carries current. A phase that
leaves is handed over: it keeps switching while the balance loop takes its
current to zero, and it is gated off only near zero.

The unit is split into five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ag_phase_mgr``
     - Top, wiring and the cross-unit assertions
   * - ``ag_pm_set``
     - Window, slots, add and shed dwell, rotation interval, handover start and end
   * - ``ag_pm_cycle_avg``
     - Per-phase accumulators, one shared divide-by-count pipeline
   * - ``ag_pm_balance``
     - Latest averages, the two means, trim integrators and proportional path, trimmed duties
   * - ``ag_pm_handover``
     - Ramp of the leaving phase's target, its gate-off condition and timeout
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
     - Carrier start of phase p
   * - ``wrap_i``
     - in
     - Master carrier wrap, the switching-cycle boundary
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

Whenever the count changes the window is re-spaced: the phase at window
position j, that is phase (b + j) mod 8, takes slot j, and ``n_slots_o`` = n.
A rotation does not re-space. Its incoming phase takes the slot of the leaving
phase, so after some rotations the slots are a rotated copy of the canonical
assignment. Idle phases show slot 0.

While a rotation's handover runs, the incoming and the leaving phase share a
slot and ``n_slots_o`` = n - 1. Outside a rotation's handover every active phase
has its own slot and ``n_slots_o`` = n. A shed keeps the spacing of n phases
until the leaving phase is gated off, and the remaining phases are re-spaced in
the same clock.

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
when:

- it was not opened by a carrier start (the first window after the phase
  joins, or after ``run_i`` rises),
- it holds no valid sample,
- ``event_open_i`` was high in any clock of it, from the opening carrier start
  to the closing one, both included,
- the phase's slot, ``n_slots_o`` or the phase's membership of ``active_o``
  changed in any clock of it, again with both carrier starts included (the
  clock in which the new value is first shown counts).

Carrier starts of idle phases are ignored, and their accumulators are held
clear. The closed windows wait for one shared pipeline (lowest phase first),
so an average is ready 4 clocks after its carrier start when no other phase
waits, and at most 11 clocks after it.

Balance loop
------------

Two means are formed from the latest average A[p] of each phase, with the
constant table K[N] = 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096 for
N = 1..8::

    mean = (sum * K[N] + 2^14) >>> 15

- The balance mean M sums the active phases that have an average and are not
  leaving, and N is their number.
- The load per phase P sums all active phases (a phase without an average yet
  counts as zero), and N = ``n_active_o``. P is only used when every active
  phase has an average.

One multiplier serves both means on alternate clocks. Each is refreshed every
2 clocks and lags the averages by about 5 clocks.

When the average A of phase p arrives, its trim is updated. The integrator
is a signed accumulator with 15 fraction bits, and the trim adds the error of
the same average with a fixed proportional gain of 8 duty LSB per current LSB::

    target = M, or the ramp target T for the leaving phase
    e      = target - A
    acc    = clamp(acc + e * 2^(15 - s), -L * 2^15, L * 2^15)
    trim   = clamp(floor(acc / 2^15) + 8 * e, -L, L)

The leaving phase of a handover uses its own limit and shift in these
formulas, L = 8191 (one eighth of the period) and s = min(s, 1), and keeps
them for every average that arrives while it is leaving. The incoming phase of
a rotation uses the same limit and shift until the handover ends. The reasons
are given under Handover and Rotation.

The update is skipped for the first average of a phase after it joins, which
only seeds A[p], because the mean it would be compared with does not contain
the phase yet. It is also skipped while M has no phase in it. The trims of idle
phases are held at zero.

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

    phase_duty_o[p] = clamp(duty_i + trim[p], 0, 0xFFFF)

The register follows ``duty_i`` one clock later. A trim changes 8 to 15 clocks
after the carrier start of its own phase and never near the next one (the
period is at least 167 clocks), so the DPWM latches a consistent pair at each
carrier start. Idle phases show ``duty_i`` from the previous clock.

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
after any running handover. A counter counts wraps with no event open and
stops at ``PM_ROTATE``. A rotation starts at the first wrap at which the
counter has reached ``PM_ROTATE``, no handover runs, and the window has the
wanted count, and the counter then restarts from zero. Rotations are
therefore at least ``PM_ROTATE`` cycles apart, and further apart when a
handover lasts longer.

A rotation adds the incoming phase (b + n) mod 8 in the slot of the base phase
b and hands over phase b. When the handover ends the base moves to b + 1, so
the set steps up by one phase and every remaining phase keeps its slot.

Sharing the slot means that the two phases latch the same compensator duty,
and they pulse together, which puts a ripple at the switching frequency on
the output and into the duty. At 0.5 MHz with four phases the duty latched at
the shared slot was about 9,500 LSB against about 7,400 at the next one. With
the balance limit the incoming phase cannot take that difference off, and in
the closed-loop testbench it ran away to the OC limit within about 30 cycles
of joining. The incoming phase therefore has the leaving phase's range
(L = 8191, s = min(s, 1)) for as long as the handover runs. At the end of the
handover its trim is clamped back to the balance limit in the same clock as
the leaving phase is gated off.

We keep the shared slot rather than giving the incoming phase a slot of its
own. Spacing five phases in five slots and back to four at gate-off moves the
carrier start of every other phase twice per rotation, and each move shortens
that phase's cycle. Over one rotation of four phases this takes about 0.8 of a
period of off-time away from the set, roughly 20 A of extra inductor current
at 0.5 MHz. In the testbench that variant kept the dip within 10 mV but peaked
at +23 to +28 mV, and its incoming phases fell to -4.7 A after joining.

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

With H = 0 the target is zero at once. The leaving phase is gated off at the
first wrap, with no event open, after an average of that phase with both
\|A\| <= Z and \|T\| <= Z. It then leaves ``active_o`` and ``carry_o`` in the same
clock. A shed re-spaces the remaining phases in that clock, and a rotation
moves the base. A handover under load therefore lasts at least H cycles, and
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

Rotation of four phases every 40 cycles at 0.5 MHz (12 V to 1.5 V, 60 A,
seeds 1 to 8) completed 11 handovers per run with no fault. Phases were gated
off at 0.34 to 1.65 A, and each incoming phase stayed at 0 to 4.4 A over its
first three periods. The output moved by -16.5 to -18.3 mV and +24.7 to
+27.9 mV, which is outside the 1% band of 15 mV.

A handover is cancelled when more phases are wanted than remain after it: a
commit that raises the count, a rise of v in LINEAR_SHED, or a fast add. The
leaving phase then becomes a normal phase, and the window is re-spaced (a
cancelled rotation keeps both phases and ends with n phases in n slots).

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
- Every active phase's slot is below ``n_slots_o``, and slots are unique among
  active phases outside a rotation's handover.
- Every trim is within plus or minus L, or 8191 for the leaving phase and for
  the incoming phase of a rotation, and idle phases have zero trim.
- The incoming phase of a rotation is present exactly while a rotation's
  handover runs, and it shares the slot of the base phase.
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

All seven tests pass in both simulators for seeds 1 to 3, and the whole set
runs in about 5 seconds in the simulator.
