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

W is read in the clock of each valid sample and applies from the next valid
sample on, because the sums over the older samples need up to six clocks to
follow a new W. A change of ``TDET_RELEASE.WINDOW`` therefore reaches the
window, ``win_ok`` and the slope test one valid sample later. Before the first
valid sample after reset the window takes W in every clock.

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

While the reference moves, the loop lags it, and the lag reads as a deviation
that no load change caused. How the lag grows and shrinks depends on the loop.
On the default plant at the largest ``VREF_SLEW`` the output stands for about
20 samples while the lag grows at the slew, and the lag reaches about 70 LSB.
The detector therefore follows the reference. It starts following on a valid
sample whose ``vref`` differs from that of the previous valid sample, and stops
once ``TDET_RELEASE.COUNT`` consecutive valid samples have met a still
reference with ``|dev| <= TDET_RELEASE.BAND``. A sample outside the band
restarts that count, and a moving reference starts following again.

While it follows, the rules above judge each sample of the pair by its distance
from the output's course, ``course - code`` in place of ``dev``, and the low
threshold needs neither ``win_ok`` nor the slope test. The course is the line
through the mean codes of two groups of valid samples, the four before the
first sample of the pair (sum ``A``) and the four before those (sum ``B``). The groups are taken one sample
period apart whatever the gaps between their strobes, and the line is extended
to both samples of the pair, rounded down::

  course_first  = floor((13 A - 5 B) / 32)
  course_second = floor((15 A - 7 B) / 32)

The codes enter a history of their own on every valid sample. The first valid
sample after reset fills the whole history.

The inductor currents keep the output's course smooth, so the lag's growth and
the starts and ends of a ramp leave the samples close to it, while a load step
leaves it at once by its ESR jump (24 LSB for 40 A on the default plant) and
then by its capacitor slope. The course holds no reference, so the step of the
reference to the pre-bias level when ``run_i`` rises, after a disable or a
hiccup as at any other start, reads as no distance either. With independent
noise of s rms on every sample, the distances of the pair have about 1.3 s and
1.4 s rms. On the default plant with 1.5 LSB rms of noise, ramps of 100 mV at
2 to 65.5 mV/us and soft starts at 5 to 30 mV/us kept every pair within 8 LSB
of the course, while 40 A steps either way at a quarter to three quarters of a
30 or 65.5 mV/us ramp, up or down, stood 19 LSB or more from it on the pair of
their first two samples.

``dir_up`` is high for a droop (a step up of the load). ``trip_ts`` is the strobe
time of the first sample of the pair. After a trip the detector is disarmed. It
re-arms on a false trip (below), or once ``TDET_RELEASE.COUNT`` consecutive
valid samples after the trip sample have had ``|dev| <= TDET_RELEASE.BAND``. A
valid sample outside the band restarts that count, and suspect samples neither
count nor restart it, so a COUNT of zero re-arms on the first sample inside the
band. The detector starts armed after reset and whenever ``run_i`` rises.
``dir_up``, ``trip_ts``, ``i_base`` and ``di_cur`` keep the values of the last
trip on the other beats.

A single outlier cannot trip the detector, because a trip needs two valid
deviating samples and the sense front end's confirmation rule passes at most
one sample of an outlier pair.

False trip
~~~~~~~~~~

A pair of equal outliers moves ``v`` alone, as the ESR jump at a real step's
edge does, so the pair itself cannot tell the two apart. The next valid sample
can. A real step keeps its deviation, because the ESR jump stays while the
current is unchanged and the capacitor adds to it, while the output under an
outlier pair never moved. The trip is not delayed for this check.

The pre-trip level ``dev_base`` is the mean of the deviations of the four valid
samples before the first sample of the pair, rounded down. The deviations enter
a history of their own on every valid sample, zero after reset, so
``dev_base`` is formed exactly as ``i_base`` is from the observer's history.

After a trip that starts a fit (Capacitor estimate) the detector checks the
next beat. Both quantities of the check are taken as they stand for a droop
and negated for a rise, so that they count positive in the trip's direction:

- the pair's jump ``J2``, the sum of the deviations of its two samples less
  ``2 dev_base``, which is twice the jump of the pair's mean,
- the checked sample's gap ``g = dev - dev_base``.

``false_trip`` is high on that beat when it is a valid sample and::

  J2 >= 4 TDET_FALSE.BAND
  -floor(J2 / 2) <= g <= floor(J2 / 4)

A real step keeps its pair's deviation, so its checked sample lies at least the
pair's mean jump out, while the checked sample of an outlier pair lies at the
pre-trip level with the noise of one sample. Toward the trip the limit lies
half way between the two. Against the trip no step can take the checked
sample, so the whole jump is allowed there. Both limits grow with the pair, and
a pair of 56 LSB leaves its checked sample 28 LSB toward the trip and 56 LSB
against it.

The condition on the jump keeps a deviation that creeps over
``TDET_THRESH.HIGH`` from counting as a false trip. Its pair lies next to the
pre-trip level, and the sample after it lies farther out than the pair. This
happens after a step whose capacitor slope stays below ``TDET_SLOPE.MIN``, for
example 25 A on one phase.

A trip that judged its pair against the output's course (Trip) is checked
against the course too. The distances of its pair from the course then take
the place of the deviations, with a level of zero, and ``g`` is the checked
sample's distance from the course extended to it,
``floor((17 A - 9 B) / 32)`` with the sums ``A`` and ``B`` of that pair. While
the lag grows at the slew, the checked sample's deviation lies 4.5 sample
periods of that growth from ``dev_base`` (about 14 LSB at the largest
``VREF_SLEW``), so against ``dev_base`` an outlier pair in a fast ramp would be
left to the plausibility check.

When the next beat is suspect no check is made, because the next valid sample
would be strobed after the provisional override has reached the gates. A BAND of
zero switches the check off. At the nominal spacing the checked sample is
strobed 16 clocks after the first sample of the pair, before the provisional
override takes the gates at about clock 24, so the override cannot pull a real
step back toward the band. Its beat leaves the detector at clock 29.

On a false trip the detector

- re-arms at once. The pair that ends at the checked sample does not trip.
  The next trip starts a fit and disarms it as usual, even
  while the false trip's event is still open, and the sequencer takes it
  (False trip, under Event sequencer). While that event is open, a pair
  against the false trip's direction is a trip only when its ``di_cur``,
  taken before saturation, lies beyond ``TDET_SECOND.STEP`` in the pair's own
  direction. The false trip's provisional and its removal move the output
  that way with no load change, by about the low threshold on the default
  plant, and the observer takes their current out of ``i_load``. A pair that
  this test turns down leaves the detector armed,
- takes the pair out of the slope window. At the next valid sample both codes
  of the pair are replaced by the code of the checked sample, so the slope
  from the valid sample after that on is the output's own. Only the next
  valid sample's slope still sees the pair,
- takes the pair out of the history of the output's course at once, where the
  checked sample's code also replaces both codes of the pair,
- ends the running fit without ``chk``, as ``second`` does,
- holds the second-step count at zero until the next trip that starts a fit,
- gives a trip whose pair begins at the checked sample or up to four valid
  samples after it the ``i_base`` and ``dev_base`` of the false trip, because the
  history before such a pair still holds the outliers. That trip's ``di_cur``
  is taken against the same ``i_base``.

The reset BAND of 6 LSB is half of ``TDET_THRESH.LOW`` (12), so an outlier
pair that trips on LOW from a level at the reference just reaches the least
jump. A pair whose mean lands nearer ``dev_base`` than twice the band still
trips on LOW but is not checked, and is left to the plausibility check.

With noise of 2 LSB rms on every sample, ``g`` of an outlier pair has about
2.5 LSB rms on the default plant over equal pairs at 10 to 150 A
(``make test TEST=false_trip_pairs``), a little more than the 2.2 LSB that the
noise of the sample and of ``dev_base`` give. A pair whose mean jump is 12 or
13 LSB has a limit of 6 LSB toward the trip, which its checked sample then
passes in about 0.5% of cases. At 14 or 15 LSB the limit is 7 LSB, passed in
about 0.1%, and a larger pair is practically never missed.

The smallest real trip has both samples of its pair at least LOW from the
reference with a slope that makes the deviation grow. Its next sample lies at
least its pair's mean jump out, which is half that jump and no less than BAND
past the limit. A step of 10% of the rated current (20 A) on the default plant
trips at about 12 LSB and its next sample lies about 14 LSB out, 8 LSB or
3.2 standard deviations past the limit. A step that is nevertheless taken for a
false trip trips again on its next pair, because the detector re-arms at once.

Load-current observer
~~~~~~~~~~~~~~~~~~~~~

The observer follows the load current through the capacitor voltage ``v_c``,
which is ``v`` filtered with the time constant ESR C_eff. ``v_c`` is kept in
Q12.8 voltage LSB. On every valid sample, with ``e = 256 v - v_c``, in this
order::

  i_load = isum - floor((e inv_esr + 2^19) / 2^20)
  v_c    = v_c + floor((e a + 2^27) / 2^28),  a = min(2^28, dt inv_tau)

with ``dt`` the ticks since the previous valid sample (modulo 2^16) and ``inv_esr``,
``inv_tau`` the plant terms (Plant terms, below). ``inv_tau`` is the value the
detector sees at the sample. ``inv_esr`` is the value it saw at the previous
valid sample, and zero before the first one, because ``v / ESR`` and
``v_c / ESR`` are formed apart and must meet with the same factor. ``i_load``
saturates to 15 bits. The first valid sample after reset or after ``run_i``
rises sets ``v_c = 256 v`` instead, so its ``i_load`` is ``isum``. On a valid sample whose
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

The observer's ``i_load`` leaves on every valid beat of ``tdet_t``. It has no
register or capture field of its own, but the capture holds every input it
depends on (the voltage code, its valid bit, the aligned summed current and its
valid bit, and the strobe timestamp of every beat). A test can therefore
recompute ``i_load`` exactly from a capture with the rules above and the
programmed ESR and C_eff, and compare it with the plant's load current at each
timestamp. The recomputation must start at a beat where ``v_c`` is set, which is
the first valid beat after reset or after ``run_i`` rises, or it must run long
enough (about five ESR C_eff, 500 ticks on the default plant) for the start
value to decay.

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
and ``t - trip_ts`` in the end rule below. A fit spans at most 32 W clocks, so
none of them wraps.

The fit starts after the trip and takes every valid sample with a valid sum
from the first valid sample after the trip sample on. That sample is at least
16 clocks after the step, where the load edge of the tests has ended. Once 2 W
samples are in, with ``N`` and ``D`` formed over their timestamps and ``z`` as
above, ::

  di_cap = floor(-N / (256 D) + 1/2) - i_base,

where the rounded quotient saturates to 16 bits and ``di_cap`` to 15 bits. A
later sample with ``t - trip_ts`` above 32 W ends the fit without ``chk``.
Every W of a fit, in 2 W, in 32 W and at its W-th sample (Plausibility), is the
W in force at the trip sample that starts it, so a W written during a fit
applies from the next fit.

The fit takes 2 W samples because the voltage noise sets the spread of
``di_cap``. With 2 LSB rms of noise and samples 8 clocks apart, W samples give
about 6.4 A rms on the default plant and 2 W samples about 2.3 A. At 6.4 A a
clean step of 30 to 45 A fell back on plausibility about once in a hundred
steps, because the margin there is about 17 A. The longer fit brings its
``chk`` six samples later, about 165 clocks after the step.

A trip starts a new fit when ``event_open_i`` was low in the clock of its input
beat, and a second step (``second``, below) ends the fit. Both drop a ``chk``
not yet issued, including one that falls on the trip beat or on the ``second``
beat itself, so ``chk`` never shares a beat with ``second`` or with a trip that
starts a fit. The sequencer ignores a trip inside an open event, so such a trip
starts no fit and leaves the running fit and its ``chk`` alone. A fit always
uses the ``trip_ts`` and ``i_base`` of the trip that started it, also after a
later trip has replaced the values that the beats carry.

``chk`` is high on the third valid sample after the last sample of the fit,
together with ``di_cap`` and ``plaus_fault``. ``di_cap`` is zero on other beats.

Plausibility
~~~~~~~~~~~~

With ``chk`` the detector compares the capacitor estimate with the observer
over the first two samples of the fit. With ``i_load_1`` and ``i_load_2`` the
observer's ``i_load`` of those two samples and ``i_base`` the baseline of the
trip that started the fit, ::

  di_fit = floor((i_load_1 + i_load_2) / 2) - i_base,

saturated to 15 bits, and ``plaus_fault`` is high with ``chk`` when::

  |di_cap - di_fit| > TDET_PLAUS.ABS + floor(TDET_PLAUS.REL max(|di_cap|, |di_fit|) / 256).

We compare with ``di_fit`` rather than ``di_cur``, because a pair on a load edge
that is still moving sees only part of the step. With valid sums the first two
samples of the fit follow the trip sample by one and two sample periods, where
the load edge has ended and the observer still rests mainly on the ESR jump.
With a wrong C_eff the observer drifts toward the capacitor estimate with the
time constant ESR C_eff, so the earlier these samples are, the further the two
estimates stay apart. An invalid sum moves both estimates to the same later
samples. A wrong C_eff moves ``di_cap`` more than ``di_fit`` only as long as
the summed current is still well short of the load. The provisional override
closes most of that gap within about four samples of the trip, so a C_eff five
times too large is not caught on 60 A steps up (design review, F-11).
``di_fit`` has no field of its own in ``tdet_t``.

``plaus_fault`` stays low when the second-step count that runs at the ``chk``
beat (that beat included) holds a sample of the fit. Such a fit saw two steps,
and the second one is left to ``second``. A count that was restarted before the
``chk`` beat does not hold back the fault.

A code offset that ends inside the fit, or a load that falls back during it,
moves the voltage code back in one sample by about the trip's own jump. The
override cannot do this, because it moves the current and the ESR drop follows
the current over several samples. The observer reads the jump as capacitor
current of the size of the trip's step, so on every sample that the fit takes
the detector compares the change ``d = i_load - i_load_prev`` since the
previous valid sample with the ``di_cur`` of the fit's own trip. With ::

  m = TDET_PLAUS.ABS + floor(TDET_PLAUS.REL |di_cur| / 256),

the sample is a return when::

  |d| >= m  and  |d + di_cur| <= m.

An equal outlier pair moves the code away for two samples, and the observer
reads its first jump exactly as it reads a return. The pair's jump back follows
within two valid samples, so with ``d_r`` the change of the return, a return
counts only when neither of the next two valid samples (taken by the fit or
not) has::

  |d| >= m  and  |d + d_r| <= m.

A ``chk`` that comes before both of them have passed takes the return as one.

The fit reads a return as a step of its own and misses both loads, so the
comparison above exceeds its margin. Where it does for a fit that holds a
return, the load at the end of the fit is the one before the trip, and
``di_cap`` is given as zero with ``chk``. The sequencer then lands on the
load before the event (Fallback during the override). A fit whose comparison stays
within the margin keeps its own ``di_cap``.

With 2 LSB rms of voltage noise the observer's change between two samples has
about 50 current LSB rms on the default plant, and a wrong ESR adds part of
the override's own slope. For a 20 A trip a return then needs about three
standard deviations, so we estimate that noise passes for a return on about
2% of its fits. This matters only where the fit faults for another reason,
and such a fit then lands on the load before the event instead of its own.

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

From a trip that starts a fit through the second sample of that fit, or until
the fit ends before it, the count is held at zero and no sample counts. The
count then stays held through the ``chk`` beat, or until the fit ends without
``chk``, when any of these holds, with ``h = floor(TDET_SECOND.STEP / 2)``:

- ``di_fit`` (Plausibility) differs from the ``di_cur`` of the fit's own trip
  by more than h, judged on the fit's second sample,
- the mean ``i_load`` of the fit's first two samples, ``i_base + di_fit`` with
  the ``i_base`` of the fit's own trip, differs from ``i_work_i`` by more than
  h, judged on the fit's second sample,
- the observer's ``i_load`` of the fit's W-th sample less the ``i_base`` of
  the fit's own trip differs from that ``di_cur`` by more than h, judged on
  that sample only when the count is zero after it,
- the observer's ``i_load`` lies more than h from ``i_work_i`` on the same
  side on two consecutive samples of the fit, the second of them the fit's
  third sample or later and within ``TDET_SECOND.STEP`` of ``i_work_i``,
  judged on that second sample.

The rules that take ``i_work_i`` hold only while ``event_open_i`` is high.

With a wrong ESR or C_eff the observer leaves the trip's own estimate over the
fit, and that disagreement is what the plausibility check must judge. Half the
step is used because the drift goes on up to the ``chk`` beat, about 20
samples after the trip. A wrong C_eff moves the observer away from the load as
a lowpass of the capacitor current with the time constant ESR C_eff, so the
observer passes through the band between h and the step on several samples
before it would start a count. The sequencer's working current also differs
from the observer by part of the step from the fit's first samples on, because
it corrects the trip's estimate with the programmed ESR C_eff. With the default
plant at half and at twice the programmed C_eff, 160 A to 40 A releases in TOB
reached the step from ``i_work_i`` on the fit's 7th to 10th sample, after two
to five samples inside the band. A real second step after the fit's second
sample crosses the band within the one sample that its edge can share, so it
still counts. On the true plant the fit's first samples of a 200 A step lay up
to about 200 LSB from ``i_work_i``, so a second step inside such a fit can be
left to the plausibility check.

From the sample after the last sample of the fit through the ``chk`` beat, a
count continues only when at least two of its samples are samples of the fit.
Any other count is held at zero there, and no sample counts. A real second step
inside the fit shows at once on the observer and has counted on at least two
samples of the fit unless it came on the last one. After a false trip the
observer drifts back to the load over the fit, and a count that starts on its
last sample is left to the plausibility check. After a ``chk`` with
``plaus_fault`` or a ``false_trip`` the count is held at zero until the next
trip that starts a fit, because the observer has then been found to disagree
with the plant terms or has read outliers as load.

Solver
------

The solver ``ag_cbs_solver`` is a pipeline that takes a request (``cbs_req_t``)
in any clock and gives its result (``cbs_sol_t``) exactly ``CbsLatency`` (47)
clocks later. Apart from the carrier positions it follows, it holds no state
between requests. The request, the plant terms, ``CBS_WINDOW``, ``CBS_TMAX``,
``CBS_THOLD``, ``CBS_HEADROOM``, the minimum on-time, Vin, the carrier
positions and the switching period are all sampled in the clock of the
request, so that requests in consecutive clocks may carry different plants.
Every intermediate and final result saturates to its range.

Besides the request, the solver takes these inputs from the top:

.. list-table::
   :header-rows: 1

   * - Port
     - Source
     - Use
   * - ``now_i``
     - sense front end timestamp
     - the clock of the request, against which ``origin`` and ``takeover``
       are placed
   * - ``cstart_i``
     - DPWM carrier starts, one bit a phase
     - carrier positions
   * - ``active_i``
     - active phase mask
     - phases that take part
   * - ``period_i``
     - ``DPWM_PERIOD`` as committed
     - carrier period ``T``
   * - ``dead_lh_i``
     - ``DPWM_DEAD`` low-to-high dead time as committed
     - start of each phase's high side in its carrier
   * - ``deviation_i``
     - phase manager, each phase's mean against the average
     - deviations ``b_j`` of the phase offsets

Left unconnected, these inputs take no phase into the bounds or the end
condition, and the solver behaves as with a window on the average current.

The solver also gives an early result on ``early_o``, of the same type, valid
for one clock exactly ``CbsEarlyLatency`` (24) clocks after the request. It
carries the first instants of that request as soon as they exist, so that a
first interval shorter than the full latency can be ended on time. The limit
test and the first ramp of the limited solution (Current window) are known by
then, so a limited solution's early result ends its first interval at the
window and holds there:

.. list-table::
   :header-rows: 1

   * - Field
     - Early result
   * - ``high_first``, ``radicand_neg``, ``headroom_low``, ``hold_duty``,
       ``takeover``
     - as in the full result
   * - ``t_on``, ``t_off``
     - instants rounded to ticks and cut at ``CBS_TMAX``, or zero with
       ``radicand_neg``. The first is the limited solution's first ramp when
       ``limited`` is set and the unlimited one otherwise, and the second is
       the unlimited one.
   * - ``cut``
     - one of the two was cut at its maximum
   * - ``limited``
     - the limit test of the full result, and zero with ``radicand_neg``
   * - ``t_hold``
     - ``T_HOLD_MAX`` with ``limited``, zero otherwise

The early instants have not seen the hold's length, the minimum on-time rule of
the second interval, the end condition or a level raised to one LSB (Hold
bound), so ``t_on``, ``t_off``, ``t_hold`` and ``cut`` can differ from the full
result. A raised level only lengthens the full result's first ramp. The hold of a limited early
result only keeps the phases at the window until the full result comes.
The full result of the same request always follows,
``CbsLatency - CbsEarlyLatency`` (23) clocks after the early one, and replaces
it.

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

In a free interval or a hold every phase runs on its own carrier, so the sum
also moves with the phases' ripple. The sum at the takeover differs from the
projected one by the change of the mean ripple ``r(t) = (1 / N) sum of
rip(theta_j(t))`` over the phases that take part (Carriers and phase offsets),
and the deficit at the takeover is ::

  delta_t = delta' - (r(takeover) - r(takeover - tau))   free interval or hold
  delta_t = delta'                                       high or low side

At one phase this is the phase's whole ripple, up to ``k T`` in a third of a
period. The first interval, the ramp bound, the level of a hold that is due at
once and the minimum on-time rule start from ``delta_t``. The side of the
curve, the radicands and the hold's charge terms keep ``delta'`` and ``Q'``,
which leave out the charge of that ripple, at most ``k T tau / (2 N)``. A
later re-solve takes it into account.

The difference ``takeover - ts`` is taken modulo 2^16. A takeover before the
sample counts as ``tau = 0``, and ``tau`` saturates at 1023 ticks. A re-solve
made in clock ``c`` plans its takeover at ``c + CbsLatency + 3``, the solver's
latency and the override's path through the DPWM to the gate-guard outputs.
The solver takes ``takeover`` as it comes, and it may lie before the clock of
the result.

The first solve of an event is made for the provisional override's own
takeover. Its request carries ``seg = CbsSegFree``, because the inductors run
free from the sample until the provisional starts, and ``takeover`` and
``origin`` both equal the provisional's takeover. The provisional is the head
of the result's first interval, so the result's first instant (``t_on`` of a
high-first result, ``t_off`` of a low-first one) counts from that takeover and
only sets where the first interval ends. Every later request of the event
carries the same ``origin``.

Carriers and phase offsets
~~~~~~~~~~~~~~~~~~~~~~~~~~

The solver follows each phase's carrier from the DPWM's carrier starts
(``cstart``). The DPWM raises a high side ``1 + dead_lh`` ticks after its
carrier start, with a ``dead_lh`` of 0 acting as 1 (DPWM, Latency), so the
position ``p_j`` of phase ``j`` is the number of clocks since its last carrier
start less ``1 + dead_lh``, modulo ``T``. The period ``T`` is the committed
switching period in ticks. A phase whose current is below zero at its carrier
start has its switch node high through the dead time, so its ripple runs up to
``dead_lh`` ticks earlier than this count. A phase takes part in the bounds and the end condition when it is in
the active mask and its position is below ``T``, so a phase that has had no
carrier start since it became active is left out. No phase takes part while
the background terms were made for another phase count than the request's
(Slope terms, below) or in the first clocks after a change of the period,
before ``1 / T`` has been made from it. A request that falls back to the slope
terms only because a refresh for a new input voltage has not yet reached the
background values still has its phases take part, at the accuracy of the
slope terms.
The positions, the mask, the period, the dead time and the present time
``now`` are sampled in the clock of the request. The position at an instant ``t`` is ::

  theta_j(t) = (p_j + (t - now)) mod T

with ``t - now`` taken modulo 2^16 as a signed number, so instants in the past
work as well. A phase is on its high side in the first ``D T`` ticks of its
carrier, and its ripple about its own average is, in summed-current units
(current LSB, ``N`` times the per-phase value) ::

  rip(q) = m1 q - k T / 2          for q <  D T
  rip(q) = k T / 2 - m2 (q - D T)  for q >= D T

so the peak-to-peak ripple of one phase is ``k T / N``. The phases' means
also differ, by the balance error and by what earlier overrides left. The
offset of phase ``j`` is its ripple at the origin plus the deviation of its
mean from the average of the phases, ::

  o_j = rip(theta_j(origin)) + b_j,   b_j = N A_j - (sum of A over the phases)

in summed-current units, with ``A_j`` the phase's mean over a switching
period as the phase manager measures it (Phase manager, Deviations). Both
ramps drive every phase the same way, so a phase keeps this offset against the
average until a hold begins. ``o_max`` and ``o_min`` are the largest and
smallest ``o_j`` of the phases that take part, and both are zero when none
does.

The deviations are sampled with the request like the carrier positions. The
phase manager freezes them while an event is open, so every request of an
event sees the phases as they were before its takeover. They are zero until
every active phase has a mean, and the offsets then come from the carriers
alone.

Switching curve
~~~~~~~~~~~~~~~

With ``m1 = N (Vin - Vo) / L`` and ``m2 = N Vo / L`` the state is on the
high-side-first side of the switching curve when ::

  Q' >= -delta' |delta'| / (2 m),  m = m1 if delta' >= 0, else m2,

and on the low-side-first side otherwise. The first solve and every re-solve are
the same computation, for steps up and releases alike.

High side first, with ``D = Vo / Vin``::

  P = sqrt(D (delta'^2 + 2 m1 Q')),  t_on = (delta_t + P) / m1,  t_off = P / m2

Low side first::

  P = sqrt((1 - D) (delta'^2 - 2 m2 Q')),  t_off = (P - delta_t) / m2,  t_on = P / m1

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
- neither inverse is saturated (``m`` at least 1/16 current LSB per tick).

The background values follow a refresh of the terms after 14 clocks. A request
in that gap takes them together with the ``inv_m1`` and ``inv_m2`` they were
made from, so its phases take part in the current window as at any other
clock. The set is one refresh old, which moves an instant by far less than a
tick.

Otherwise the solver falls back to ``N slope_up``, ``N slope_down``,
``duty_ff`` and its own reciprocals of ``m1`` and ``m2``. The fallback keeps the
solver correct through a change of the phase count, at the accuracy of the
slope terms.

Current window
~~~~~~~~~~~~~~

The window ``CBS_WINDOW`` (``I_MIN`` to ``I_MAX`` per phase) bounds each
phase's own current, ripple included. On a ramp the phase is the average plus
its offset, and the sampled sum is ``N`` times the average plus the mean offset
``o_mean = (1 / N) sum of o_j`` over the phases that take part. The summed
current may therefore reach ``I_hi = N I_MAX - o_max + o_mean`` on the high
side and fall to ``I_lo = N I_MIN - o_min + o_mean`` on the low side (offsets
are in summed-current units). ``o_mean`` is near zero where the carriers
interleave evenly, and at one phase it is that phase's own offset, so the
window there is ``I_MAX`` itself. A high-first solution whose peak
``i_load + P`` is above ``I_hi``, or a low-first one whose trough
``i_load - P`` is below ``I_lo``, is replaced by the current-limited solution:
a ramp to the level ``i_load + H`` (or ``i_load - H``), a hold there with
every active phase modulated at the hold duty (below), and a ramp back. The
test needs no root, because ``P > H_r`` is the same as ``R > H_r^2`` for
``H_r > 0``, where ``H_r = I_hi - i_load`` (high first) or ``i_load - I_lo``
(low first) is the ramp margin.

Ramp bound
^^^^^^^^^^

The ramp margin gives the latest end of the first ramp, in ticks from the
takeover::

  t_r = (H_r + delta_t) / m1    high first
  t_r = (H_r - delta_t) / m2    low first

Hold bound
^^^^^^^^^^

In a hold a phase's current is its level at the hold's start, minus its own
ripple there, plus its ripple as it goes on. A phase that is still on the
ramp's side of its carrier when the hold starts keeps ramping until its
carrier turns it, so ending the ramp earlier does not lower its peak unless
the hold then starts before that phase's last turn. For each phase that takes
part, with ``q_j = theta_j(takeover + t_r)``, the solver takes the carrier edge
that decides its extreme, in ticks from ``t_r``:

- high first: ``e_j = -q_j`` when ``q_j < D T`` (the last rising edge), else
  ``e_j = T - q_j`` (the next one),
- low first: ``e_j = D T - q_j`` (the last falling edge when negative, the next
  one otherwise),

and the excess of its extreme over the bound if the hold started at that edge::

  x_j = (o_j - o_max) + m1 e_j + k T    high first
  x_j = (o_min - o_j) + m2 e_j + k T    low first

A hold that starts ``u`` ticks before that edge lowers the extreme by
``(m1 + m2) u``, so the phase needs ``u_j = max(0, x_j) / (m1 + m2)``. The
phase is in bounds at ``t_r`` when ``x_j <= (m1 + m2) max(e_j, 0)``. Otherwise
it moves the hold's start to ``t_r + e_j - u_j``, which is earlier than
``t_r``. The solver takes the earliest such start over the phases, ::

  G = min(0, min over phases out of bounds of (e_j - u_j))

and the first ramp ends at ``t_r + G``. Each phase's feasible starts reach back
without a gap from its own latest start, so ``G`` is exact for the model of
this section, and the ramp bound still holds at ``t_r + G``.

The hold cannot start before the takeover. When ``t_r`` is zero or below, the
summed current is already past the ramp bound at the takeover, no earlier
start exists and ``G`` is zero. Otherwise, when ``t_r + G`` is below zero, the
hold is due at once and ``G`` becomes ``-t_r``. The first ramp then has no
length and the hold runs at the present current, ``H = -delta_t`` high first
and ``H = delta_t`` low first. This is the usual case for a re-solve made in a
hold, whose phases already run on their carriers. The hold margin is then ::

  H = H_r + m1 G    high first
  H = H_r + m2 G    low first

The first ramp ends with the sum at ``i_load + H`` (high first), but from
there every phase runs on its own carrier, so over the hold the sum stays on
average at that level less the summed ripple ``r(t_s)`` at the hold's start
``t_s = takeover + t_on``, or at the takeover when the first ramp has no
length. The level held is ::

  L = H - r(t_s)    high first
  L = H + r(t_s)    low first

At one phase ``r`` is the phase's whole ripple, up to half of ``k T`` either
way. With ``L`` the limited solution is, high first ::

  t_on   = (H + delta_t) / m1
  t_hold = (Q' - (L^2 - delta'^2) / (2 m1) - L^2 / (2 m2)) / L
  t_off  = L / m2

and low first ::

  t_off  = (H - delta_t) / m2
  t_hold = (-Q' - (L^2 - delta'^2) / (2 m2) - L^2 / (2 m1)) / L
  t_on   = L / m1

The ramps' charge is taken at ``L`` as well, which leaves
``(H^2 - L^2) / (2 m)`` of the first ramp's charge and the ripple's charge over
a part period of the hold to the re-solves. The last ramp starts from
``L + r`` at the hold's end, which the end condition takes into account.

``limited`` is set. The hold bound is applied only when ``H_r`` and ``t_r``
are both above zero.
When ``L`` is below one current LSB (the load alone, or the load with the
hold's ripple, is outside the window), ``L`` is raised to one LSB and the
first ramp is lengthened to reach it, by ``(1 - L) / m1`` high first or
``(1 - L) / m2`` low first, with ``L`` in current LSB. A hold under the load
would only drive the output toward UV (or OV after a release), so we let the
phases pass the window by the shortfall instead, ``(1 - L) / N`` a phase. That
stays within the allowance below wherever the window can carry the load with
its ripple, and where it cannot, no hold keeps a phase inside it. The hold and
the last ramp are then taken at one LSB, so the hold usually exceeds
``T_HOLD_MAX`` and is cut, and the sequencer re-solves at its end. With no phase taking part, ``G``, ``o_mean``
and ``r`` are zero, the window is the plain ``N I_MAX`` and ``N I_MIN`` and
``L`` is ``H``.

The solver's ``hold_duty`` is ``duty_ff`` in every result, the duty of a
lossless stage. The sequencer loads the DPWM with the preset duty of Handback
and settle in its place, from a register one clock behind the preset. The
held duty carries the low-to-high dead time that every pulse loses and the
conduction drop of the pre-event load, and the conduction slope moves it to
the working load, so each phase holds its level. A hold at ``duty_ff`` would
lose ``dead_lh`` ticks of every pulse and drift by that many ticks of the
high-side slope a phase in every period. For the same reason the DPWM dithers
the hold's on-time as it does the modulator's (DPWM, Override). Cut to whole
ticks, the hold would run up to one tick a period short of the preset duty.

The preset holds the level with the output at the reference. A hold starts
with the output away from it, above after a release and in the droop after a
step up, so the DPWM adds the on-time of that offset at the hold's start,
``(v - vref) T / Vin``, from the hold's first pulse on (DPWM, Hold voltage
term). The preset is still no better than its pre-event mean and the learned
slope, so the DPWM also closes a loop around the hold (DPWM, Hold loop). It keeps the summed current at its value at the start of the hold
by a trim of the on-time that is common to every phase, taken once a period
from the period's mean, and after a low interval it also takes most of the
slope it sees in the first two slots at once. A difference between the phases
is left as it is.

A hold must keep each phase's level, and the bound takes its ripple as the
steady carrier's with a high part of ``D T``. The hold's on-time is longer by
the dead time, the drops and the voltage term, which go to keeping the level
and do not widen the ripple, so the bound does not take them. A hold whose
on-time is off the one that keeps the level moves the phases instead, by a
tick's high-side slope a period for every tick. Each phase of the hold keeps
the level the bound assumes only if its pulses
lose no more than the steady carrier's. The dead-time compensation of the hold
is therefore taken from each phase's latest sample moved to its valley, and a
phase that the hold starts part-way through its on-time after a low interval
gets back the dead time of the new edge (DPWM, Dead-time compensation).

The bound takes each phase's ripple from the steady carrier and its level from
the mean the phase manager measured before the event, not from the sensed
phase currents, and the offsets of a re-solve made after a hold has started
are still those at the origin. In
a hold each phase keeps its offset at the hold's start less its ripple there,
plus its ripple as it goes on. The request does not carry the hold's start,
and offsets taken at the takeover alone leave out that first part, which is
the larger error after a ramp. A carrier position at an edge (``q_j`` within a
tick of 0 or ``D T``) or an excess within a tick's slope of the threshold can
flip a phase's test, so a check there compares with both outcomes.

A phase may pass its window by at most 1.0 A from the takeover to the
handback. This covers the
rounding of the ramp ends to ticks and the solver's accuracy, about four ticks
of one phase's high-side slope at 12 V in, 1.5 V out and 120 nH.

End condition
~~~~~~~~~~~~~

The override ends with every phase back on its own carrier. A phase's average
after the handback is its current at the end minus its ripple there, so the
summed average is the summed current at the end minus the total ripple ::

  r_end = (1 / N) sum over phases of rip(theta_j(t_end))

with ``t_end = takeover + t_on + t_hold + t_off``. The instants in ``t_end``
are those after the minimum on-time rule and the maxima but before rounding to
ticks (an instant above its maximum counts as the maximum, a negative one as
zero), so that the rounding of one instant does not move the end. The last
ramp of a limited result starts ``L + r_held`` above the load (high first) or
``L - r_held`` below it (low first), with ``r_held`` the same sum at the hold's end
``t_end - t_off`` (high first) or ``t_end - t_on`` (low first), and ``r_held``
is zero for an unlimited result. The sum therefore falls short of
``i_load + r_end`` by ``e = r_end - r_held``. The last interval is adjusted by
that shortfall: a high-first ``t_off`` becomes ``t_off - e / m2`` and a
low-first ``t_on`` becomes ``t_on + e / m1``, both from the same unrounded
instants, and is then rounded and limited. ``cut`` is set if the adjusted
instant is above its maximum. ``t_end`` is not recomputed after the
adjustment, and the little charge the adjustment moves is not balanced again.

Over the last ramp the summed average moves by ``(m1 + m2) / N`` a tick for
every phase that is on the part of its carrier that runs against the ramp
(its high part under a low-side ramp, its low part under a high-side one), and
stands still for the others. ``m2`` (or ``m1``) is that rate on average over a
period, which serves with several phases. At one phase (``N`` of one and one
phase taking part) the average stands still for the whole other part, up to
``(1 - D) T``, so the move is made exactly. With ``w`` the phase's position at
``t_end``, the move is ``-e / (m1 + m2)`` high first and ``e / (m1 + m2)`` low
first, and the end additionally crosses

- the rest of the part it stands on when ``w`` lies on the part that holds the
  average (to the next part where it moves, forward, or the last one,
  backward),
- the whole part that holds the average when the move does not fit in the
  part where ``w`` lies.

Either end of a part that holds the average gives the same average and, at
``e`` near zero, the same charge, so a tie at ``e = 0`` or at the edge of a
part may go either way. The shortfall ``e`` is at most ``k T`` at one phase
and so always fits in one part where the average moves.

``r_end`` is within half the peak-to-peak ripple of one phase either way
(about 3.8 A at one phase on the default plant) and is small with eight
interleaved phases. No per-phase trim follows the override, and the balance
loop evens the phases after it. Each phase leaves the override with its
current at the takeover plus the common change, but resumes its carrier at
another position than at the origin, so its mean moves by up to its own ripple
against the others. The deviations of the next event take this in once every
phase has a whole period after the handback.

Saturation and flags
~~~~~~~~~~~~~~~~~~~~

Each instant is rounded to the nearest tick and limited to zero and to its
maximum (``CBS_TMAX.T_ON_MAX``, ``CBS_TMAX.T_OFF_MAX``, ``CBS_THOLD.T_HOLD_MAX``).
An instant that was above its maximum after rounding sets ``cut``. The order
is the minimum on-time rule (below), the maxima, then the end condition on
the last interval. ``headroom_low`` is set when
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

- low first: ``t_off = (m1 t_on' - delta_t) / m2``,
- high first: ``t_off = max(0, m1 t_on' - delta_t) / m2``.

The rule applies to limited solutions as well, because a short ramp to the
window stretched by the gate guard leaves the same error. Their hold is kept,
and the current still ends at ``i_load`` since it is constant during the
hold. The end condition then moves the last interval as for any result, so a
low-first ``t_on`` can again be short by up to ``r_end / m1``. A minimum
on-time of zero switches the rule off.

Pipeline
~~~~~~~~

Stage ``n`` is the register written ``n`` clocks after the request. The solver
is split by stage into these files:

.. list-table::
   :header-rows: 1

   * - File
     - Stages
     - Contents
   * - ``rtl/cbs/ag_cbs_solver.sv``
     - 1
     - Request, slopes, reciprocals of ``m1`` and ``m2``, the parts below
   * - ``rtl/cbs/ag_cbs_solver_terms.sv``
     - background
     - ``m1``, ``m2``, ``k`` and ``D`` from the plant's inverse slopes
   * - ``rtl/cbs/ag_cbs_solver_carrier.sv``
     - background
     - Carrier positions and ``1 / T``
   * - ``rtl/cbs/ag_cbs_solver_state.sv``
     - 2 to 11
     - State, projection and radicands
   * - ``rtl/cbs/ag_cbs_solver_offsets.sv``
     - 2 to 9
     - Carrier phases and offsets
   * - ``rtl/cbs/ag_cbs_solver_window.sv``
     - 3 to 23
     - Ramp margins, limit test, hold bound, ``H`` and ``L``
   * - ``rtl/cbs/ag_cbs_solver_average.sv``
     - 10 to 22
     - Summed ripple at the hold's start and at the takeover
   * - ``rtl/cbs/ag_cbs_solver_sqrt.sv``
     - 12 to 17
     - Square root
   * - ``rtl/cbs/ag_cbs_solver_instants.sv``
     - 13 to 23
     - Unlimited instants
   * - ``rtl/cbs/ag_cbs_solver_hold.sv``
     - 13 to 37
     - Level raised to one LSB, hold and last ramp of the limited solution
   * - ``rtl/cbs/ag_cbs_solver_result.sv``
     - 24 to 39, 47
     - Early result, minimum on-time rule, maxima and the result
   * - ``rtl/cbs/ag_cbs_solver_end.sv``
     - 2 to 46
     - End condition
   * - ``rtl/cbs/ag_cbs_solver_crossing.sv``
     - 43 to 46
     - Ticks a one-phase end crosses
   * - ``rtl/cbs/ag_cbs_solver_mul.sv``, ``rtl/cbs/ag_cbs_solver_delay.sv``
     - any
     - Multiplier from registered part products, delay line

Products wider than about 18 by 18 bits are formed from registered part
products of their operand halves and added up in the following clock. The
widest operand of ``D delta'^2``, ``x^2 / m``, both unlimited instants, the
ramp bound in cycles and the ramp bound's fraction in the hold's average is cut
in three pieces instead, so that no part product is wider than 29 bits.
``k Q'``, ``A / L``, the two products of ``L`` and the four products of the end
condition's sums cut both operands in three pieces, which leaves nine part
products of at most 13 by 13 bits. ``delta'^2``, ``D delta'^2``, ``k Q'``,
``A / L`` and the products of ``L`` take a third clock, in which the low and
high halves of the sum are added apart and joined by the carry of the low
half. The radicands are added the same way over stages 10 and 11.

The three terms of ``Q'`` are summed in stage 5 and saturated in stage 6,
because the sum and its range test did not fit one clock. The side of the
curve is registered in stage 12, but the current window reads it straight from
the stage 11 radicands, so its own schedule is unchanged. ``s tau`` is kept as
four partial products that the subtraction for ``delta'`` adds in, and
``s tau^2`` is formed as ``s`` times ``tau^2``. The widest
product formed in one clock is the end instant times ``1 / T``, 21 by 21 bits.

The deviations enter each offset in the same add as the ripple in stage 7,
and their sum, formed in stages 3 and 4, enters the sum for ``o_mean``. That
sum is taken in stage 7 from the ripple products, beside the offsets
themselves, in carry-save form with the two halves of its last add registered
apart. Its product by ``1 / N`` is then formed from registered part products
in stages 8 and 9.

Carrier phases are kept in cycles, as fractions of ``T``, so that the modulo
of every position is the dropping of the integer part. The offsets and their
extremes are kept in current. Each phase's offset below the extreme
(``o_j - o_max`` high first, ``o_min - o_j`` low first) is taken in stage 13
and divided by ``(m1 + m2) T`` in stages 14 and 15, as its product with
``(1 - D) / (m1 T)``, which is formed from the ramp bound's ``1 / (m1 T)`` in
stages 10 and 11. The time each phase needs before its edge is then
``u_j = drop_j + rate e_j + D (1 - D)`` in cycles, with ``drop_j`` that
quotient and ``rate`` equal to ``1 - D`` high first and ``D`` low first. A
drop of more than four cycles is cut to four, which leaves the phase in
bounds.

The ripple carried to the takeover needs no product per phase. Up to a
constant, ``rip`` of a phase ``w`` cycles into its carrier is
``m1 T min(w, D) - m2 T max(w - D, 0)``, so the change over the phases is
``m1 T`` times their net high-side cycles less ``m2 T`` times their net
low-side cycles. Each phase's position at the sample is its position at the
takeover less ``tau / T`` (3 and 4), the net cycles are formed per phase (5)
and summed in carry-save form (6), and the two sums are multiplied by
``m1 T / N`` and ``m2 T / N`` (7 and 8) and subtracted (9). The window takes
``delta_t`` in stage 10 with its margins, and the first interval of the
unlimited instants in stage 12.

The summed ripple at the hold's start is formed the same way, as
``rip(w) = (m1 + m2) T min(w, D) - m2 T w - k T / 2`` summed over the phases.
Each phase's position there is its position at the takeover plus the
fractions of the ramp bound and of ``G``, less one cycle for each carry. Its
position at the takeover times ``(m1 + m2) T / N`` is formed for every phase
ahead of ``G`` (11 and 12), and with it the terms of a phase on its high part
for no, one and two carries (19). Once ``G`` is known, each phase's side and
term are chosen (20) and summed (21), and ``G``'s fraction times
``(m1 + m2) T / N`` for every phase on its high part (four shifted copies by
their count), less the same times ``n m2 T / N``, completes ``r`` (22). The ripple at the takeover, for a hold
due at once, is ready in stage 15, and ``L`` is registered in stage 23 in
place of ``H``. The sum of stage 21 is registered in carry-save form, and the
last adds of the phase sums at the takeover and of ``r`` take their upper half
for both carries, picked by the carry of the lower half, because synthesis
builds these adders as ripple chains.

The end condition forms the phase sums at ``t_end`` and at the hold's end in
stage 42 and takes their difference in carry-save form in stage 43, with
eight cycles added so that the products take it unsigned, and takes the
coefficients' eight cycles off again with the change (46). The count of
phases on each part at both instants is reduced to one signed count in stage
43, ahead of its shifted copies (44). At one
phase its coefficients are scaled by ``D`` and ``1 - D`` in stages 20 and 21,
the phase's ``min(w, D) - D w`` at both instants and the ticks across each
part of the carrier are formed in stages 43 to 45, and the ticks the end
crosses are chosen in stage 46 and added to the last interval with its change
in stage 47.

The reciprocals of ``m1``, ``m2`` and ``L`` use the shared table-seeded Newton
reciprocal (8 clocks), and ``1 / T`` comes from one that runs in the background
on the committed period. ``1 / (m T)`` is the plant's inverse slope times
``1 / T``, which keeps the ramp bound exact over many cycles. The slope ratios
of the end condition are each slope times the plant's inverse of the other
(``m2 inv_m1`` and ``m1 inv_m2``, stages 2 to 4), since only a request with
those inverses has phases that take part. The square root has its own
six-stage unit with the shared seed table and one Newton step of the inverse
square root (relative error at most 1.1e-4), because the shared 15-clock root
would delay the unlimited instants by nine clocks.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``delta``, ``vref - v``, ``tau``, ``m1``, ``m2``, the slope ``s`` of the
       running interval, ``headroom_low``, ``C_eff ESR`` in eight partial
       products, carrier positions, ``origin``, ``takeover`` and ``now``; the
       reciprocals of ``m1`` and ``m2`` start
   * - 2 and 3
     - ``C_eff (vref - v)`` (3), ``delta tau``, ``s tau`` in four partial
       products, ``tau^2``, ``C_eff ESR``, ``k``, ``delta'`` (3); each position
       in cycles,
       ``origin - now`` and ``takeover - now`` (2) and in cycles (3); ``m1 T``,
       ``m2 T`` and ``1 / (m T)`` from the plant's inverse slopes (3)
   * - 4 to 9
     - ``s tau^2`` (4), ``Q'`` summed (5) and saturated (6), ``delta'^2`` (6);
       carrier phases at the origin, the takeover and the sample (4), ripple
       products (5 and 6), sum of the deviations (3 and 4), offsets with
       their deviations and their sum (7), their extremes and their mean (8
       and 9); ripple carried to the takeover (5 to 9); ``N I_MAX - i_load``
       and ``i_load - N I_MIN`` (9)
   * - 7 to 9
     - ``k Q'`` and ``D delta'^2``
   * - 10 and 11
     - ``R_high`` and ``R_low``; reciprocals of ``m1`` and ``m2`` ready (9);
       ramp margins ``H_r`` and ``H_r + delta_t``, ``H_r - delta_t`` of both
       sides (10); ramp bound in cycles (11 and 12); ``1 / ((m1 + m2) T)``
       (10 and 11)
   * - 12 and 13
     - side of the curve, operands of the first interval, root normalization and
       seed (12); ``H_r^2`` of both sides (12); limit test, the carrier edge
       ``e_j`` of each phase at the ramp bound and its drop below the extreme
       (13); inverse slopes in fixed
       point (13), ``x^2 / m_first`` (to 15), low-side times of the minimum
       on-time rule (to 15)
   * - 14 to 19
     - rate times edge, each drop in cycles and the ramp bound in ticks
       (15), ``u_j`` (16), the
       start each phase allows (17), ``G`` in two steps (18 and 19); ``A``
       (19); root ready (17); ``P`` (18), ``x + P`` (19) and the unlimited
       instants (20 to 23)
   * - 20 to 24
     - ``m G`` and ``G T`` (20 and 21); each phase at the hold's start (20),
       the summed ripple there (21 and 22); ``H`` and the first ramp of the
       limited solution (22), a start before the takeover moved to it and the
       level held ``L`` (23); early result register (24)
   * - 24 to 37
     - ``1 / L`` (24 to 31), ``L / (2 k)`` and ``L / m_second`` (25 to 27),
       ``A / L`` (33 to 35), hold and last ramp (36 and 37)
   * - 38
     - limited or unlimited solution, ordered as high and low side, in ticks
   * - 39
     - minimum on-time rule; maxima, flags
   * - 40 to 46
     - end instant and the hold's end (40) and in cycles (41), each phase's
       part of its carrier at both (42), sums on each side of the carrier at
       the end less at the hold's end (43), terms (44 and 45), change of each
       interval and the ticks one phase crosses (46)
   * - 47
     - last interval moved, rounded and limited; result register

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
   * - ``1 / T``, ``1 / (m T)``
     - Q0.28, Q0.32
   * - ``m1 T``, ``m2 T``
     - Q16.8
   * - carrier phases, ``e_j``, ``u_j``, ``G``
     - Q0.20, signed Q2.20
   * - ``o_max``, ``o_min``, ``H_r``, ``H``
     - signed Q17.12
   * - ``1 / L``
     - Q0.30
   * - instants before rounding
     - signed Q15.4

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

The end condition makes the last interval depend on the end instant. Between
two carrier edges ``r_end`` moves with ``t_end`` at up to ``m1`` or ``m2`` per
tick at one phase, so an error ``e`` in the other instants moves the last one
by up to ``e m1 / m2`` (high first) or ``e m2 / m1`` (low first), about six
times ``e`` at 0.8 V out of 5.5 V. A check of the last interval therefore takes
``r_end`` at the end instant of the result under test (from its own ``t_on``,
``t_hold`` and ``t_off`` before the end condition), or widens its limit by that
ratio.

Event sequencer
---------------

The sequencer in ``ag_cbs`` owns each event from the trip to its record. It is a
state machine (idle, solve, run, remove, handback, settle, close). The DPWM
reports its override's progress in ``override_state_t``: the kind of the running
interval (high side, low side, hold or none), whether it is the first or the
last of the loaded sequence and how many clocks of it remain. The sequencer
adds how long the running kind has run and which loaded intervals were cut. An
event opens on a trip that it accepts and closes with exactly one record to the
event log.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/cbs/ag_cbs_seq.sv``
     - Detector terms and the connections of the parts below
   * - ``rtl/cbs/ag_cbs_seq_fsm.sv``
     - States, fallbacks, commands to the DPWM and the event record
   * - ``rtl/cbs/ag_cbs_seq_solve.sv``
     - Solver requests, result checks, trims after a provisional or an early result
   * - ``rtl/cbs/ag_cbs_seq_land.sv``
     - Next working load and its estimate, landing after a plausibility fault
   * - ``rtl/cbs/ag_cbs_seq_zero.sv``
     - Load at zero capacitor current, fitted without C_eff
   * - ``rtl/cbs/ag_cbs_seq_removal.sv``
     - Reference load of the removal, removal command
   * - ``rtl/cbs/ag_cbs_seq_progress.sv``
     - Age of the running interval and the intervals cut at their maximum
   * - ``rtl/cbs/ag_cbs_seq_trip.sv``
     - Trip estimate, input headroom, duty held from before the band was left
   * - ``rtl/cbs/ag_cbs_seq_excess.sv``
     - Current that the override has added, in ticks of the removing side
   * - ``rtl/cbs/ag_cbs_seq_load.sv``
     - Pre-event duty, duty by load, observed load mean, low-side refresh

Opening
~~~~~~~

A trip is accepted when the committed mode is TOB or TOB_ADAPTIVE, ``run_i`` is
high and either no event is open or the open event has had a ``false_trip``
beat (False trip, below).
``event_open_o`` is high from the clock after the trip beat through the clock
of the record, and low from the clock after it, unless a trip takes the event
over in the clock of its record. A trip that is not accepted is ignored. The
phase manager still sees it in the trip clock, before ``event_open_o`` rises,
and adds every enabled phase. In TOB the active set is already complete, so the
phase count under an override never changes.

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

The reason codes in ``EVT_INFO.FALLBACK`` are ``FallbackNone`` (0),
``FallbackVoltInvalid`` (1), ``FallbackSumInvalid`` (2),
``FallbackPlausibility`` (3), ``FallbackHeadroom`` (4), ``FallbackRadicand``
(5), ``FallbackProtection`` (6), ``FallbackSaturated`` (7),
``FallbackNotSettled`` (8) and ``FallbackFalseTrip`` (9).

``Vin`` is the latest valid input voltage code times 4 mV and ``Vo`` the
reference, compared one clock after they change. A kill at the trip gives the
record in the clock after the trip beat, which is the only clock in which
``event_open_o`` is high, with ``interrupted`` set and no handback.

In every case the sequencer sets the working load current from the trip
estimate less the observer's overstatement::

  g      = min(31, floor(8 inv_tau / 2^20))
  i_work = i_base + floor((256 - g) di_cur / 256)

``g`` is ``dt / (ESR C_eff)`` in Q0.8 for the eight clocks of a voltage
sample, registered from the plant terms. ``i_work`` lies between ``i_base`` and
``i_base + di_cur`` and saturates only where that sum does. It is the bound given under
Load-current observer, and we take it off in full because the trip estimates of
large steps on the default plant read 4 to 12% high, about 7% on average.
Without it the first interval of a step up overran and the re-solves of the
second part corrected the overshoot with a dip and a minimum on-time pulse (an
80 A step logged ``t_on`` 105 and ``t_off`` 595 against the ideal's 69 and
256). The record keeps the detector's own ``di_cur`` as the estimate used.
Without a fallback the sequencer requests the first solve with this ``i_work``
in the clock of the trip beat, from the trip sample. A result with
``radicand_neg`` is a fallback with ``FallbackRadicand``. Any other result is
loaded into the override.

Provisional override
~~~~~~~~~~~~~~~~~~~~

The direction alone fixes the first interval of a trip, since a step up is high
first and a release low first. In the trip-beat clock the sequencer therefore
loads a provisional override on every active phase: the high sides for
``t_on = CbsLatency + 8`` after a step up, the low sides for
``t_off = CbsLatency + 8`` after a release, with no hold and no second
interval. Its gates follow three clocks after the trip beat.

The first solve is made for the provisional's own takeover and treats the
provisional as the head of the first interval. Its request carries
``CbsSegFree`` and a takeover of the trip-beat clock plus ``OverrideLead``, plus
``DPWM_DEAD`` low-to-high after a step up, when the last low side has made way
for its high side.

The solver answers this request twice. Its early result (``early_i``) carries
the first instants ``CbsEarlyLatency`` clocks after the request, and the
full result follows ``CbsLatency`` clocks after it. Both count their first
instant ``t_first`` from the provisional's takeover, so a first interval of
the provisional's own side is given to the DPWM less what the provisional has
already run::

  first = t_first - (L - dead_lh)   (step up)
  first = t_first - L               (release)

with ``L = CbsEarlyLatency`` for the early result and ``L = CbsLatency`` for
the full one. A full result whose first interval is of the other side plans
from a state without the provisional's current, so that interval is given in
full after the clocks that take the provisional's current off::

  first = t_first + E

with ``E`` the added count of the removal (Fallback during the override),
counted four clocks ahead and truncated to ticks. The early result sets only
where the provisional's first interval ends. It is loaded with its second
instant and its hold, and the full result replaces it when it comes. A limited
early result therefore ends the provisional at the window's ramp bound and
holds from there, so that the provisional and the early result stay within the
window as the full result does. An early result of the other order or with
``radicand_neg`` is ignored, and the provisional runs on until the full result.
Only the first request of an event has its early result used.

A result whose first interval is covered already loads a first interval of
zero, so the DPWM goes straight to its hold or second interval, and the
sequencer asks for a re-solve from the next usable sample. When an early result
has already ended the first interval, the DPWM is running the second one or the
hold, and the full result's hold, or its second interval when it has no hold,
is shortened by the clocks that lie past its own first instant, so that its end
stays where the result put it. An unlimited early result whose first interval
is covered is loaded the same way, and a limited one goes straight to its
hold. The sequencer
also asks for a re-solve when the first full result's order differs from the
provisional's. When the override ends before that re-solve has been asked
for, a fresh solve opens as after a second step (Second step after the
override). The re-solves of the first interval then follow as for any
result. The kind of interval does not change when a result replaces the
provisional, so their projection counts the provisional as part of the running
interval.

At the trip the gate guards treat the provisional like any override request:

- A phase inside its minimum on-time keeps its high side until that time has
  run, so a release's first forced fall can come up to ``DPWM_MINTIME.MIN_ON``
  clocks after the takeover.
- A phase inside its minimum off-time drops its low side at once and raises its
  high side when both the minimum off-time and the dead time have run. The
  phase's current flows through the low-side diode meanwhile.
- A kill turns every gate off as usual. The sequencer aborts the provisional
  and closes the event with ``FallbackProtection`` and ``interrupted``.
- An OC cut ends the cut phase's high side in its guard, and the event falls
  back with ``FallbackProtection`` through the removal described under
  Fallback during the override.
- A ``second`` during the provisional updates ``i_work`` and the estimate used
  as usual. The first result still loads, and the re-solve of the ``second``
  follows from the next usable sample.

Every request of the event carries the provisional's takeover as its
``origin``. The solve after a second step that comes after the override
(below) has no provisional, and it and the requests after it carry its own
takeover instead.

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

The mean stops early when the output leaves ``CBS_SETTLE.BAND`` before the
trip. It then ends with the value of the first valid sample outside the band,
which still predates that sample's own update, and later samples are not
recorded until a valid sample is back inside the band. After a plain step the
pair's first sample is that sample, so nothing changes. A step whose ESR jump
lies under the threshold trips only once the droop has crept over it. On one
phase a 25 A step tripped 262 clocks after the step, when the compensator had
answered the droop for four updates and its duty stood at 2.5 times the steady
duty. Preset to that duty at the handback, the linear loop drove the phase to
its OC limit within one switching period.

Requests and results
~~~~~~~~~~~~~~~~~~~~

Every request carries the sample's code, sum and strobe time, the reference,
``i_work``, the active phase count, the running interval and ``second_half``.
``second_half`` is set while the last interval runs, and also in the first
interval of a sequence that a result loaded after a last interval had run,
because such a sequence still ends the event. A request made in clock ``c``
other than the first solve plans its takeover at ``c + CbsLatency +
OverrideLead``. Its result comes in clock
``c + CbsLatency`` and is registered onto ``override_o`` in the next clock. The
DPWM's override sequencer takes it one clock later and the gate guards'
outputs follow in the clock after that, so ``OverrideLead`` is 3.

Every request is formed from the beat in its own clock, and only from a beat
with a valid voltage sample and a valid summed current (``ok`` and
``isum_ok``). This holds at the trip, for every re-solve, at ``chk``, at a
``second``, at the end of a cut interval and for a fresh solve after a second
step, and it is asserted at the solver's request. A re-solve is projected
through one interval, so we ask for one only from a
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
that a trigger asked for is asked again from the next usable sample. The same
mark picks the early result (``early_i``) of the first request, which comes
``CbsEarlyLatency`` clocks after it. Early results of every other request are
ignored.

The high interval of a low-first result loses the low-to-high dead time at its
start, because the low sides' body diodes carry a positive phase current until
the high sides rise. The sequencer therefore lengthens the ``t_on`` of every
low-first result it loads, early results included, by ``dead_lh`` when the
trough ``i_work - m1 t_on`` is above zero, that is when ``t_on`` is below
``i_work`` times ``inv_m1``, a product registered two clocks after ``i_work``.
A negative phase current flows through the high side's body diode in the dead
time and already rises at the high-side slope, so a deeper trough needs
nothing. Without the correction the short high-side pulse that ends a step up
left the summed current about ``dead_lh m1`` below the load at the handback,
9 A on eight phases from 12 V to 1 V. A second interval that is shortened to
keep a result's end (Provisional override) is loaded without it.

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

The second part of an event begins with the last interval of a loaded
sequence, as for ``second_half``. There the state lies close to the switching
curve, and one or two LSB of noise flip the solver's rounding of a short
high-side pulse between none and the minimum on-time. In the second part the
sequencer therefore no longer re-solves on every sample of a first interval,
and a ``chk`` or a refresh asks for a re-solve only when the load mean differs
from the working load of the last request by more than 1/8 of that load. The
new ``i_work`` and estimate are taken in either case. The comparison is
registered, which is exact because the mean only changes on a usable beat.
Without this rule a ``chk`` that moved ``i_work`` by 1% during the low-side
last interval of an 80 A step up loaded a 10-clock high-side pulse, and the
overshoot that followed more than doubled ``t_off``. ``second``, the end of a
cut interval and a dropped re-solve still ask as before.

The bound must lie above the disagreement of the estimates themselves, and it
can, since a further step in the last interval is reported as ``second``. On an
80 A step up the high interval ends before ``chk``, so the last request is
usually the first solve, whose working load is the trip estimate, and the mean of eight observed
samples differs from it by that estimate's error. On the 80 A step of the
sequence test at seeds 2 to 12 the trip estimate was 1.1% low on average with
1.9% rms about that, the means lay within -1.4 and +2.3% of the load, and the
means differed from the load of the last request by 2.1% on average and by up
to 5.7%, with the load unchanged. With a bound of 1/32 five of those draws
re-solved in the last interval, four of them loaded a 10 or 11-clock high-side
pulse, and three failed the test (``t_off`` of 320 to 393 against an ideal
near 250). A bound of 1/8 lies more than eight standard deviations of that
disagreement above its mean, so only a gross estimate is corrected in the
second part.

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
the re-solve of a ``second`` or of a first result of the other order
(Provisional override) still waits, or a ``second`` comes in the settle phase,
the sequencer opens the run again:

- ``freeze_o`` rises again and a new pre-event duty is taken,
- a fresh solve is requested from the next usable sample (the ``second`` beat
  itself in the settle phase) with ``CbsSegFree``, as at a trip,
- ``trip_ts`` is kept, and after a second step the record's ``second`` bit is
  set,
- the settle count restarts, and the timeout keeps running from the trip.

This needs an event without a fallback or with ``FallbackSaturated`` only.
After any other fallback a ``second`` updates ``i_work`` and the ``second`` bit
and requests nothing. Any other trigger that finds the override ended is
dropped, and the linear loop takes the rest.

Fallback during the override
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``chk`` with ``plaus_fault``: ``FallbackPlausibility``, then the landing or
  the removal below.
- ``false_trip``: ``FallbackFalseTrip``, then the removal below (see also False
  trip, below).
- Any ``oc_cut_i`` bit: ``FallbackProtection``, then the removal below.
- A result with ``radicand_neg``: ``FallbackRadicand``, then the removal below.
- ``kill_i`` or ``run_i`` low, or a commit applied while the event is open
  (which needs ``CTRL.ENABLE`` low): the override is aborted and the event
  closes at once with ``FallbackProtection``, without a handback or a settle
  phase. This holds in every state of an open event.

These fallbacks can come after the provisional has started, a plausibility
fault above all, and the linear loop must not inherit the current that the
override added. The sequencer therefore first removes it. From each trip (and
each fresh solve after a second step) it counts, in every clock in which the
DPWM's override runs a high-side or low-side interval::

  step up:  E = m1 / m2 (high-side clocks) - (low-side clocks)
  release:  E = m2 / m1 (low-side clocks) - (high-side clocks)

with ``m1 / m2`` and ``m2 / m1`` from the plant terms (``N slope_up inv_m2``
and ``N slope_down inv_m1``, Q8.12). The hold keeps the current constant and
counts nothing. After a real step the load has moved too, and only the current
above it is surplus. So the sequencer also keeps the summed current's distance
from the observed load in the same ticks. Every usable beat sets it to
``(isum - load mean) / m2`` after a step up, or ``(load mean - isum) / m1``
after a release, with the mean of the eight usable samples before the beat,
and counts the clocks since that sample's strobe at the present rate. Between
beats it counts like ``E``.

The load mean is held at ``i_base`` whenever it lies past ``i_base`` against
the trip's direction (below it after a step up, above it after a release). The
observer reads a jump of the voltage code as capacitor current. Where a code
offset of 30 LSB ends in the middle of an event, the mean of the next eight
samples fell about 20 A below the unchanged load, and a removal taken against
it left the summed current 13 A under the load.

At the fallback the sequencer loads the low sides after a step up, or the high
sides after a release, for the smaller of the two, truncated to ticks and
saturated at 8191. It is registered two clocks after the counts it is made
from, and the load reaches the DPWM two clocks later, so the running interval
is counted four clocks ahead. The event hands back when that interval ends.
When the smaller count is zero or negative the override is aborted and the
event hands back at once.

While the removal runs, every usable beat whose distance count comes through
loads the removal again with the smaller count of that clock, until the
timeout. A count of zero or below aborts it there and the event hands back. The
removal thus ends where the beats during it put the summed current, because the
load mean at the fallback can read a few A off the load. Only a beat strobed
after the running interval began reloads it, because its clocks since the
strobe are counted at the present rate. A sample strobed under a provisional's
high side would read the provisional's current as already gone and end the
removal at once. The removal after a plausibility fault is loaded once, because
the fault has put the observer in doubt, and a wrong ESR can throw its mean far
past the load while the removal runs.

A plausibility fault says that the observer and the capacitor fit disagree.
Taken in the trip's direction, the fit is kept unless it lies more than
107 current LSB (10 A, the reset ``TDET_PLAUS.ABS``) past the load before the
event (``i_base``) against the trip. An offset of the voltage code moves the
observer alone and leaves the fit there, while a wrong programmed ESR throws
the fit past ``i_base``. A fit beyond the observed load mean is kept as well
and lands on that mean. On a slow release edge the fit can read a larger step
than the observer while the override has not yet brought the current down to
the load, and a removal, which can only undo what the override did, would then
hand back with the current still far above the load (70 A above an 87 A load
in one case). With the fit kept, the override is landed instead of removed:

- ``i_work`` becomes the fit's load ``i_base + di_cap``, held between the
  pre-trip mean and the load mean, and is the estimate used,
- a re-solve is asked for from the next usable sample after the fault's beat,
  which takes the registered ``i_work``, so that the fit's comparisons stay off
  the path of the request,
- the result starts a new first interval outside the second part, so that
  interval is re-solved on every usable sample,
- later ``chk`` beats and low-side refreshes no longer change ``i_work``, which
  follows the load at zero capacitor current instead (below).

The pre-trip mean is the load mean at the first sample of the trip's pair,
the mean of the eight usable samples before the pair, where ``i_base`` takes
four. A landing leaves the error of its target in the current at the handback,
so a fit at or past the pre-trip mean lands on that mean (``di_cap`` of zero
after a return, for example). The rejection above still compares with
``i_base``. For the bound the load mean is held at the pre-trip mean whenever
it lies past it against the trip, because after a code offset has ended the
observer reads the jump back as a load change and its mean falls past the
load.

With a wrong programmed C_eff the observer and the fit both take a share of
the capacitor current for load. With ``r`` the ratio of the programmed C_eff to
the stage's and a correct ESR, the observer reads ::

  i_load = r i_load_true + (1 - r) isum_f

once the step's own transient has passed, where ``isum_f`` is the summed current
filtered as the observer filters the voltage (``a = min(1, dt inv_tau)`` on each
usable beat, taken before the beat updates it). The two are equal only where
the filtered capacitor current is zero, and there ``isum_f`` is the load
whatever ``r`` is. The sequencer therefore keeps its own ``isum_f``, restarted
a clock after each accepted trip on the trip's working load, which keeps the
step's transient within ``(1 - r)`` times the error of that estimate. The first
24 usable beats after the trip still carry the step's own transient, so from the
25th on it fits the points ``x = isum_f - i_base`` and ``y = i_load - isum_f``
of up to 511 usable beats by least squares. They lie on ``y = -r (x - x_0)``,
so ::

  x_0 = (Sy Sxx - Sx Sxy) / (Sx Sy - n Sxy)
  1/r = (n Sxx - Sx Sx) / (Sx Sy - n Sxy)

over the sums of the points (``x`` and ``y`` saturated to 14 bits), formed once
16 points are in, rounded, and only where the denominator is above zero. The
load ``i_base + x_0`` is given only when ``x_0`` lies between the smallest and
the largest ``x`` of the fit, that is once the filtered summed current has
passed the load, because a value outside them is extrapolated from points on
one side of it, where the noise and the transient weigh most. It comes about
28 clocks after the point's beat. The ratio of a fit that gave such a load
follows a clock later in Q3.12, limited to ``1/r`` between 1/4 and 4, and is
kept until the next one or the next accepted trip.

After a landing, every usable beat after a new such load sets ``i_work`` to it
and takes ``i_work - i_base`` as the estimate used, as a refresh does. Before
the first one of the event, a usable beat that follows a usable beat whose
summed current lay within 107 current LSB (10 A) of the held load mean sets
``i_work`` to that mean instead. For a C_eff off by up to a factor of two that
mean is off by at most that distance. An outlier pair or the end of a code
offset disturbs the mean for the eight samples after it, where the summed
current does not meet it.

The solver forms its charge deficit with the programmed C_eff, so on a wrong
C_eff a landing would bring the current to the load with the output still off
the reference, the charge deficit being off by the factor ``r``. Once a fit has
given a load, every later request of the landed event therefore carries the
plant terms with ``c_gain`` replaced by ``floor(c_gain / r)`` (the product of
``c_gain`` and the ratio, truncated and saturated to 24 bits), which scales
the charge and its ESR term alike. Before that, and in every event that has
not landed, the requests carry the plant terms as they are. The scaled
``c_gain`` takes two register stages, so a new ratio applies to requests from
the second clock after it.

The sequence then ends and hands back as usual. A removal alone would hand back
with the charge the override added still on the output, about 40 mV after an
override that added 70 A for 13 samples, which the linear loop would then have
to take back. With the fit rejected, the removal follows against the observed
load, as above.

After a kept fit or a false trip, the distance count is taken against a
reference load from the fault's beat on: the landing's ``i_work``, also as it
follows the loads above, or
``i_base`` after a false trip (no load change). The counts of earlier beats are
dropped. After a false trip the override is aborted in the clock of the fault,
and in every clock of a wait of six clocks, after which the removal is loaded,
once the count from the fault's own beat has come through. A fault beat without
a valid sum leaves the added count ``E`` alone to set the removal. The timeout
still hands back at once during the wait.

Whatever ended the event, at most 5 A of the current the override added may
remain after its removal or landing, taken over the switching period that
follows it. The bound needs ``slope_up`` above zero, which any ``CBS_HEADROOM``
above zero ensures, because a trip with ``Vin - Vo`` below the headroom falls
back before an override runs. With ``CBS_HEADROOM`` 0 and a Vin reading at or
below Vo the count ``E`` stays zero, and the override is aborted with the
provisional's current still on.

During the removal ``freeze_o`` stays high, results, ``chk`` and ``false_trip``
are ignored and a ``second`` only updates ``i_work`` and the ``second`` bit. A
kill, ``run_i`` low or a commit still closes the event at once.

The timeout is the exception. It aborts the override and hands back at once,
because an override that is still running at the timeout has already run for
the programmed time and its current is mostly the load's own.

The first reason recorded in an event is the one logged, and later reasons
never replace it. Reasons that come in the same clock are taken in this order:

.. list-table::
   :header-rows: 1

   * - State
     - Order
   * - Solve, run
     - kill, ``run_i`` low or commit; timeout; ``oc_cut_i``; ``plaus_fault``;
       ``false_trip``; ``radicand_neg`` of a result
   * - Settle
     - kill, ``run_i`` low or commit; ``second``; settle count reached; timeout

So a settle count that is reached in the clock of a timeout closes the event
clean, and a kill in the clock of a timeout logs ``FallbackProtection`` with
``interrupted``.

False trip
~~~~~~~~~~

A ``false_trip`` in the solve or run state ends the event as a false trip. The
load never changed, so the sequencer

- records ``FallbackFalseTrip``,
- aborts the provisional override or the result that replaced it, and ignores
  every result still under way,
- sets ``i_work`` to the trip's ``i_base``, so the working load equals the
  load before the event and the handback presets the compensator to the
  pre-event duty, whichever way the preset moves that duty with the load,
- removes the current the override added as after any fallback (above),
- hands back and closes in the next clock, without a settle phase.

The record carries ``FallbackFalseTrip``, so the estimator ignores the event,
and its own measurement stops at the ``false_trip`` beat. A ``false_trip``
after a fallback at the trip, or in any other state, changes only which trips
the event accepts (below).

A trip of either direction that comes after the ``false_trip`` beat, while the
event is still open (its wait, its removal, the handback or the record), is
accepted at once, because a real step that follows the outliers must not wait
for their removal. In the trip-beat clock the event gives its record, and the
new event opens in the same clock as from idle, so ``event_open_o`` stays high.
The new event runs in its own direction, with its own provisional and solve,
whichever side the removal was driving:

- the new provisional override replaces what the removal still runs, and an
  abort is given instead when the new trip falls back at once,
- results of requests still under way are dropped,
- the handback's preset is left out, so the compensator stays frozen,
- the pre-event duty is the one from before the false trip, and a trip whose
  pair begins at the checked sample or up to four valid samples after it takes
  the false trip's ``i_base`` (False trip, under Detector).

Because the false trip's provisional and its removal move the output against
the false trip's direction themselves, the detector gives a trip of that
direction only where the observed load moved (False trip, under Detector).
With an equal pair of 56 LSB at 50 A and a step whose first sample comes 1 to
12 samples after the pair, a 100 A step up or a 40 A release after a pair in
its own direction reached the gates 23 clocks after its first strobe
(``make test TEST=false_trip_takeover_latency``). After a pair against it, a
40 A release took 16 to 27 clocks and a 100 A step up 24 clocks
(``make test TEST=false_trip_opposite_latency``). Each false trip logged
exactly one entry, followed by the step's own, and the same pairs without a
step logged one entry each.

The check comes one sample after the trip, so the provisional override runs
its high sides (or low sides) for at most 8 clocks before the abort reaches the
gates. On the default plant (eight phases, 12 V to 1 V) that adds at most
18 A, whose ESR drop and charge move the output by about 6 mV. The false-trip
bound is 10 mV: no false trip may take the output more than 10 mV from the
reference, ripple included.

Handback and settle
~~~~~~~~~~~~~~~~~~~

The handback follows the end of the override, its abort, or a fallback at the
trip. In its clock ``preset_o`` is high and ``freeze_o`` is low. The compensator
then restarts with its output at the preset duty and a zero error history. After
a false trip the event closes in the next clock, and the settle phase below is
left out.

The preset duty is the pre-event duty moved by the conduction slope. The DPWM
compensates the dead times per phase and per edge (DPWM and gate guard, section
Dead-time compensation), so the steady duty moves with the load only by the
conduction drop of each phase's share, a few tens of duty LSB between no load
and full load on the default plant. With ``N`` the active count, the preset
is::

  share(i, N) = (i * R[N]) >>> 16        R[N] = 65536, 32768, 21845, 16384,
                                                13107, 10923, 9362, 8192
  preset      = duty_pre + (s * (share(i_work, N_now) - share(i_base, N_pre))) >>> 8

saturated to the duty range. The shares are formed two clocks after the
sequencer's loads and counts change, and in the clock after such a change the
slope term is left out, so a handback in the clock after the trip presets the
held duty alone. ``duty_pre`` is the pre-event duty held at the
trip, ``N_pre`` the active count of the last steady sample before the event
and ``N_now`` the count in the clock before the handback, so a fast add or a
shed during the event moves the preset by the change of each phase's share
alone. ``s`` is the conduction slope in duty LSB per phase current LSB (Q0.8,
0 to 160).

The slope starts at 0 after reset, which leaves at most about 30 duty LSB of
conduction drop to the integrator on the default plant, so the first event
after a start needs nothing learned. It is learned from usable samples outside
an event whose deviation is inside ``CBS_SETTLE.BAND``, and only from loads
that hold still. While the load ramps, the loop adds the volt-seconds that move
the inductor current, which would read as a slope many times the conduction
drop. The learning keeps a candidate (a share and a duty) and the last settled
point:

- a sample whose share is 11 LSB (1 A) or more from the candidate's, or the
  first sample after ``run_i`` rises or the reference moves, starts a new
  candidate at its share and mean duty,
- a sample within 11 LSB moves the candidate's duty by 1/64 of the difference
  to the eight-sample mean duty,
- once the candidate has held for 1,024 samples (about 25 us) it is settled.
  If a settled point exists whose share differs from the candidate's by 43 LSB
  (4 A) or more, ``s`` moves by one step toward the candidate's duty, up when
  the duty lies above ``point duty + s * span`` on the side of the span and
  down when below, saturated to its range. The candidate then becomes the
  settled point, and it stays so on every further sample while it holds.

The slope is kept while ``run_i`` is low, because it depends on the plant alone.

On a false trip the load never changed. The sequencer then sets the working
load to the trip's base load, so the slope term is zero and the preset is the
pre-trip duty ``duty_pre``.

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
     - the last estimate used (``di_cur``, ``i_work - i_base`` after ``chk``,
       a refresh or a landing's move, or ``di_second``), 0 for a fallback at
       the trip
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

The provisional override counts in ``t_on`` or ``t_off`` and in ``takeover``,
so every accepted trip without a fallback at the trip logs a takeover of about
24 clocks. The removal after a fallback counts in ``t_off`` after a step up and
in ``t_on`` after a release.

The counts start in the second clock after the trip beat, the first in which
the DPWM can run the event's own command. After a take-over (False trip, above)
the DPWM still runs the false trip's removal in the trip-beat clock and the
clock after it. The false trip's record counts up to the clock before the trip
beat, and those two clocks count in neither record, so the new record holds
its own override alone and logs a takeover of about 24 in both directions, as
an event from idle does.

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
detector by clock 21. The provisional override is loaded in that clock and the
gate guards' outputs follow it 3 clocks later, by clock 24, in both directions.
After a step up every low side that is on falls then, which is the first forced
edge, so a step up takes at most 24 clocks against the requirement's 48 (three
voltage sample periods plus 24 clocks). After a release a high-side pulse that
is running keeps its minimum on-time, so the first forced fall comes by clock
24 + ``DPWM_MINTIME.MIN_ON``, 34 with the default 10. The early result follows
the provisional ``CbsEarlyLatency`` clocks later and the full result
``CbsLatency`` clocks later. Neither adds to the latency, but a first interval
shorter than ``CbsEarlyLatency`` is overrun until the early result arrives. The
record's ``takeover`` is 24 in both directions, after a take-over too.

For a step up we measure to the first low-side fall or high-side rise that the
override forces. For a release the end point is the first high-side fall it
forces or, when no phase is high, the takeover that the event log records.
``make test TEST=tob_latency`` measured 24 clocks on each of its five steps up
and a worst case of 28 clocks over its five releases. Over every step of 20% or
more in the tests ``tob_.*`` (105 steps up and 95 releases) the worst cases were
24 clocks up and 33 clocks on a release.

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
that begins with a hold has no first interval. The provisional interval that the
sequencer starts at the trip belongs to the first interval, and so does the
rest of it that the first result loads, because the override stays busy on the
same side across that load. When the first result finds its first interval
already covered, the other side follows at once and the first interval ends after
about 40 clocks. Ramp samples are taken by their strobe time (below), so such an
interval still gives two of them and the event is used.

A ``false_trip`` ends the measurement of its event. No later beat of the event
counts, and the window stays as it was.

A beat with a valid sum counts even when its voltage sample is suspect. Such a
beat carries the deviation of the last valid voltage sample, and it cannot open
or close the charge window, which need the observed load current.

Effective L
~~~~~~~~~~~

A ramp sample is a beat with a valid sum whose strobe lies inside the first
interval, at least 24 clocks after it began, and which arrives no later than 18
clocks after the first clock past the interval. The lead-in makes sure that
every phase current in the sum was sampled on the new side. A beat's sum holds
phase samples issued at least 9 clocks before the beat, which were strobed at
least 19 clocks before it, so the limit on the arrival keeps out every phase
sample strobed after the interval. The front end moves each phase sample to the
voltage strobe with the gate states in between, so the sum holds no gate state
of the next interval. We do not wait for the beat inside the interval, because
the 13 clocks of front-end and detector latency would leave a short first
interval a single ramp sample. The observed rise ``di_obs`` is the sum of the
last ramp sample less that of the first (the reverse on a low side), over
``dt`` ticks between their strobes.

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

``PEST_CTRL.RESET`` is held by the register file like a commit, from the clock
of an accepted trip beat until the event closes, and the reload follows in the
first clock after the close. The trip beat's own clock matters because the
first solve is requested there and the event opens a clock later. A reset
issued after the record cancels the update of the event that just closed, which
is then counted as ignored, so the committed values stand after every reset.
A reset before the trip beat reloads at once, and the event runs on the
committed values.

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

The window bounds each phase's own current, ripple included, on the ramps and
in the hold (Current window, above). Software therefore sets
``CBS_WINDOW.I_MAX`` at most the OC limit (``PROT_OC``) less the current a
phase gains between two samples on its high side, because OC is judged on two
consecutive samples, and ``I_MIN`` at least the sensed floor plus the same
margin. The reset values (40 A and -32 A) suit the default plant, whose OC
limit is 45 A.

A window set below the OC limit by half the ripple, as for a window on the
average, counts that ripple twice and can leave no current-limited solution.
At 5 V in, 1.5 V out and 0.5 MHz with eight phases the ripple is 17.5 A peak
to peak, and the hold bound allows a level of about 19.2 A a phase under an
``I_MAX`` of 36.2 A, and about 25.4 A under 45 A, against the 25 A a phase of
a full load. A full-load step at that point is then limited to a hold just
above the load, or to a hold at one LSB above it that passes the window.

The time maxima bound each solution. The re-solves of the first interval can
keep extending it past its maximum, because every new result starts a new count,
and the settle timeout bounds the event as a whole.

Targets
-------

The requirements score the transient path on the default plant. We score it
with the OV threshold at 1.5 times the output (``PROT_OVUV`` OV code 3000 at
1.0 V), because at the reset code of 2400 (1.2 V) the ideal response to a
release of about 160 A or more passes OV. We measure the targets as follows.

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
  reference model. It knows the true plant state, integrates the actual output
  voltage and keeps the same per-phase current window (see Charge-balance model
  in the verification note).

The ideal takes over at the trip of the detector model, never at an instant
taken from the design. The model runs on the voltage codes that the block
received, with the block's detector settings and programmed plant, and trips
by the rules under Trip. Its takeover is the clock in which the detector
would issue that trip beat. The front end gives its verdict on the pair's
second sample two clocks after the next strobe, and the detector adds three
clocks, so at the nominal spacing the takeover comes 21 clocks after the
pair's first strobe.
The block's own solve and gate latency, and any lateness of its trip against
the model's, therefore count against it.

When the model does not trip on a step within 16 samples of it, the ideal takes
over at the latest instant the latency target allows: the strobe of the first
voltage sample after the step plus three sample periods plus 24 clocks. Such
steps are small, and the requirement bounds the latency only from 20% of the
rated current up. An ideal that acts at that bound is what a conforming
controller could still do, and it needs nothing from the design. Scoring the
design against a linear-loop response instead would reward a detector that
misses small steps.

The performance run draws 200 steps, 25 in each of eight shards, with sizes
uniform from 10% to 100% of the rated current (20 A to 200 A) and the
directions alternating. A step meets the target when its peak is within 1.15
times the ideal's and its settling within 1.5 times the ideal's. At least 190
of the 200 must meet both, so the shards are allowed 2, 2, 1, 1, 1, 1, 1 and 1
misses, 10 in all.
