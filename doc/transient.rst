Transient path
==============

The transient path takes over the gates on a large load step and hands them
back to the linear loop once the output charge is restored. It has four units.
The detector ``ag_tdet`` watches every checked voltage sample and estimates the
step. The solver and event sequencer ``ag_cbs`` compute the charge-balance
intervals, drive the DPWM's override and own each event from detection to its
log entry. The estimator ``ag_pest`` corrects the effective L and C after clean
events in TOB_ADAPTIVE. The event and capture unit ``ag_evcap`` keeps the event
log and the sample capture (see doc/interface.rst, Event log and Capture).

The detector runs in every mode. Its trip adds every enabled phase at its next
carrier start in every mode. Only TOB and TOB_ADAPTIVE open events, solve and
override, so in LINEAR and LINEAR_SHED a trip does nothing else.

Units and formats
-----------------

We keep every quantity in the units of the sample streams, so that the arithmetic
needs no conversion of its own.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Unit
   * - Voltage, deviation
     - output voltage LSB, 0.5 mV
   * - Current (phase, sum, load, deficit)
     - current LSB, 93.75 mA
   * - Time
     - tick, one clock of 3.0 ns
   * - Charge
     - current LSB times tick (281.25 pC)
   * - Slope of a voltage
     - voltage LSB per tick, signed Q5.10
   * - m1, m2 (slopes of the summed current)
     - current LSB per tick

The background terms come from ``ag_plant_terms`` (Plant terms, below). Here
``N`` is the active phase count, ``Vo`` the reference and ``Vin`` the latest
valid input voltage, as the phase manager, the reference sequencer and the sense
front end give them.

Detector
--------

The detector takes every voltage beat of the sense front end together with the
summed-current beat of the same clock, and issues one beat of ``tdet_t`` exactly
three clocks later. ``vref_i``, ``run_i``, ``event_open_i`` and ``i_work_i`` are
read in the clock of the input beat. A suspect voltage beat is passed on with
``ok`` low and changes no state, except that it breaks a pair (below). The
detector relies on valid samples coming at least eight clocks apart, as the
sense front end issues them, and asserts it.

The detector registers the plant terms before its products use them, so a
refresh of the terms takes effect one clock after ``ag_plant_terms`` publishes
it. The capacitor fit registers the window size in the same way for its closing
products.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/tdet/ag_tdet.sv``
     - Deviation, trip, arming, second step, output beat
   * - ``rtl/tdet/ag_tdet_window.sv``
     - Slope window and the division-free slope test
   * - ``rtl/tdet/ag_tdet_observer.sv``
     - Capacitor voltage, load current and its history
   * - ``rtl/tdet/ag_tdet_capfit.sv``
     - Capacitor fit of the step and the plausibility check
   * - ``rtl/tdet/ag_tdet_divide.sv``
     - Pipelined rounded quotient, used for both slopes

Every field of a beat belongs to its own sample, with two exceptions. A
least-squares slope needs a division by a sum over the timestamps, which is only
known once the newest sample is in, and the quotient takes 13 clocks after the
sums. The trip does not need the quotient (see Trip), so we issue the slope value
and the capacitor estimate on later beats instead of delaying the trip.

.. list-table::
   :header-rows: 1

   * - Field
     - Beat that carries it
   * - ``slope``
     - the second valid sample after the sample that closed its window
   * - ``chk``, ``di_cap``, ``plaus_fault``
     - the third valid sample after the last sample of the fit
   * - every other field
     - the sample itself

Deviation and slope
~~~~~~~~~~~~~~~~~~~

For every valid sample the deviation is ``dev = vref - code``. A positive
deviation is a droop.

The window holds the last W valid samples (``TDET_RELEASE.WINDOW``, 4 to 8;
values below 4 act as 4 and above 8 as 8). Suspect samples never enter it. The
abscissae ``t_i`` are the strobe times, taken as differences modulo 2^16 from one
sample of the window. A window with ``win_ok`` spans at most 16 W clocks, so no
difference wraps, and a window that straddles the wrap of the 16-bit timestamp
gives the same slope as one that does not. A gap from a missing or suspect
sample spreads the abscissae and the slope stays right::

  N = W sum(t_i v_i) - sum(t_i) sum(v_i),  D = W sum(t_i^2) - sum(t_i)^2,
  slope = N / D.

``win_ok`` is high when the window holds W samples and the newest is at most
16 W clocks younger than the oldest. The slope is rounded half up,
``floor(1024 N / D + 1/2)``, to Q5.10 and saturated to -32768..32767. It is
zero for a window without ``win_ok``.

The ``slope`` field of a valid sample is the slope of the window that closed
at the second valid sample before it, and zero for the first two valid samples
after reset.

Trip
~~~~

Two valid samples form a pair when no suspect beat came between them. The
detector trips on the second sample of a pair when it is armed, ``run_i`` is high
and, with both deviations of the same sign (both above zero or both below),
either

- both deviations are at least ``TDET_THRESH.HIGH`` in magnitude, or
- both are at least ``TDET_THRESH.LOW`` in magnitude, ``win_ok`` is high and
  the slope of the window at the second sample, rounded as above, is at least
  ``TDET_SLOPE.MIN`` in magnitude with the sign that makes the deviation grow
  (negative for a droop).

The slope test is made without the quotient. The rounded slope is at least MIN
when ``2048 N >= (2 MIN - 1) D`` and at most -MIN when
``2048 N + (2 MIN - 1) D < 0``. A negative ``TDET_SLOPE.MIN`` acts as zero.

``dir_up`` is high for a droop (a step up of the load). ``trip_ts`` is the strobe
time of the first sample of the pair. After a trip the detector is disarmed. It
re-arms once ``TDET_RELEASE.COUNT`` consecutive valid samples after the trip
sample have had ``|dev| <= TDET_RELEASE.BAND``. A valid sample outside the band
restarts that count, and suspect samples neither count nor restart it, so a
COUNT of zero re-arms on the first sample inside the band. The detector starts
armed after reset and whenever ``run_i`` rises. ``dir_up``, ``trip_ts``,
``i_base`` and ``di_cur`` keep the values of the last trip on the other beats.

A single outlier cannot trip the detector, because a trip needs two valid
deviating samples and the sense front end's confirmation rule passes at most
one sample of an outlier pair.

Load-current observer
~~~~~~~~~~~~~~~~~~~~~

The observer follows the load current through the capacitor voltage ``v_c``,
which is ``v`` filtered with the time constant ESR C_eff. ``v_c`` is kept in
Q12.8 voltage LSB. On every valid sample, with ``e = 256 v - v_c``, in this
order::

  i_load = isum - floor((e inv_esr + 2^19) / 2^20)
  v_c    = v_c + floor((e a + 2^27) / 2^28),  a = min(2^28, dt inv_tau)

with ``dt`` the ticks since the previous valid sample (modulo 2^16) and ``inv_esr``,
``inv_tau`` the plant terms (Plant terms, below). ``i_load`` saturates to 15
bits. The first valid sample after reset or after ``run_i`` rises sets
``v_c = 256 v`` instead, so its ``i_load`` is ``isum``. On a valid sample whose
summed current is not valid, ``v_c`` is still updated and ``i_load`` keeps its
last value with ``isum_ok`` low. Before the first valid sum it is zero.

Each valid sample's ``i_load`` enters a history, which is zero after reset. The
baseline ``i_base`` is the mean of the four entries before the first sample of
the pair, and the current estimate ``di_cur`` is the mean over the two samples
of the pair minus ``i_base``. Both means round down, and ``di_cur`` saturates to
15 bits. Both are issued with the trip.

The observer cannot tell when the step fell between two samples, so it takes
the capacitor's discharge between the step and the first sample that sees it
for load current. ``di_cur`` therefore overstates a step by up to
``dt / (ESR C_eff)``, which is 8% at 8 clocks a sample on the default plant
(4% for a step at a random instant).

Capacitor estimate
~~~~~~~~~~~~~~~~~~

The fit works on ``z = C_eff y``, which keeps the arithmetic in integers. For
each post-step sample ::

  z = c_gain (v - v_1) - tau_esr isum - 128 S,  tau_esr = floor(c_gain esr_gain / 2^20)

in current LSB tick with eight fraction bits, where ``v_1`` is the code of the
first sample of the fit and ``tau_esr`` is ESR C_eff in ticks (Q16.8). ``S`` is
twice the trapezoid integral of the summed current since the first sample of the
fit, ``S = sum((isum_k + isum_(k-1)) (t_k - t_(k-1)))`` over consecutive samples
of the fit. The override's own response cancels, so the slope of ``z`` is
``-i_load``.

Every time in the fit is a difference modulo 2^16: ``t_k - t_(k-1)`` in ``S``,
the offset ``t_k - t_1`` from the first sample of the fit in ``N`` and ``D``,
and ``t - trip_ts`` in the end rule below. A fit spans at most 16 W clocks, so
none of them wraps.

The fit takes the first sample of the pair if its sum is valid, then the trip
sample if its sum is valid, then every later valid sample with a valid sum. No
fit starts when neither sample of the pair has a valid sum. Once W samples are
in, with ``N`` and ``D`` formed over their timestamps and ``z`` as above, ::

  di_cap = floor(-N / (256 D) + 1/2) - i_base,

where the rounded quotient saturates to 16 bits and ``di_cap`` to 15 bits. A
later sample with ``t - trip_ts`` above 16 W ends the fit without ``chk``.
A new trip starts a new fit, and a second step (``second``, below) ends the fit.
Both drop a ``chk`` not yet issued, including one that falls on the trip beat or
on the ``second`` beat itself, so ``chk`` never shares a beat with ``trip`` or
``second``.

``chk`` is high on the third valid sample after the last sample of the fit,
together with ``di_cap`` and ``plaus_fault``. ``di_cap`` is zero on other beats.

Plausibility
~~~~~~~~~~~~

With ``chk`` the detector compares the two estimates. ``plaus_fault`` is high
with ``chk`` when::

  |di_cap - di_cur| > TDET_PLAUS.ABS + floor(TDET_PLAUS.REL max(|di_cap|, |di_cur|) / 256).

``plaus_fault`` stays low when the second-step count that runs at the ``chk``
beat (that beat included) holds a sample of the fit. Such a fit saw two steps,
and the second one is left to ``second``. A count that was restarted before the
``chk`` beat does not hold back the fault.

The reset margins (ABS 107, 10 A, and REL 48/256) are chosen so that a correct
plant raises no fault at steps of 20% of the rated current and above, while a
C_eff off by a factor of two still faults at steps of 40% and above. They rely
on a summed current that follows the gates between a phase sample and the
voltage strobe, because the ESR term of the fit weighs every error of ``isum``
by ESR C_eff in ticks (100 on the default plant).

Second step
~~~~~~~~~~~

While ``event_open_i`` is high the detector compares each observed ``i_load``
(valid sample with a valid sum) with the event's working load current
``i_work_i``. When ``TDET_SECOND.COUNT`` consecutive such samples differ from it
by more than ``TDET_SECOND.STEP`` with the same sign, ``second`` is high on the
last of them with ``di_second = i_load - i_base`` of that sample (saturated, with
the ``i_base`` of the last trip before it), and the count restarts. A COUNT of
zero acts as one. A sample inside the step restarts the count, and samples with
an invalid sum neither count nor restart it. The count is cleared in every clock
in which ``event_open_i`` is low.

Solver
------

The solver ``ag_cbs_solver`` is a pipeline that takes a request (``cbs_req_t``)
in any clock and gives its result (``cbs_sol_t``) exactly ``CbsLatency`` (20)
clocks later. It holds no state between requests. The request, the plant terms,
``CBS_WINDOW``, ``CBS_TMAX``, ``CBS_THOLD``, ``CBS_HEADROOM``, the minimum
on-time and Vin are all sampled in the clock of the request, so that requests in
consecutive clocks may carry different plants. Every intermediate and final
result saturates to its range.

State
~~~~~

A request carries the voltage code ``v`` and the aligned summed current ``isum``
of one sample, their strobe time ``ts``, the reference, the working load current
``i_load`` and the interval that runs between the sample and the takeover. The
solver forms ::

  delta = i_load - isum                    (current deficit)
  v_c   = v + ESR delta
  Q     = C_eff (vref - v_c)               (charge deficit)

and projects them over ``tau = takeover - ts`` ticks to the planned takeover at
the gate guards, with the slope ``s`` of the summed current in the running
interval (0 with no override or in a hold, ``+m1`` on the high sides, ``-m2`` on
the low sides)::

  delta' = delta - s tau
  Q'     = Q + delta tau - s tau^2 / 2

The difference ``takeover - ts`` is taken modulo 2^16. A takeover before the
sample counts as ``tau = 0``, and ``tau`` saturates at 1023 ticks. The takeover
of a request made in clock ``c`` is ``c + CbsLatency + 3``: the solver's latency
and the override's path through the DPWM to the gate-guard outputs.

Switching curve
~~~~~~~~~~~~~~~

With ``m1 = N (Vin - Vo) / L`` and ``m2 = N Vo / L`` the state is on the
high-side-first side of the switching curve when ::

  Q' >= -delta' |delta'| / (2 m),  m = m1 if delta' >= 0, else m2,

and on the low-side-first side otherwise. The first solve and every re-solve are
the same computation, for steps up and releases alike.

High side first, with ``D = Vo / Vin``::

  P = sqrt(D (delta'^2 + 2 m1 Q')),  t_on = (delta' + P) / m1,  t_off = P / m2

Low side first::

  P = sqrt((1 - D) (delta'^2 - 2 m2 Q')),  t_off = (P - delta') / m2,  t_on = P / m1

We use ``k = D m1 = (1 - D) m2 = m1 m2 / (m1 + m2)`` and form both radicands
from the same products::

  R_high = D delta'^2 + 2 k Q',   R_low = delta'^2 - R_high

The curve test above is then ``R_high >= 0`` for ``delta' >= 0`` and
``R_low <= 0`` for ``delta' < 0``. Because the side is chosen from the radicands
themselves, the radicand of the chosen side is never negative. ``radicand_neg``
is set if it is negative anyway, which only saturation can cause, and when no
solution exists: no active phase, a slope term of zero or plant terms that are
not valid. With
``radicand_neg`` every instant is zero and ``limited`` and ``cut`` are low.

Slope terms
~~~~~~~~~~~

The products ``N slope_up`` and ``N slope_down`` carry the Q6.12 rounding of the
slope terms, up to 0.2% at 0.5 V out, which is too coarse near the switching
curve and for the hold. We therefore derive ``m1``, ``m2``, ``k`` and ``D`` in
the background from the plant's ``inv_m1`` and ``inv_m2``, which are exact to 24
bits (``k = 1 / (inv_m1 + inv_m2)`` and ``D = k inv_m1``). These values and
``inv_m1`` and ``inv_m2`` themselves are used when

- they were made for the request's phase count (``inv_m2 slope_down`` is near
  ``1 / N``),
- neither inverse is saturated (``m`` at least 1/16 current LSB per tick),
- the background values were made from the same ``inv_m1``, ``inv_m2`` and
  ``slope_down`` that the request sees (they follow a change after 13 clocks).

Otherwise the solver falls back to ``N slope_up``, ``N slope_down``,
``duty_ff`` and its own reciprocals of ``m1`` and ``m2``. The fallback keeps the
solver correct through a refresh of the terms and a change of the phase count,
at the accuracy of the slope terms.

Current window
~~~~~~~~~~~~~~

The phase currents must stay inside the window ``CBS_WINDOW`` (per phase,
``I_MIN`` to ``I_MAX``). With ``I_hi = N I_MAX`` and ``I_lo = N I_MIN``, a
high-first solution whose peak ``i_load + P`` is above ``I_hi`` is replaced by
the current-limited solution, with ``H = I_hi - i_load``::

  t_on   = (H + delta') / m1
  t_hold = (Q' - (H^2 - delta'^2) / (2 m1) - H^2 / (2 m2)) / H
  t_off  = H / m2

and a low-first solution whose trough ``i_load - P`` is below ``I_lo``, with
``H = i_load - I_lo``::

  t_off  = (H - delta') / m2
  t_hold = (-Q' - (H^2 - delta'^2) / (2 m2) - H^2 / (2 m1)) / H
  t_on   = H / m1

The test needs no root, because ``P > H`` is the same as ``R > H^2`` for
``H > 0``. During the hold every active phase is modulated at
``hold_duty = D``, which keeps its current constant. ``limited`` is set. When
``H`` is zero or negative (the load alone is outside the window) the hold is
``T_HOLD_MAX`` and ``cut`` is set. ``hold_duty`` is ``duty_ff`` in every result.

Saturation and flags
~~~~~~~~~~~~~~~~~~~~

Each instant is rounded to the nearest tick and limited to zero and to its
maximum (``CBS_TMAX.T_ON_MAX``, ``CBS_TMAX.T_OFF_MAX``, ``CBS_THOLD.T_HOLD_MAX``).
An instant that was above its maximum sets ``cut``. ``headroom_low`` is set when
``Vin - Vo`` is below ``CBS_HEADROOM`` (in mV), with Vin from ``vin_code_i`` and
Vo from the request's reference. It does not change the instants.

Minimum on-time in the second interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request with ``second_half`` set (made while the second interval runs) gets
its high-side time rounded, because the gate guard would stretch a short pulse
on every active phase and leave the inductors about 20 A off target. A ``t_on``
below the minimum on-time, after rounding to ticks, becomes zero when it is
below half the minimum on-time and the minimum on-time otherwise, and ``t_off``
is recomputed from the rounded ``t_on'``:

- low first: ``t_off = (m1 t_on' - delta') / m2``,
- high first: ``t_off = max(0, m1 t_on' - delta') / m2``.

The rule applies to limited solutions as well, because a short ramp to the
window stretched by the gate guard leaves the same error. Their hold is kept,
and the current still ends at ``i_load`` since it is constant during the hold.
A minimum on-time of zero switches the rule off.

Pipeline
~~~~~~~~

Stage ``n`` is the register written ``n`` clocks after the request. Products
wider than about 18 by 18 bits are formed from registered part products of their
operand halves and added up in the following clock. The widest operand of
``D delta'^2``, ``k Q'``, the two ramp charges and the hold is cut in three
pieces instead, so that no part product is wider than 29 bits. ``D delta'^2``
and ``k Q'`` take a third clock, in which the low and high halves of the sum are
added apart and joined by the carry of the low half. The radicands are added
the same way over stages 9 and 10. ``s tau`` is kept as two partial products that
the subtraction for ``delta'`` adds in, and ``s tau^2`` is formed as ``s`` times
``tau^2``. The widest product formed in one clock is ``m y0^2`` of the square
root at 20 by 20 bits.

The reciprocals use the shared table-seeded Newton reciprocal (8 clocks). The
square root has its own five-stage unit with the shared seed table and one
Newton step of the inverse square root (relative error at most 1.1e-4), because
the shared 15-clock root would leave five clocks for the radicand and the
instants.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``delta``, ``vref - v``, ``tau``, ``m1``, ``m2``, the slope ``s`` of the
       running interval, both margins ``H``, ``headroom_low``, ``C_eff ESR`` in
       four partial products; the four reciprocals (``m1``, ``m2``, both ``H``)
       start
   * - 2
     - ``C_eff (vref - v)``, ``delta tau``, ``s tau`` in two partial products,
       ``tau^2``, ``H^2``, ``C_eff ESR``, ``k``
   * - 3
     - ``delta'``; part products of ``s tau^2``
   * - 4 to 5
     - ``s tau^2``, ``Q'``, ``delta'^2``
   * - 6 to 8
     - ``k Q'`` and ``D delta'^2``
   * - 9 to 10
     - ``R_high`` and ``R_low``; reciprocals ready in stage 9
   * - 11
     - side of the curve, operands of the first interval, root normalization and
       seed
   * - 12
     - limit test, inverse slopes and inverse margin in fixed point
   * - 13 to 15
     - limited ramps, ramp charges and the recomputed ``t_off`` of the minimum
       on-time rule, in ticks; sum of both ramp charges; root ready
   * - 16
     - ``P`` and ``x + P``; charge left for the hold
   * - 17 to 19
     - unlimited instants in ticks; hold product and hold in ticks
   * - 20
     - limited or unlimited solution, ordered as high and low side; minimum
       on-time rule; limits to the maxima, flags, result register

The main word lengths, in the units above:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - ``delta'``
     - signed Q17.10
   * - ``Q'``
     - signed Q29.4
   * - ``R_high``, ``R_low``
     - signed Q30.10, so ``P`` reaches 2^15
   * - ``m1``, ``m2``
     - Q10.16
   * - ``k``, ``D``
     - Q9.20, Q0.24
   * - ``1 / m1``, ``1 / m2``
     - Q6.24
   * - ``1 / H``
     - Q0.30

Accuracy
~~~~~~~~

Every instant is within one tick plus 1% of the same computation in double
precision from the physical plant values (Vin, Vo, L, N, C, ESR and the
window), for 5 to 12 V in, 0.5 to 1.5 V out and 1 to 8 phases, on both sides of
the curve and with and without the current limit. This holds when the solver
uses the plant's inverse slopes (Slope terms, above). In the fallback the slope
terms' rounding can move a hold or an instant near the curve by more. Near the
curve and near the thresholds of the minimum on-time rule a small difference can
change the side or the rounding, so a check there compares with both outcomes.

Event sequencer
---------------

The sequencer in ``ag_cbs`` owns each event from the trip to its record. It is a
state machine (idle, solve, run, handback, settle, close) beside a copy of the
DPWM's override sequencer, which tells it in every clock which interval runs,
how many clocks of it remain and for how long its kind (high side, low side,
hold or none) has run. An event opens on a trip that it accepts and closes with
exactly one record to the event log.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/cbs/ag_cbs_seq.sv``
     - States, requests, results, fallbacks, record
   * - ``rtl/cbs/ag_cbs_seq_track.sv``
     - Copy of the DPWM's override sequencer
   * - ``rtl/cbs/ag_cbs_seq_load.sv``
     - Pre-event duty, duty by load, observed load mean, low-side refresh

Opening
~~~~~~~

A trip is accepted when the committed mode is TOB or TOB_ADAPTIVE, ``run_i`` is
high and no event is open. ``event_open_o`` is high from the clock after the
trip beat through the clock of the record, and low from the clock after it. A
trip that is not accepted is ignored. The phase manager still sees it in the
trip clock, before ``event_open_o`` rises, and adds every enabled phase. In TOB
the active set is already complete, so the phase count under an override never
changes.

The register file must not apply a commit in the clock of an accepted trip
beat, because the first request has already sampled the old settings. The top
therefore gives the register file ``event_open_o`` or a trip beat that would be
accepted (``run`` high, committed mode TOB or TOB_ADAPTIVE), so commits wait
from the trip beat on. A trip is always judged by the mode in force in its own
clock. Note that ``STATUS.EVENT_OPEN`` reads this held
signal, so it is also high in the trip-beat clock.

At the trip the sequencer checks, in this order, and falls back with the first
reason that holds:

.. list-table::
   :header-rows: 1

   * - Condition at the trip
     - Reason
   * - ``kill_i`` high
     - ``FallbackProtection``, and the event closes at once
   * - any ``oc_cut_i`` bit set
     - ``FallbackProtection``
   * - ``win_ok`` low
     - ``FallbackVoltInvalid``
   * - ``isum_ok`` low
     - ``FallbackSumInvalid``
   * - ``Vin - Vo`` below ``CBS_HEADROOM``
     - ``FallbackHeadroom``

``Vin`` is the latest valid input voltage code times 4 mV and ``Vo`` the
reference, compared one clock after they change. A kill at the trip gives the
record in the clock after the trip beat, which is the only clock in which
``event_open_o`` is high, with ``interrupted`` set and no handback.

In every case the sequencer sets the working load current
``i_work = i_base + di_cur``. Without a fallback it takes ``di_cur`` as the
estimate used and requests the first solve in the clock of the trip beat, from
the trip sample. A result with ``radicand_neg`` is a fallback with
``FallbackRadicand``. Any other result is loaded into the override.

The direction alone fixes the first interval, since a release is always low
first and a step up always high first. At an accepted release (``dir_up`` low)
the sequencer therefore loads a provisional override in the trip-beat clock:
low side first, ``t_off = CbsLatency + 8``, no hold and no high side. No new
high-side pulse starts, and a running one ends at its minimum on-time in the
gate guard. The first request of a release is made with the interval
``CbsSegLow``, that of a step up with ``CbsSegFree``. The projection of a
release thus counts the low side from the sample on instead of from the
provisional takeover, which overstates the fall by about 16 ticks of ``m2``.
The re-solves of the first interval remove that error. The first result
replaces the provisional override, and a fallback of the first result aborts
it.

``freeze_o`` is high from the clock of the trip beat until the handback.

Pre-event duty
~~~~~~~~~~~~~~

The pair's samples reach the compensator before ``freeze_o`` rises, so the
duty in the trip clock can already contain the step. For every valid sample the
sequencer records the compensator's duty in the clock in which the sense front
end issued that sample (three clocks before its detector beat), when the
compensator has not yet taken it. The pre-event duty is the mean of the last
eight such values before the pair's second sample, which therefore end with
the duty from before the update that took the pair's first sample. We average
because sample noise moves the duty by several hundred LSB from one update to
the next.

Requests and results
~~~~~~~~~~~~~~~~~~~~

Every request carries the sample's code, sum and strobe time, the reference,
``i_work``, the active phase count, the running interval and ``second_half``
(the override is in its last interval). A request made in clock ``c`` plans its
takeover at ``c + CbsLatency + OverrideLead``. Its result comes in clock
``c + 20``, is registered onto ``override_o`` in ``c + 21``, the DPWM's override
sequencer takes it in ``c + 22`` and the gate guards' outputs follow in
``c + 23``, so ``OverrideLead`` is 3.

A re-solve is projected through one interval, so we ask for one only from a
valid sample with a valid sum whose interval already ran at the sample's strobe
and will still run when the result is loaded (at least ``CbsLatency + 2``
clocks left). A re-solve result is stale, and is dropped, when the kind of the
running interval changed after its request or the interval ends within two
clocks. For example, a sample whose beat comes with 25 clocks left of a
low-side interval is asked for, and its result comes with 5 clocks left and is
loaded. A beat with 21 clocks left is not asked for, and its trigger waits for
the first usable sample of the next interval.

The sequencer keeps a mark of every request in flight, and a second mark for
the fresh solves (the first solve and a solve after a second step, below).
Only a fresh solve's result is taken in the solve state, so a result of an
earlier event or a late re-solve is never loaded there, and a dropped re-solve
that a trigger asked for is asked again from the next usable sample.

Re-solves
~~~~~~~~~

While the override runs, the sequencer asks for a re-solve on each of these:

- every usable sample while the first interval of the loaded sequence runs,
- the end of an interval that was cut at its maximum,
- ``chk`` from the detector without ``plaus_fault``,
- ``second`` from the detector, which first sets ``i_work = i_base + di_second``
  with the ``i_base`` that the detector issues on that beat (that of its last
  trip, accepted or not) and takes ``di_second`` as the estimate used,
- a low-side refresh (below).

At ``chk`` the sequencer sets ``i_work`` to the mean observed load ``i_load``
of the last eight usable samples before the ``chk`` beat, and takes
``i_work - i_base`` as the estimate used. The detector's ``di_cap`` only serves
the plausibility check, because on the default plant it overstated steps up by
far more than the observer mean did, and a working load that is too high leaves
the summed current above the load at the handback.

The observed load is biased by the slope of the summed current, and least on
the low side, where the slope is ``Vo / L``. While a low-side interval runs, the
sequencer counts the usable samples strobed inside it. At the 17th, and then at
every 8th after it, it sets ``i_work`` to the mean of the eight samples before
and asks for a re-solve, as at ``chk``. The count restarts whenever no low-side
interval runs.

``second`` and ``chk`` on the same beat count as ``second`` alone, and that
``chk`` is ignored together with its ``plaus_fault``. A trigger that finds no
usable sample in its beat waits for the next one. Loading a result with ``cut``
records ``FallbackSaturated``, also when later re-solves replace the cut
interval before it ends. An interval counts as cut when the result that loaded
it had ``cut`` set and the instant equals its maximum (``CBS_TMAX`` or
``CBS_THOLD``). When the cut interval is the last one, the override ends with
it and the event hands back.

A result replaces what remains of the running sequence, with one exception.
While the last interval runs the high sides, a result is dropped unless it is
high first with a ``t_on`` of at least the high-side clocks that would still be
left at its takeover, so that a running high-side pulse is never cut short. The
solver's own rounding of ``t_on`` in the second interval applies before this
test. A re-solve result with ``radicand_neg`` ends the override with
``FallbackRadicand``.

Second step after the override
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second step can come too late for a re-solve. When the override ends while
the re-solve of a ``second`` still waits, or a ``second`` comes in the settle
phase, the sequencer opens the run again:

- ``freeze_o`` rises again and a new pre-event duty is taken,
- a fresh solve is requested from the next usable sample (the ``second`` beat
  itself in the settle phase) with ``CbsSegFree``, as at a trip,
- ``trip_ts`` is kept and the record's ``second`` bit is set,
- the settle count restarts, and the timeout keeps running from the trip.

This needs an event without a fallback or with ``FallbackSaturated`` only.
After any other fallback a ``second`` updates ``i_work`` and the ``second`` bit
and requests nothing. Any other trigger that finds the override ended is
dropped, and the linear loop takes the rest.

Fallback during the override
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``chk`` with ``plaus_fault``: the override is aborted, ``FallbackPlausibility``.
- Any ``oc_cut_i`` bit: the override is aborted, ``FallbackProtection``.
- ``kill_i`` or ``run_i`` low, or a commit applied while the event is open
  (which needs ``CTRL.ENABLE`` low): the override is aborted and the event
  closes at once with ``FallbackProtection``, without a handback or a settle
  phase. This holds in every state of an open event.

The first reason recorded in an event is the one logged, and later reasons
never replace it. Reasons that come in the same clock are taken in this order:

.. list-table::
   :header-rows: 1

   * - State
     - Order
   * - Solve, run
     - kill, ``run_i`` low or commit; timeout; ``oc_cut_i``; ``plaus_fault``;
       ``radicand_neg`` of a result
   * - Settle
     - kill, ``run_i`` low or commit; ``second``; settle count reached; timeout

So a settle count that is reached in the clock of a timeout closes the event
clean, and a kill in the clock of a timeout logs ``FallbackProtection`` with
``interrupted``.

Handback and settle
~~~~~~~~~~~~~~~~~~~

The handback follows the end of the override, its abort, or a fallback at the
trip. In its clock ``preset_o`` is high and ``freeze_o`` is low. The
compensator then restarts with its output at the preset duty and a zero error
history.

The preset duty is the pre-event duty moved by the change of the steady duty
between the load before the event (``i_base``) and the working load. The steady
duty of a buck moves with the load by far more than the conduction drop, because
the body diode conducts in a dead time with the sign of the phase current at
that edge. Between no load and the load at which the valley current turns
positive the duty rises by twice the dead time over the period (2.4% of full
scale on the default plant), and a preset at the pre-event duty leaves that
difference to the slow integrator.

The sequencer learns the steady duty in 32 bins of 128 current LSB (12 A),
each centred on its multiple of 128, with negative loads in the first bin and
loads above the range in the last. On every usable sample outside an event
whose deviation is inside ``CBS_SETTLE.BAND``, the bin of the observed load
mean moves by a sixteenth of the difference to the eight-sample mean duty, and
its first sample sets it. The preset is::

  preset = pre-event duty + T[bin(i_work)] - T[bin(i_base)]

saturated to the duty range, when both bins were learned, and the pre-event
duty otherwise. The bins are forgotten while ``run_i`` is low and in every
clock in which the reference changes, because the table holds for one output
voltage.

The settle phase counts consecutive valid samples with
``|vref - v| <= CBS_SETTLE.BAND``. A sample outside the band restarts the count
and a suspect sample neither counts nor restarts it. When the count reaches
``CBS_SETTLE.COUNT`` the event closes, so a COUNT of zero closes it in the first
clock of the settle phase. ``chk`` is ignored after the handback.

The timeout runs from the trip in every state. When ``CBS_TIMEOUT``
voltage-sample periods (8 clocks each) have passed without the event closing,
it records ``FallbackNotSettled`` if no other reason was recorded. In the settle
phase the event then closes. During the override, the override is aborted and
the event hands back and closes in the next clock, without a settle phase. A
``CBS_TIMEOUT`` of zero thus expires in the clock after the trip beat, so every
event hands back at once with ``FallbackNotSettled`` and no result is loaded.

While an event is open, commits, phase-count changes, sheds, rotations and
reference ramps wait, and they resume after it. Because every event ends by the
settle count, the timeout or a kill, they always proceed.

Record
~~~~~~

At the close ``evt_o.valid`` is high for one clock with the record:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``dir_up``
     - direction of the trip
   * - ``fallback``
     - first reason recorded, ``FallbackNone`` for a clean event
   * - ``di_est``
     - the last estimate used (``di_cur``, ``i_work - i_base`` after ``chk``
       or a refresh, or ``di_second``), 0 for a fallback at the trip
   * - ``t_on``, ``t_off``, ``t_hold``
     - clocks in which the DPWM's override ran its high-side, low-side and hold
       intervals during the event, saturated at 8191
   * - ``trip_ts``
     - strobe time of the first sample of the trip pair
   * - ``takeover``
     - clocks from ``trip_ts`` to the first clock in which the gate guards'
       outputs follow the override (one clock after it first drives their
       inputs), 0 when no override ran
   * - ``second``
     - a second step was seen
   * - ``interrupted``
     - closed by a kill, ``run_i`` low or a commit

The provisional override counts in ``t_off`` and ``takeover``, so a release
logs a takeover of about 24 clocks.

Override at the DPWM
~~~~~~~~~~~~~~~~~~~~

The override drives every active phase, so its phase count is the one the
solver is given. During a rotation the leaving and the incoming phase are both
active and both follow the override, and the handover ramp waits until the event
closes. Note that a phase that is active but has had no carrier start yet (an
incoming phase, for up to two switching periods) has no carrier to modulate the
hold, so it stays on its low side through a hold and its current falls at
``Vo / L`` meanwhile. The gate guards apply dead time, minimum times, OC cuts and
the kill to every override request.

Latency
~~~~~~~

From the strobe of the first sample of the trip pair, the trip beat leaves the
detector by clock 21. For a step up the first request goes out in that clock,
its result comes by clock 21 + 20, and the gate guards' outputs follow the
override 3 clocks later, 44 clocks in all against the requirement's 48 (three
voltage sample periods plus 24 clocks). For a release the provisional override
reaches the gate guards' outputs by clock 24, and a high-side pulse that is
running keeps its minimum on-time, so the first forced fall comes by clock
24 + ``DPWM_MINTIME.MIN_ON``, 34 with the default 10. The record's
``takeover`` is 44 for a step up and 24 for a release. For a step up we measure
to the first low-side fall or high-side rise that the override forces. For a
release the end point is the first high-side fall it forces or, when no phase
is high, the takeover that the event log records. ``make test
TEST=tob_latency`` measured a worst case of 44 clocks over its ten steps.

Estimator
---------

``ag_pest`` works in TOB_ADAPTIVE only. In the other modes the plant terms use the
committed ``PLANT_L`` and ``PLANT_C``. In TOB_ADAPTIVE they use the estimator's
effective values, which are loaded from the committed values after reset, at a
commit that changes ``PLANT_L`` or ``PLANT_C`` (both values are loaded), and on
``PEST_CTRL.RESET``. The estimate is kept across mode changes. The effective
values are kept as Q16.4 nH and uF and read through ``PEST_L`` and ``PEST_C``,
which show the values the plant terms use.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/pest/ag_pest.sv``
     - Event selection, reload, effective values, counts
   * - ``rtl/pest/ag_pest_measure.sv``
     - First interval, current ramp and charge window of the open event
   * - ``rtl/pest/ag_pest_update.sv``
     - Targets, damping and bounds, one event at a time
   * - ``rtl/pest/ag_pest_divide.sv``
     - Restoring shift-subtract divider, one quotient bit per clock
   * - ``rtl/pest/ag_pest_pkg.sv``
     - Widths, rule constants and the measurement record

Samples and intervals
~~~~~~~~~~~~~~~~~~~~~

The estimator reads the override's progress from ``override_state_i`` and
compares strobe times with a clock count of its own, which runs with the sense
front end's timestamp from the same reset. The first interval is the run of
clocks, from the first clock of the event in which the override is busy, during
which it stays busy on the same side (high or low) without a hold. An override
that begins with a hold has no first interval.

A beat with a valid sum counts even when its voltage sample is suspect. Such a
beat carries the deviation of the last valid voltage sample, and it cannot open
or close the charge window, which need the observed load current.

Effective L
~~~~~~~~~~~

A ramp sample is a beat with a valid sum strobed at least 24 clocks after the
first interval began and received while the interval still runs. The lead-in
makes sure that every phase current in the sum was sampled on the new side,
and the second condition that the front end advanced the sum with the gate state
of the interval. The observed rise ``di_obs`` is the sum of the last ramp sample
less that of the first (the reverse on a low side), over ``dt`` ticks between
their strobes.

The predicted rise corrects the slope term for the output voltage that actually
drove the inductors, because an overshoot of 90 mV moves the low-side slope by
9% at 1 V out. With ``S_dev`` twice the trapezoid integral of the deviation over
the ramp samples, in voltage LSB tick,

  g      = min(2^20 - 1, floor((slope_up + slope_down) inv_vin / 2^16))   (1 / L per mV, Q.28)
  corr   = floor(N g S_dev / 2^18)                                          (Q.12 current LSB)
  di_pre = N slope_up dt + corr  (high side),  N slope_down dt - corr  (low side)

with ``S_dev`` saturated to 24 bits. The target is
``L_target = floor(L_eff floor(2^8 di_pre / di_obs) / 2^20)``, where the inner
quotient is the ratio in Q4.20, saturated at ``2^24 - 1``.

Effective C
~~~~~~~~~~~

The C update measures the charge that the summed current delivered and the
swing of the capacitor voltage that it caused, so it does not depend on the
charge the solver planned. Re-solves during the first interval correct the
sequence for a wrong ``C_eff`` from the measured voltage, which leaves too
little residual at the end of the sequence to estimate C from.

The charge window opens on the first ramp sample with a valid voltage whose
sum has crossed the observed load current (``isum >= i_load`` on a high side,
``<=`` on a low side), where the capacitor deviation is largest. It closes with
the eight beats with a valid voltage and sum strobed at least 24 clocks after
the first clock in which the override is no longer busy, the same lead-in as
for the ramp, because the front end advances the sums after the override with
the gate states of the PWM. Every beat with a valid sum in the window adds
``(isum + isum_prev) (t - t_prev)`` to the charge sum ``Q2``. At each of the
eight end samples the running ``Q2`` and the ticks since the window opened are
added up (``Q2_end`` and ``T_end``), as are ``isum`` (``I_end``) and the
deviation (``D_end``). An event without a complete window, because no ramp
sample crossed the load, leaves C as it is.

The load current is taken from the observer once it has settled. Every later
group of eight beats with a valid voltage and sum replaces the group sum
``L_end`` of the observed load current, so at the close it holds the last
complete group, or the end samples themselves.

  Q64    = 4 Q2_end - L_end T_end                                   (64 times the mean charge)
  swing8 = 8 dev_start - D_end + floor((esr_gain (8 isum_start - I_end) + 2^19) / 2^20)
  C_target = floor(floor(9 Q64 / 8) / swing8)                        (Q16.4 uF)

The factor 9 is 0.5625 uF per current LSB tick per voltage LSB in sixteenths.
``Q64`` and ``swing8`` are taken with the sign of the first side (negated for a
low side). C is left as it is when ``|swing8| < 128`` (a mean swing below 16
voltage LSB).

Update
~~~~~~

An event is used when it closed in TOB_ADAPTIVE with ``FallbackNone``, without a
second step and not interrupted, its first interval was at least eight clocks
long, it had at least two ramp samples with ``di_obs > 0``, ``di_pre > 0``, and,
when C is updated, ``Q64`` and ``swing8`` are both positive. Every other event
closed in TOB_ADAPTIVE is ignored, counted in ``PEST_COUNT.IGNORED``
(saturating), and changes nothing. So is an event that closes while the
previous update still runs, and an event during which a reload happened. Events
closed in the other modes are not counted.

Each update moves a value by ``(target - present) >>> PEST_GAIN.SHIFT`` (an
arithmetic shift, so it rounds toward minus infinity) and then limits it to
``PEST_L_BOUNDS`` and ``PEST_C_BOUNDS``: above MAX it becomes MAX, then below
MIN it becomes MIN. Targets saturate at ``2^20 - 1`` sixteenths. The update
runs on one multiplier and the divider, and ``eff_o`` carries the new values
from the 64th clock after the clock of the record. A reload cancels an update that is still running.

The value sent to the plant terms is held while ``event_open_i`` is high, so a
reload or an update reaches the solver only after the close, and the solver's
terms never change under an override.

Plant terms
-----------

``ag_plant_terms`` refreshes its terms in the background from the latest valid
Vin, the reference, the phase count, ESR and the effective L and C (``eff_i``,
Q16.4 nH and uF). L is rounded to whole nH, ``floor((L_eff + 8) / 16)`` with
``L_eff`` in sixteenths, and held at 65535. The engine computes the eleven terms one after
another and publishes them together, and its testbench (``make test
TEST=plant_terms``) checks that the first set is out within 450 clocks of reset.
Besides the main-path terms it gives the following, with C in sixteenths of a uF
as ``eff_i`` holds it. Each is the floor of the quotient, saturated to its field,
and a zero denominator saturates.

.. list-table::
   :header-rows: 1

   * - Term
     - Value and format
     - Exact form
   * - ``c_gain``
     - C_eff in current LSB tick per voltage LSB, Q16.8 (1777.8 for 1000 uF)
     - ``256 C / 9``
   * - ``inv_c``
     - 1 / C_eff, Q0.28
     - ``9 2^28 / C``
   * - ``esr_gain``
     - ESR in voltage LSB per current LSB, Q0.20 (0.05625 for 300 uOhm)
     - ``24576 ESR / 125``
   * - ``inv_tau``
     - one tick over ESR C_eff, Q0.28 (0.01 for the default plant)
     - ``375 2^(35 - s) / floor(ESR C / 2^s)``

``ESR C`` has up to 36 bits and the divider takes 24, so ``s`` is the smallest
shift that brings it below 2^24. The relative error this adds is below 2^-23.

Protection interplay
--------------------

Overcurrent is judged on two consecutive raw samples over the limit (the top
code counts as over), so a single outlier neither ends a high-side pulse nor
counts as protection acting, and so never forces a running event to fall back.
A suspect phase-current sample does not end an override either. The sense front
end keeps advancing that phase's last valid sample by its slope, and the summed
current loses its valid bit only when that sample grows older than
``SENSE_ISUM_AGE``.

Programming the window
----------------------

The window bounds the average current of each phase, and each phase's ripple
comes on top of it. Software therefore sets ``CBS_WINDOW.I_MAX`` at most the OC
limit (``PROT_OC``) minus half the peak-to-peak ripple, ``(Vin - Vo) D / (2 L
fsw)``, and ``I_MIN`` at least the sensed floor plus the same half ripple. The
reset values (40 A and -32 A) suit the default plant, whose ripple is 7.6 A
peak to peak against a 45 A limit. At 5 V to 1.5 V and 0.5 MHz the ripple is
17.5 A, and ``I_MAX`` must come down to about 35 A.

The time maxima bound each solution. The re-solves of the first interval can
keep extending it past its maximum, because every new result starts a new count,
and the settle timeout bounds the event as a whole.

Targets
-------

The requirements score the transient path on the default plant. We measure the
targets as follows.

- Steps are applied within one tick (an abrupt load step), from the steady state
  at the starting current.
- Detection latency is counted from the strobe of the first voltage sample after
  the step starts to the end point given under Latency.
- Peak deviation is the largest ``|v - vref|`` of the plant's output after the
  step starts. Settling is the time from the step start to the last instant at
  which the output is outside plus or minus 1% of the reference. A response that
  never leaves the band has settled at 0, and when the ideal response never
  leaves the band the design meets the settling target only if it never leaves
  it either.
- The ideal response is the double-precision charge-balance solution of the
  reference model, taking over at the design's own takeover instant with the
  true plant state, integrating the actual output voltage and keeping the same
  window (see Charge-balance model in the verification note).
