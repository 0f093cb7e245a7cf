DPWM and gate guard
===================

``ag_dpwm`` turns the per-phase duty into gate commands for up to eight
interleaved phases. A master counter sets the switching cycle, each phase runs
its own carrier offset by its interleave slot, and a trailing-edge modulator per
phase compares that carrier with an on-time latched at the phase's carrier
start. An override sequencer can take over the requests of every active phase
for a transient. Every phase ends in a gate guard (``ag_gate_guard``), which is
the only place where the gate invariants are enforced. The guard never trusts
its request, so the invariants hold whatever the modulator, the override or a
corrupted input asks for.

One tick is one clock of ``clk_i``. In this note a *cycle* is one clock period,
and a value "in cycle n" is the value of a register or input during that period.
Registers take their next value at the edge that ends the cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_i``
     - in
     - ``cfg_dpwm_t``: period, dead times, minimum times, dither enable and
       dead-time compensation enable (``dt_comp_en``). The period is used at a
       wrap, every other field is used as it stands.
   * - ``run_i``
     - in
     - Low turns every phase off through its guard.
   * - ``active_i``
     - in
     - Phases that switch. Other phases are off.
   * - ``slot_i[p]``, ``n_slots_i``
     - in
     - Interleave slot of phase p and the slot spacing divisor.
   * - ``duty_i[p]``
     - in
     - Duty of phase p, Q0.16.
   * - ``override_i``
     - in
     - ``override_t`` command, see Override.
   * - ``kill_i``
     - in
     - Level. Every gate off, see Gate guard.
   * - ``oc_cut_i[p]``
     - in
     - Level. Ends the high side of phase p and holds it off.
   * - ``low_disable_i``
     - in
     - Level. Every low side held off.
   * - ``iph_avg_i[p]``
     - in
     - Latest cycle average of phase p's current, 93.75 mA per LSB, from the
       phase manager. 0 for a phase that is not active, and 1023 for a phase
       that has joined and has no average yet. Not used while the
       compensation takes the phase's latest sample (Dead-time compensation).
   * - ``iph_i[p]``
     - in
     - Checked current samples of phase p from the sense front end, each with
       its strobe time. Used by the dead-time compensation, see there.
   * - ``now_i``
     - in
     - The sense front end's time base, one count a clock, against which the
       strobe times are read.
   * - ``isum_i``
     - in
     - Summed current of the sense front end, one beat with every voltage
       beat. Used by the hold loop only.
   * - ``duty_ff_i``
     - in
     - Vo / Vin, Q0.16, from the plant terms.
   * - ``slope_up_i``
     - in
     - Per-phase up slope (Vin - Vo) / L, current LSB per tick, Q6.12, from the
       plant terms.
   * - ``slope_down_i``
     - in
     - Per-phase down slope Vo / L, current LSB per tick, Q6.12, from the plant
       terms.
   * - ``vout_i``
     - in
     - Checked output voltage samples of the sense front end. Used by the
       hold's voltage term only.
   * - ``vref_i``
     - in
     - The reference, in the units of ``vout_i``.
   * - ``inv_vin_i``
     - in
     - 2^32 / Vin with Vin in mV, from the plant terms.
   * - ``pwmh_o``, ``pwml_o``
     - out
     - Gate commands, straight from the guard registers.
   * - ``gate_o[p]``
     - out
     - The same two pins of phase p as a ``gate_t``.
   * - ``wrap_o``
     - out
     - High in the cycle in which the master count is 0.
   * - ``cstart_o[p]``
     - out
     - High in the cycle in which phase p's carrier is 0.
   * - ``blank_o[p]``
     - out
     - High side of phase p on, and on for fewer than ``min_on`` ticks.
   * - ``switching_o``
     - out
     - ``run_i & !kill_i & |active_i``, combinational.
   * - ``override_busy_o``
     - out
     - High in every cycle in which the override owns the requests.
   * - ``override_state_o``
     - out
     - ``override_state_t``: the override's progress, see Override.

Master carrier
--------------

The master count runs from 0 to ``P - 1`` and restarts at 0, where ``P`` is the
period in force. ``wrap_o`` is high in the cycle in which the count is 0.

The period, the slots and ``n_slots_i`` are captured together in the cycle in
which the master count is ``P - 4``, and they come into force at the following
wrap, four cycles later. Inputs that change in any other cycle wait for the next
capture, so a commit never splits a switching cycle. The captured values are
clamped as follows:

- the period to the range 167 to 667,
- ``n_slots`` of 0 to 1, and above 8 to 8,
- a slot that is not below ``n_slots`` to slot 0.

Phase p's offset is ``O[p] = floor(s[p] * P / N)`` with the captured slot ``s``,
period ``P`` and slot count ``N``. There is no divider. The offset is
``(s * P * R[N]) >> 16`` with the constant table below, which is exact for
every ``s * P`` below 8192.

.. list-table::
   :header-rows: 1

   * - N
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - R[N] = ceil(2^16 / N)
     - 65536
     - 32768
     - 21846
     - 16384
     - 13108
     - 10923
     - 9363
     - 8192

``cstart_o[p]`` is high in the cycle in which the master count equals ``O[p]``,
provided phase p is a member, so every member has exactly one carrier start in
each master cycle. Phase p's carrier is 0 in that cycle and counts up by one
each cycle until the next carrier start. With a steady configuration it runs
from 0 to ``P - 1``. A phase without carrier starts holds its carrier at 2047.

Phase p is a member in cycle c when it was in ``active_i`` in the capture cycle
of the values in force in cycle c and in every cycle from that capture cycle to
cycle c - 1. Idle phases therefore have no carrier starts, and a phase that
leaves ``active_i`` has none until a capture has seen it back.

We need this for a phase that joins after the capture, for example in a fast
add late in the master cycle. The offsets in force at the next wrap were
captured with its idle slot 0, so without the rule it would start in step with
slot 0 for a whole cycle. Instead it starts at its own offset after the next
capture, one master cycle later, while the phases already running keep the old
spacing until then.

After reset the master count is 163 with a period of 167, every offset is 0 and
no phase is a member. The first cycle after reset release is therefore a capture
cycle, and the first wrap is the fifth cycle. No phase has a carrier start
before that wrap.

Modulator
---------

On-time
~~~~~~~

Each phase multiplies its duty by the period every cycle and registers the
result, ``T = floor(duty * P' / 2^12)``, an on-time in ticks with 4 fraction
bits. ``P'`` is the period that will be in force two cycles later, so the
product is right for a carrier start that falls on a wrap. The carrier
registers the period three cycles ahead, and each phase keeps its own
registered copy of it. One register feeding all eight multipliers missed the
clock at the slow corner on its fanout alone.

At its carrier start the phase latches the integer on-time ``K`` for the whole
cycle. With ``T`` taken from the cycle before the carrier start:

- with dither off, ``K = T >> 4`` and the dither accumulator is cleared,
- with dither on, ``a + (T & 15)`` is formed with the 4-bit accumulator ``a``.
  Its carry adds one tick to ``K`` and its low 4 bits become the new ``a``.

With a steady duty the carries over any 16 consecutive cycles number exactly
``T & 15``, so the mean of ``K`` over those cycles is ``T / 16``. While the
phase is enabled (see Requests) the accumulator only moves at carrier starts,
and ``dither_en`` is sampled there. A phase that is not enabled holds it at 0,
so every run of the converter and every join of a phase dithers from the same
state as the first run after reset.

Dead-time compensation
~~~~~~~~~~~~~~~~~~~~~~

In each dead time the switch node follows the sign of the phase current. A
positive current holds it low through the low side's body diode, so at positive
currents the high side's pulse is ``dead_lh`` shorter than its on-time. A
negative current holds the node high through the high side's diode, and the
current rises toward zero at about the up slope ``(Vin - Vo) / L``. Once it
reaches zero it stays there for the rest of the dead time. A valley current
below zero therefore hands the high side only the ticks before it reaches zero,
up to the whole ``dead_lh`` for a valley deeper than the up slope times
``dead_lh``, and a negative peak does the same in the high-to-low dead time.
We take those ticks from each phase's on-time, so the node sees about
``K - dead_lh`` ticks at every current and the compensator's duty moves with
the load by the conduction drop alone.

The compensation must follow the current continuously. A step of a whole dead
time at a threshold of the phase's own current moves a phase that crosses it by
``dead_lh / P`` of duty away from the others, faster than the balance loop
pulls it back, and the phases split.

Each edge is predicted from the phase's current. Outside an override the
phase manager's cycle average ``A`` is the current halfway between valley and
peak. During an override a phase has no cycle average, and a single sample
near the valley taken as the mean would compensate a valley that is well above
zero, so in a hold the valley is predicted from the phase's latest sample
instead. With half the ripple ``h`` and the reciprocal ``r`` of the up slope,
in ticks per current LSB, the valley below zero ``V`` and the compensation
``C`` are, in ticks::

  V = (h - A) r                               from the cycle average
  V = q d - u - S r                           from the latest sample
  C = lim(V + 1/2, dead_lh) + lim(V - 2 h r + 1/2, dead_hl)

  on  = floor(duty_ff * P / 2^16)
  h   = min(floor(slope_down * (P - on) / 2^13), 1023)
  r   = min(floor(E[m] * 2^(14 - e)), 2^17 - 1)
  q   = min(floor(slope_down * r / 2^7), 2^18 - 1)

  lim(x, d) = 0 when x < 0, otherwise min(floor(x), max(d, 1))

with ``r`` in units of 2^-11 and ``q`` in units of 2^-16, and each product
cut to 2^-11 of a tick. ``P`` is the period in force. For ``r`` the up slope is written as ``(1 + m / 32) * 2^e`` with
``e`` the position of its leading one and ``m`` the five bits below it (zeros
fill in below bit 0), and ``E[m] = round(2^10 / (2 + (2m + 1) / 32))`` is
``1 / (1 + m / 32)`` at the middle of its 1/32 step in units of 2^-9. An up
slope of 0 gives ``r = 2^17 - 1``. ``q`` is the down slope in ticks of the up
slope. The error of ``r`` is at most 1.6% for up slopes below 8 LSB per tick
(0.75 A per tick) and at most 3.3% above.

The latest sample ``S`` is moved from its strobe to the edge. It rises for
``u`` ticks, the clocks from its strobe to the last cycle with the high side
on, and falls for ``d`` ticks, the clocks from there (or from the strobe, if
that came later) to the edge. The edge is the phase's next carrier start, or
the start of a hold that follows the running low interval and comes first
(Override). Each phase keeps:

- ``S`` and its age ``a``, the clocks since its strobe. A beat of ``iph_i[p]``
  with ``ok`` high sets ``S`` to its current and ``a`` to ``now_i - ts``
  (modulo 2^16, limited to 1023), and ``a`` then counts up to 1023,
- ``f``, the clocks since the high side was last on, up to 1023.

With the carrier ``c`` and the override's ``remain`` of the same cycle, the
phase is ``E = P - c`` ticks from its carrier start (0 for a carrier at or
past ``P``). When a hold follows the running low interval and ``remain`` is
below ``E``, the edge is the hold's start, ``e = remain`` ticks away, and
``c_0 = c + remain`` is the phase's carrier there. Otherwise the edge is the
carrier start, ``e = E`` and ``c_0 = 0``. Then ``u = a - min(a, f)`` and
``d = min(min(a, f) + e, 1023)``.

The sample is used while the override runs its hold, or a low interval that a
hold follows, the phase is enabled and has a sample, and ``a`` is below 1023.
Otherwise the cycle average is used.

For a hold that starts part-way through a phase's pulse, the pulse starts a
new low-to-high edge at ``c_0`` that the steady carrier does not have. Its
node must still fall where the steady pulse's node falls, so that pulse takes::

  C_0 = C(V + c_0) + lim(V + 1/2, dead_lh)
        - min(c_0 + lim(V + c_0 + 1/2, dead_lh), max(dead_lh, 1))

where ``C(x)`` is ``C`` formed from the valley ``x``. ``V + c_0`` is the
valley of the steady carrier, one that was on the high side for ``c_0``
ticks. ``C_0`` can be negative, and it then lengthens the pulse. With
``c_0 = 0``, ``C_0 = C``.

The terms come out of registered stages:

- ``h`` in cycle n + 3 is formed from ``P`` of cycle n, ``duty_ff`` of cycle
  n - 1 and ``slope_down`` of cycle n + 1,
- ``r`` in cycle n is formed from ``slope_up`` of cycle n - 3,
- ``q`` in cycle n + 2 is formed from ``slope_down`` of cycle n - 1 and ``r``
  of cycle n,
- ``C`` in cycle n + 4 is formed from the source, ``A`` or ``S``, with ``u``
  and ``d``, all from ``a``, ``f``, ``c``, ``P``, ``remain``, ``A`` and the
  override's state of cycle n, from ``r`` and ``q`` of cycle n + 1 (the
  products ``S r``, ``A r`` and ``q d``), ``h`` and ``r`` of cycle n (the
  product ``h r``), and from the dead times and ``dt_comp_en`` of cycle n + 3,
- ``C_0`` in cycle n + 5 is formed from the same terms and ``c_0`` of cycle n,
  with the dead times and ``dt_comp_en`` of cycle n + 3 for ``lim(V + 1/2,
  dead_lh)`` and of cycle n + 4 for the rest.

With ``dt_comp_en`` low, ``C`` and ``C_0`` are 0. The dead times count at least
one tick, as the guard holds them.

At its carrier start a phase takes ``C`` of that cycle from the pulse it
starts, as given under Pulse skipping. Every phase uses its own current, so
phases that leave an override with different offsets are compensated each by
its own sign.

Pulse skipping
~~~~~~~~~~~~~~

At light load the on-time can fall below ``min_on``. The guard would stretch
such a pulse to ``min_on``, and while the valley current is negative the
high-side body diode adds ``dead_lh`` to it, so the mean duty could not go
below about ``(min_on + dead_lh) / P``. A 0.5 V output from 12 V at 1 MHz
needs less than that. The modulator therefore skips short pulses and carries
their on-time forward. ``min_on`` (the minimum on-time of ``DPWM_MINTIME``) is
to stay below the natural on-time D P at every operating point. Above it
pulses are skipped in steady state, and neither the 1% regulation nor the
current sharing is specified.

The guard raises the high side ``L = max(dead_lh, 1)`` ticks after the carrier
start and keeps it for ``min_on`` at least, so every on-time below
``F = min_on + L`` gives the same pulse. ``F`` is the floor of the latched
on-time, and skipping is judged against it.

Skipping acts on the on-time before the compensation, because a skipped cycle
has no dead time. Each phase keeps a signed carry ``S`` in ticks, positive for
on-time skipped and negative for on-time owed. At its carrier start, with
``K`` from On-time above and ``C`` from Dead-time compensation:

- if ``K >= F + C``, the phase latches ``K - C`` and ``S`` becomes 0,
- otherwise, with ``Q = K + S``, it latches 0 and ``S`` becomes ``Q`` when
  ``Q < F``,
- it latches ``F`` and ``S`` becomes ``Q - F - C`` when ``F <= Q < F + C``,
- and it latches ``Q - C`` and ``S`` becomes 0 when ``Q >= F + C``.

``S`` is also cleared in every cycle without a carrier start in which the
phase is not enabled, and by reset.

A skipped cycle asks for the low side throughout. Its whole on-time is carried,
and the compensation is taken once, from the pulse that starts. Skipping on
the compensated on-time would instead take the dead times of every skipped
cycle from a phase whose current is negative and hold it below zero. A pulse
that the compensation would take below ``F`` is started at ``F``, and the
ticks it gains are owed by the next starts, which may skip for them. Without
that debt every on-time from ``F`` to ``F + C`` gave the same pulse, and at no
load and 0.5 V out the output wandered by more than 1% for hundreds of
microseconds. ``min_on`` and ``dead_lh`` are sampled at the carrier start
like ``dither_en``.

Requests
~~~~~~~~

A phase is enabled when ``run_i`` is high and it is in ``active_i``. A disabled
phase asks for neither switch.

A phase's pulse is armed at its carrier start and disarmed in any cycle in
which the phase is not enabled. The modulator asks for the high side while the
pulse is armed and the carrier is below ``K``. Otherwise it asks for the low
side, provided the phase has started. Phase p has started in cycle c when
``cstart_o[p]`` was high in some cycle s <= c and the phase was enabled in every
cycle from s to c - 1. An enabled phase that has not started asks for neither
switch.

A phase enabled between its carrier starts, at run start or when it joins
``active_i``, therefore keeps both gates off until its first carrier start and
then begins with a high-side pulse. Its inductor is idle while it waits. A low
side held through the wait, which lasts up to two master cycles after a late
add, would ramp the current negative at ``Vout / L`` and pull the output down.
A pre-biased output is protected by ``low_disable_i``, not by this rule.

Latency
~~~~~~~

The duty that a cycle uses is ``duty_i`` as it was two cycles before that
phase's ``cstart_o`` pulse, plus any skipped on-time. In what follows ``K`` is
the latched on-time. If ``cstart_o[p]`` is high in cycle c and the low
side was on, the high side rises in cycle ``c + 1 + dead_lh`` and falls in cycle
``c + K + 1``, so its width is ``K - dead_lh`` ticks, unless the minimum times
below stretch it. The low side falls in cycle ``c + 1``. A ``dead_lh`` of 0
acts as 1 here. The first pulse after a phase starts has no low side to end, so
when both gates have been off for at least ``dead_lh`` and ``min_off`` cycles
its high side rises in cycle ``c + 1`` and is ``K`` ticks wide.

Gate guard
----------

State
~~~~~

Each guard holds its two gate registers, which drive the pins directly, and
three saturating timers:

.. list-table::
   :header-rows: 1

   * - Timer
     - Width
     - Value in cycle n
   * - ``high_on``
     - 8
     - Cycles up to and including n with the high side on, 0 when it is off.
   * - ``high_off``
     - 8
     - Cycles up to and including n with the high side off, 0 when it is on.
   * - ``low_off``
     - 6
     - Cycles up to and including n with the low side off, 0 when it is on.

Reset clears both gates and all three timers, so the first pulse after reset
waits its dead time and minimum off-time like any other.

Rules
~~~~~

The guard reads its request, ``kill_i``, ``oc_cut_i[p]``, ``low_disable_i`` and
the configuration in cycle n and sets the gates for cycle n + 1.

- A request for both switches counts as a request for neither.
- The high side is wanted when it is requested and neither ``kill_i`` nor
  ``oc_cut_i[p]`` is high.
- The low side is wanted when it is requested, or when the high side is
  requested while ``oc_cut_i[p]`` is high, and neither ``kill_i`` nor
  ``low_disable_i`` is high. An OC cut therefore turns the phase over to its low
  side for the rest of the cut.
- A high side that is on stays on while it is wanted or while ``high_on`` is
  below ``min_on``.
- A high side that is off rises when it is wanted, the low side is off,
  ``low_off >= dead_lh`` and ``high_off >= min_off``.
- A low side that is on stays on while it is wanted and the high side is off.
  It falls at once otherwise.
- A low side that is off rises when it is wanted, the high side is off and stays
  off, and ``high_off >= dead_hl``.

These rules give the following at the pins, for every phase, with the
configuration of the cycle in which each decision is made:

- the two gates are never on in the same cycle,
- at least ``max(dead_hl, 1)`` cycles with both off between a high-side fall and
  a low-side rise, and ``max(dead_lh, 1)`` between a low-side fall and a
  high-side rise,
- every high-side pulse lasts at least ``max(min_on, 1)`` cycles,
- every high-side gap lasts at least ``max(min_off, 1)`` cycles,
- ``blank_o[p]`` is high while the high side is on and ``high_on < min_on``.

Kill, cut and low disable
~~~~~~~~~~~~~~~~~~~~~~~~~

``kill_i`` is a level. Seen in cycle k, it clears the low side in cycle k + 1.
A high side that is on in cycle k, with ``high_on`` at that point, falls in
cycle ``k + 1 + max(0, min_on - high_on)``, and no high side rises while the
kill lasts. The bounds, counted from the first cycle in which ``kill_i`` is
high to the first cycle with the gate off, are:

.. list-table::
   :header-rows: 1

   * - Gate
     - Bound in clocks
   * - Low side
     - 1
   * - High side
     - ``max(min_on, 1)``, 255 at most

A kill that ends before the minimum on-time is met leaves the high side under
its request.

``oc_cut_i[p]`` acts on the high side of phase p in the same way and within the
same bound, and no new high-side pulse starts while it is high. The low side
follows its own rule, so it comes on ``dead_hl`` after the high side falls.
The modulator is not told about the cut, so a cut that is released before the
end of the pulse gives the rest of the pulse back.

``low_disable_i`` clears every low side in the next cycle and keeps it off. The
high sides are not affected, and the inductor current freewheels through the
low-side diode.

Reset
~~~~~

``rst_ni`` low clears both gates of every phase at once, without a clock. Every
other register of the unit is reset as well.

Override
--------

A command with ``load`` high replaces the requests of every phase with a
sequence of three intervals:

- with ``high_first``: high side for ``t_on``, hold for ``t_hold``, low side for
  ``t_off``,
- otherwise: low side for ``t_off``, hold for ``t_hold``, high side for
  ``t_on``.

The intervals are counted in request cycles and an interval of 0 is skipped. A
load seen in cycle L starts the first interval in cycle L + 1, and
``override_busy_o`` is high for exactly ``t_on + t_hold + t_off`` cycles. The
guard rules still apply, so the pins follow one cycle later, in cycle L + 2 at
the earliest, and each interval loses its dead time at the start. A high side
already on at the load still keeps its minimum on-time.

During the hold, phase p asks for the high side while its own carrier is below
``K_h[p] - C_h[p]``, and for the low side otherwise. ``C_h[p]`` is the
compensation ``C`` that the phase takes at each carrier start and keeps for the
cycle, because later samples lie on the pulse itself. In the first cycle of a
hold that follows a low interval every phase takes ``C_0`` of that cycle
instead (Dead-time compensation) and keeps it until its next carrier start, so
a phase whose carrier is still inside its on-time delivers the rest of its
pulse as the steady carrier would. The hold's on-time
``T_h = floor(hold_duty * P / 2^12)`` has 4 fraction bits and uses the period
in force when the load was seen. Each phase adds the hold trim ``u[p]`` and the
voltage term ``f`` (both below) to it and limits the sum to the on-time range,
``T_p = T_h + u[p] + f``.
``K_h[p]`` is ``T_p >> 4`` plus a carry that each phase forms at every carrier
start by the rule of the modulator's dither, from a 4-bit hold accumulator of
its own. The accumulator moves in and outside a hold and is cleared with dither
off. The hold duty therefore goes through the same dither and compensation as
the modulator's.

The override reports its progress in ``override_state_o`` in every cycle, from
its own registers:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``busy``
     - As ``override_busy_o``.
   * - ``high``, ``hold``
     - The running interval is the high side, or the hold.
   * - ``seg``
     - Kind of the running interval: ``CbsSegHigh``, ``CbsSegLow``,
       ``CbsSegHold``, or ``CbsSegFree`` when no sequence runs.
   * - ``first``, ``last``
     - The running interval is the first, or the last, of the three of the
       loaded order (a hold is neither).
   * - ``remain``
     - Cycles of the running interval from this one on, 1 in its last cycle
       and 0 when no sequence runs.
   * - ``release_edge``
     - The sequence ends at the coming edge.

A load while a sequence runs replaces whatever is left of it. ``abort`` ends the
sequence at once and wins over a load in the same cycle. A load whose three
intervals are all 0 acts as an abort. Neither ``kill_i`` nor ``run_i`` stops the
sequencer, though they still act on the gates. Disabled phases stay off. An
enabled phase that has not started follows the sequence like the others,
because the solver counts every active phase.

Hold loop
~~~~~~~~~

The hold duty is a preset, and an error of a tick a period moves every phase's
current by a tick's worth of the high-side slope each period, so a hold of
thousands of ticks would leave its level. A loop on the summed current
(``isum_i``) therefore trims the hold's on-time of every phase by the same
amount:

- the first beat of ``isum_i`` with ``ok`` high in the hold gives the target
  ``I_t``,
- windows of ``P`` cycles follow that beat back to back, and each window's
  mean ``I_w`` of the valid beats in it is formed (the count's reciprocal to
  six bits),
- at the end of each window, with ``e = I_w - I_t`` and
  ``g = N (slope_up + slope_down)``, the number of enabled phases ``N`` and
  the integral term ``s``, the loop sets ``s = s - e / (8 g)`` and
  ``u = s - e / (2 g)``, both in ticks with 4 fraction bits and limited to
  +/-255 (just under 16 ticks).

``g`` is the change of the summed current in one period for a tick of on-time
on every phase, and its reciprocal is taken from the leading one and the five
bits below it. The trim is ready seven cycles after the window ends, and each
phase takes it at its next carrier start and keeps it for that cycle. A window
of one period holds every phase's ripple once, so the ripple cancels in the
mean and a difference between the phases does not reach the trim. With a delay
of about a period the loop stays damped for errors of ``g`` from 0.7 to 1.5.

An error of the preset moves the summed current by several amperes in the
periods before the integral has found it. In a hold that follows a
low interval, with ``N`` of three or more enabled phases and as many
interleave slots (``n_slots_i``), the loop therefore also measures the slope
at the start. The summed ripple repeats every slot there, so:

- two windows of ``W = floor(P / N)`` cycles follow the target beat, and the
  means ``I_1`` and ``I_2`` of their valid beats strobed in the hold (``ts``
  at or after ``now_i`` of the hold's first cycle, modulo 2^16) are formed as
  above,
- at the end of the second, the loop sets ``s = s - (3/4) N (I_2 - I_1) / g``,
  with ``u`` set from the new ``s`` and the proportional term in force.

``N (I_2 - I_1)`` is the change of the summed current over a period, so the
step is three quarters of the on-time error in ticks. A window without a beat
gives no mean, and then no slope is taken. A period's window never ends in
the same cycle as a slot window, because two slots end before the first
period does. ``floor(P / N)`` is ``(P * R[N]) >> 16`` with the constants of
the master carrier. The slope is not taken after a high interval, because the
first period of a hold after a step up lies at the window's upper bound, and
there the step raised the phases' first peaks.

Outside a hold the target, the windows, ``s`` and ``u`` are cleared, and a
phase drops its trim in the first cycle without the hold, so a hold always
starts without the loop's trim.

Hold voltage term
~~~~~~~~~~~~~~~~~

The preset duty keeps a phase's level with the output at the reference. A hold
starts with the output away from it, up to about 100 mV above after a release
and in the droop after a step up, and the on-time that keeps the level then
differs by ``(v - vref) P / Vin``, 2.6 ticks at 12 V in, 1 MHz and 90 mV. The
DPWM therefore forms that term from the latest valid sample of ``vout_i``::

  f = ((v - vref) * floor(inv_vin * P / 2^14)) >> 15

in ticks with 4 fraction bits, with ``v - vref`` limited to +/-2047 LSB and
``f`` to +/-1023. The product ``inv_vin * P`` is registered in the background
and follows a change of either three cycles later, and ``f`` follows a sample
three cycles after its beat. The value of
``f`` in the cycle before the hold's first one is kept for the whole hold and
added to the loop's trim, limited to +/-1023. Every phase takes the sum in
the hold's first cycle as well as at its carrier starts, so a pulse that the
hold starts part-way through has it too.

``f`` is not followed through the hold. A hold whose level lies under the load
lets the output fall, and the on-time that the fall adds to the preset raises
the level toward the load until the sequencer's re-solves act. The loop's
trim takes the rest of the error, which is that of the preset itself.

Return to the carrier
~~~~~~~~~~~~~~~~~~~~~

The carriers, the on-time latches and the dither run on through an override. In
the first cycle after the sequence (``override_busy_o`` low again) each phase
goes back to its own carrier where it stands. Its armed pulse is kept when the
rest of it, ``K - carrier``, is at least ``min_on``, and it is disarmed
otherwise. A carrier start in that cycle arms a new pulse as usual. A phase
whose pulse was disarmed rises again only at its next carrier start. A phase
that has not started goes back to both gates off, and its inductor current
decays through the diodes.

Configuration changes
---------------------

A commit that changes the period, ``n_slots`` or the slots takes effect at the
first wrap that follows a capture, as above. At that wrap every phase keeps its
carrier and latched on-time until its own carrier start in the new master cycle.
The cycle of each phase around the change is therefore
``P_old - O_old + O_new`` ticks long, which can be shorter or longer than either
period. A pulse in progress ends at its latched ``K`` as usual, and the guard
keeps its minimum times across the change.

Dead times, minimum times and the dither enable are used as they stand in each
cycle. A change never breaks an invariant, because the guard applies the new
value to its next decision.

Assertions
----------

Each guard checks its own pins with concurrent assertions. The checks count
cycles from the pins alone, not from the guard timers.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``GateOverlap``
     - Both gates never on together.
   * - ``HighRiseAfterLowOff``, ``LowRiseAfterHighOff``
     - A switch never rises in the cycle after the other was on.
   * - ``DeadLowToHigh``, ``DeadHighToLow``
     - The dead time before each rise.
   * - ``MinOn``, ``MinOff``
     - The minimum high-side pulse and gap.
   * - ``KillLowAtOnce``, ``KillHighBound``, ``CutHighBound``
     - The kill and cut bounds above.
   * - ``NoRiseInKill``, ``LowDisableHolds``, ``LowDisableDrops``
     - No rise against a kill, a cut or a low disable.
   * - ``BlankMatchesPins``
     - ``blank_o`` against the pin history.

The unit adds two checks of its own. ``LowBeforeStart`` fails when a low side
is on although in the cycle before its phase had not started and no override
owned the requests. ``HighBeforeStart`` fails when the modulator of a phase that
has not started asks for the high side.

Verification
------------

The unit testbench (``dv/unit/dpwm``) runs a cycle model of the whole unit,
written from this note, and compares every output in every cycle. A second set
of pin monitors checks the invariants without the model, and each test measures
its own feature from the pins. A standalone guard is driven with random
requests, kills, cuts, low disables and timing fields that change while it runs,
and is compared with a model of the guard rules alone.

Outside ``dpwm_random``, ``dpwm_dead_comp`` and ``dpwm_dead_comp_sample`` every
phase current is 200 LSB (18.75 A) against a half ripple of about 40 LSB and no
sample beat comes, so no edge is compensated and the pulse widths that the
tests measure are those of the uncompensated on-time.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``dpwm_period``
     - Periods from 167 to 667, two out of range, and slot counts 1 to 8.
       Wrap spacing, carrier start offsets and the position and width of
       every pulse.
   * - ``dpwm_dither``
     - Every on-time fraction with dither on, and with dither off. The sum of
       16 pulses against the on-time, and the mean against ``duty * P``.
   * - ``dpwm_dither_restart``
     - Runs of uneven length, each ended by ``run_i`` low, with a different
       odd on-time fraction on every phase. After each restart the widths of
       pulses 2 to 16 against the carries of an accumulator that starts at 0.
   * - ``dpwm_dead``
     - Dead times in both directions over their range, measured at every edge.
   * - ``dpwm_dead_comp``
     - Every phase current stepped by one LSB through the valley's and the
       peak's zero, at two up slopes and three pairs of dead times. The
       compensation read from each pulse width is within one tick of
       ``(h - A) / slope_up`` and ``-(h + A) / slope_up``, each limited to its
       dead time, and steps by no more than one tick plus ``1 / slope_up`` per
       LSB. Then on-times above and below the floor of a ``min_on`` of 30 with
       both edges compensated: the widths and counts of the pulses follow
       Pulse skipping.
   * - ``dpwm_dead_comp_sample``
     - A hold after a low interval, with one sample a period on every phase,
       strobed 60 or 200 ticks before its carrier start and seen 12 clocks
       later, and the cycle average equal to the sample as during an override.
       The compensation read from every hold pulse after the first period is
       within one tick of the valley that the sample reaches along the down
       slope, from ``(q d - S) / slope_up`` with both edges limited to their
       dead times.
   * - ``dpwm_random``
     - Random duty jumps, active masks, ``run_i``, low disable, kills, OC cuts,
       override loads and aborts, timing fields and commits. Minimum on-times
       up to 255 against short on-times exercise pulse skipping. Phase currents
       on both sides of the ripple, sample beats of any age (some marked not
       ok), plant terms and ``dt_comp_en`` change at random, so the
       compensation of either edge from either source, the hold's latched and
       part-way compensation and the compensated hold are compared with the
       model.
   * - ``dpwm_guard_fuzz``
     - Random requests into one guard, with both switches requested at times,
       and timing fields that change every few cycles.
   * - ``dpwm_override``
     - An override load at every carrier position of a 167-tick period, both
       orders, with and without a hold, with aborts and reloads. Busy length
       and the return rule, for phases whose on-time is not below ``min_on``.
   * - ``dpwm_kill``
     - A kill at every point of a pulse and past it, with random minimum
       on-times and kill lengths. The bound for each gate.
   * - ``dpwm_reset``
     - Reset asserted between clock edges while a high side is on, held for less
       or more than a clock. Both gates off before the next edge.
   * - ``dpwm_commit``
     - Period, slot count and slot changes at random points of the master
       cycle, many next to the capture cycle. Master cycle lengths and carrier
       starts against the captured values.
   * - ``dpwm_late_add``
     - Phases 4 to 7 join with new slots three cycles and one cycle before a
       wrap. No start or pulse of theirs in the next master cycle, old spacing
       kept there, new spacing from the one after.
   * - ``dpwm_join``
     - Phases enabled at random points of the master cycle by ``run_i``, by an
       add of phases 4 to 7 with new slots, and by an add of phase 4 in the
       slot of phase 0. Both gates off from the enable to the first carrier
       start, then a high side from the next cycle for ``K`` ticks and the low
       side ``dead_hl`` after it.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Every test, seed 1, in the simulator
     - 15 of 15 pass
   * - ``dpwm_random``, seeds 2 to 6, in the simulator
     - 5 of 5 pass

The unit proofs (``make formal``, jobs ``dpwm`` and ``gate_guard``) pass with
the graded compensation, the compensation from the advanced sample, the hold's
part-way compensation and the skipping on the uncompensated on-time. Their
stages are registered on both sides. Each phase has two products in one stage,
11 by 17 bits (the current and ``r``) and 10 by 18 bits (``d`` and ``q``), and
a four-input add of 30 bits in the next.

On the final RTL the unit's worst synthesis path is in the dead-time
compensation (``span_q`` to ``drop_q``), +189.0 ps at the ideal clock
(``make synth``). The hold request into a gate guard's timers is no longer
near the limit, because the modulator forms the request for both hold trims
and the carrier start picks one at the end. These figures move by up to about
300 ps from run to run as other units change. The layout of the whole design
meets 3.0 ns at both corners (``make pnr``).

All 15 tests over seeds 1 to 60 gave 896 of 900 (``make test TEST='dpwm_.*'
SEED=n``). ``dpwm_dither_restart`` fails at seeds 12, 20, 36 and 46, where a
pulse after a restart is one tick shorter than from a zero accumulator, and
the released RTL fails the same four seeds. The runs in Verilator have not
been repeated since the compensation was added.

The pin rules are also proved on the whole unit, the low side before the first
carrier start among them as ``NoLowBeforeStart`` (Formal proofs, section Whole
DPWM). The unit's line and branch coverage is measured with the whole design
in CI, and the gate-level tests of ``make gls`` run on the netlist of the whole
design.
