Sense front end
===============

The sense front end (``ag_sense_fe``) takes ten sample channels (the output
voltage, eight phase currents and the input voltage) and issues one verdict beat
per sample. No later unit sees a raw sample. Every channel has its own checker
(``ag_sense_chan``) with the range, stuck, missing-strobe and outlier checks. The
outlier check needs the median and MAD of a window of recent samples, which a
Hampel engine (``ag_sense_hampel``) computes in the background. The two voltage
channels have one engine each, and the eight phase currents share one engine
through a round-robin queue (``ag_sense_queue``). The summed current is formed by
``ag_sense_isum``, and the raw overcurrent check sits in the top.

A phase current ramps with its gate between strobes, by about 23 LSB a sample
during the on-time of the default plant. The current channels therefore move
their history and their confirmation by the movement the gates imply.

All ten strobes can land in the same clock, and every sample is taken. Strobes
are ignored while reset is asserted, and all state is reset asynchronously.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/sense/ag_sense_fe.sv``
     - Top, clock count, overcurrent check, instances
   * - ``rtl/sense/ag_sense_chan.sv``
     - Per-channel checks, verdict, persistence
   * - ``rtl/sense/ag_sense_hampel.sv``
     - Median, MAD and threshold of one window per clock
   * - ``rtl/sense/ag_sense_queue.sv``
     - Round-robin queue of the shared current engine
   * - ``rtl/sense/ag_sense_isum.sv``
     - Alignment and sum of the phase currents
   * - ``rtl/sense/sense.f``
     - File list in compile order

Channels
--------

.. list-table::
   :header-rows: 1

   * - Channel
     - Code
     - Range window
     - Stuck
     - Timeout
     - Hampel
     - Persistence
   * - Output voltage
     - 12 bit
     - ``v_lo`` .. ``v_hi``
     - ``stuck_v``
     - ``timeout_v``
     - ``hampel_*_v``
     - ``persist_v``
   * - Phase current (8)
     - 10 bit
     - ``i_lo`` .. ``i_hi``, codes 0 and 1023 always out
     - ``stuck_i``
     - ``timeout_i``
     - ``hampel_*_i``
     - ``persist_i``
   * - Input voltage
     - 12 bit
     - ``vin_lo`` .. ``vin_hi``
     - ``stuck_vin``
     - ``timeout_vin``
     - ``hampel_*_vin``
     - ``persist_vin``

The settings are the ``SENSE_*`` registers of the interface specification. The
output voltage's zero code is in range with the reset window (``v_lo`` = 0), so
a discharged output at a cold start is valid. A phase current sample leaves as
``amps`` = code - 427 (signed, 11 bits).

Each channel expects its strobes at least 8 clocks apart, and every timeout must
be 8 clocks or more. Both follow from the engine schedule below, and the first is
asserted in simulation. The summed current and the current balance are
specified for phase currents strobed at least twice in every switching period.

Timing
------

We count clocks from the strobe clock s, the clock in which ``*_stb_i`` is high.
The sample's timestamp ``ts`` is the value of ``now_o`` in clock s. ``now_o`` is
0 in the first clock after the internal reset ends (interface, Reset) and counts
up by one every clock, modulo 2^16.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - Verdict beat on the previous sample n-1, issued by this strobe
     - s + 2
   * - ``over_o`` pulse of a phase
     - s + 2
   * - ``isum_o`` beat
     - with every ``vout_o`` beat
   * - ``sensor_fault_o`` update after a counted beat in clock b
     - b + 1
   * - Verdict on sample n when no strobe n+1 came by clock s + T
     - s + T + 2

With the nominal spacing of 8 clocks a sample leaves 10 clocks after its own
strobe. ``switching_i`` and ``carry_i`` are sampled in the strobe clock for the
stuck check, and in the clock of the count for the persistence. The other
settings and ``oc_limit_i`` are read in clock s + 1.

Verdict
-------

The verdict on sample n is issued when sample n+1 arrives, or at the timeout of
n+1. The beat carries the code (or ``amps``), the timestamp of sample n and four
reason bits. ``ok`` is high exactly when no reason bit is set.

.. list-table::
   :header-rows: 1

   * - Reason
     - Set when
   * - ``range``
     - sample n is outside its range window, or is a current end code
   * - ``stuck``
     - sample n was judged stuck (see below)
   * - ``missing``
     - the verdict was issued by the timeout of n+1
   * - ``outlier``
     - sample n failed the Hampel test and n+1 did not confirm it

Range and stuck checks
----------------------

The range check is inclusive at both ends: a code is in range when
lo <= code <= hi, and a current code must also differ from 0 and 1023.

The stuck check keeps a run count per channel. A sample whose code equals the
previous sample's code adds one to the count (saturating at 65535). A sample with
a different code sets it to 0, and so does any sample taken while ``switching_i``
is low or, on a phase current, while the phase is out of ``carry_i``. The sample
is stuck when ``stuck_*`` is non-zero and the count after it is at least
``stuck_*``. With ``stuck_*`` = N, the N+1-th equal code in a row while switching
(and carried) is therefore the first stuck sample.

Missing strobe
--------------

A timeout of T = ``timeout_*`` clocks falls in clock s + T when sample n was
strobed in clock s and no strobe came in clocks s+1 to s+T. A strobe in clock
s + T is in time. While the strobe stays away, further timeouts fall every T
clocks (s + 2T, s + 3T and so on). The first timeout issues the verdict on n with
``missing`` set. Each further timeout issues no beat, but counts as one suspect
sample for the persistence count, as if a beat had been issued in clock s + kT + 2.
After reset the channel behaves as if a strobe had come in the clock before the
first clock whose strobe is taken, with no sample pending. T = 0 switches the
check off.

Expected movement
-----------------

Each phase p integrates the slope its gate implies, S(t) = sum of m(u) over the
clocks u < t since reset, in Q6.12 current LSB. The slope m(u) is 0 unless
``switching_i`` and ``carry_i[p]`` are both high in clock u. Otherwise it is
+``slope_up`` when ``gate_i[p].high``, and -``slope_down`` when not, which also
covers the dead time. The expected movement
of sample n, strobed in clock s(n), is

  E(n) = floor(S(s(n)) / 4096) - floor(S(s(n-1)) / 4096),

taken modulo 2^14 as a signed number and clamped to -2048 .. 2047. For the first
sample after reset, S(s(n-1)) counts as 0. The voltage channels have E = 0. The
summed current moves the phase samples by the same integral.

We track the movement instead of widening the tolerance, because a tolerance that
lets a 23 LSB ramp step through also lets most outlier pairs confirm each other.
Without it, the ripple of the default plant at 1 MHz left 4% of the phase samples
suspect and the sum invalid in 16% of the voltage beats.

Hampel test
-----------

The window of sample n holds the 7 samples before it on the same channel, n-7 to
n-1, suspect or not. A voltage entry is the raw code. A current entry is the code
plus a bias of 1024, and every time a sample enters, each older entry is moved by
that sample's E and clamped to 0 .. 4095, so the window always stands at the time
of its newest sample. With the window sorted,

- the median is the 4th smallest entry,
- the MAD is the 4th smallest of the 7 absolute deviations from that median,
- the threshold is k x max(MAD, ``hampel_floor_*``), with k = ``hampel_k_*`` in Q4.4.

Sample n fails when ``16 |x(n) + B - (median + E(n))| > k max(MAD, floor)``, with
B = 1024 for a current and 0 for a voltage. The comparison is made in integers,
so no division is needed. Until 7 samples have been taken since reset the test is
off and every sample passes it.

Confirmation
------------

A real step looks like an outlier for its first sample, so the verdict on a
sample that failed the Hampel test waits for the next one. With ``d(n)`` the
signed distance of sample n from its window, ``d(n) = x(n) + B - (median +
E(n))`` as in the Hampel test, the step ``s = x(n+1) - x(n) - E(n+1)`` and
the distance of n+1 from the same window,
``c(n+1) = x(n+1) + B - (median + E(n) + E(n+1))``, sample n+1 confirms sample
n when all of these hold:

- n+1 is in range (as defined above),
- c(n+1) and d(n) are both positive or both negative, and
  ``2 |c(n+1)| >= |d(n)|``,
- ``|s| <= hampel_tol_*``, or s and d(n) are both positive or both negative
  and ``|s| <= hampel_tol_* + |d(n)|``.

A sample that failed the Hampel test is an outlier only when n+1 does not
confirm it. Two random outliers in a row rarely agree within that reach, so a
pair of outliers leaves as two suspect samples. The sample after a step is
itself tested against a window that still holds the old level, so it fails too
and is confirmed by the next one, until the median has moved.

The second condition keeps a sample that is back at the old level from
confirming an outlier smaller than the tolerance. Without it the second
outlier of a pair of 12 to 24 LSB was confirmed by the sample after the pair,
and the two deviating samples tripped the detector's low threshold. A real
step keeps n+1 out at about the distance of n, so it is confirmed as before.

The reach lets a step go on growing in its own direction by up to its own
size. A load step on the output voltage keeps moving after its first sample,
because the load edge spans several samples and the capacitor droops behind
it. Above about 160 A on the default plant that movement is more than
the tolerance from one sample to the next, and with the tolerance alone the
first samples of a large step were left suspect and the trip came several
samples late.

The movement is only as good as the slopes and the gate feed. With the default
plant's ripple and 2 LSB rms noise, true slopes 25% above the programmed ones
leave no suspect sample, and 50% above leave 0.5% of the phase samples suspect.
A sensor that delays its code by d clocks leaves up to
d x (``slope_up`` + ``slope_down``) at a ramp corner, about 10 LSB for d = 3 on
the default plant, against a reset threshold of 12 LSB.

Persistence and sensor fault
----------------------------

Each channel counts suspect samples in a row, saturating at 255. A beat with
``ok`` low and each further timeout add one, and a beat with ``ok`` high sets the
count to 0. The channel's ``sensor_fault_o`` bit is high while ``persist_*`` is
non-zero and the count is at least ``persist_*``, so the fault drops with the
first valid beat. ``persist_*`` = 0 switches the fault off. A voltage channel
that never strobes after reset raises its fault after ``persist_*`` timeouts.

A phase current is counted only while its phase is carried and the phases
switch. For phase p, in every clock:

- with ``carry_i[p]`` low, the count is set to 0,
- with ``carry_i[p]`` high and ``switching_i`` low, a valid beat still sets the
  count to 0, but suspect beats and timeouts leave it unchanged,
- with both high, the count runs as above.

An idle phase reads a flat code near zero current, or is not strobed at all,
and it must be able to rejoin the sum (after an add, a fast add or a rotation)
without a fault that the protection supervisor would take as live in the clock
it joins. The verdicts themselves are unchanged, so an idle phase's samples are
still flagged for range, missing strobes and outliers. A carried phase keeps its
fault when switching stops, so a saturated sensor still shows under a kill.

Overcurrent
-----------

The overcurrent check works on raw samples, before the outlier verdict. A phase
sample is over when its code is above ``oc_limit_i`` or equals 1023. ``over_o[p]``
pulses for one clock in s + 2 when the sample strobed in s and the previous sample
of phase p are both over, so one outlier never trips it. There is no time limit
between the two samples. The latency of 2 clocks is fixed, because the
protection supervisor judges blanking at the strobe by delaying ``blank_i`` by
the same amount.

Summed current
--------------

``isum_o`` beats in the same clock as every ``vout_o`` beat and carries that
voltage sample's timestamp. Each phase sample is moved to the voltage strobe by
the movement its gate implied over the clocks between the two strobes. We take
that movement from the slope integral S_p of the expected movement, so a gate
that changed between the strobes is followed exactly and never extrapolated
from the present slope.

S_p is latched twice. With a phase sample strobed in clock s_p, the value
S_p(s_p) (the sum of m(u) over the clocks u < s_p) travels with the sample and
is kept with it when its beat is valid. With the voltage sample strobed in clock
s_v, S_p(s_v) is latched for all eight phases in the strobe clock. S_p is held in
26 bits (Q14.12 current LSB) and wraps.

For the beat in clock b:

- the phase sample of phase p is the latest ``iph_o[p]`` beat with ``ok`` high
  issued in clock b - 6 or earlier,
- ``carry_i`` and ``isum_age`` are taken in clock b - 5,
- the age is a = ts(vout) - ts(phase sample) in clocks, signed,
- the movement is D = S_p(s_v) - S_p(s_p), taken modulo 2^26 as a signed
  number (-2^25 .. 2^25 - 1, Q14.12),
- the advanced value is amps + floor((D + 2048) / 4096), which rounds to nearest
  with halves upward, clamped to -2048 .. 2047,
- ``amps`` of the beat is the sum of the advanced values of the phases in
  ``carry_i`` that have a valid sample since reset.

The movement counts only the clocks in which the phase was carried and the
phases switched, because m(u) is 0 otherwise. A phase strobed after the voltage
sample has a negative age and is moved back by the same rule. The wrap is never
reached for a valid sum, because an age within ``isum_age`` (at most 255 clocks)
at slopes below 32 LSB per clock keeps ``|D|`` below 2^25.

``ok`` is high unless a phase in ``carry_i`` has no valid sample since reset, or
its age a is above ``isum_age``. A suspect phase sample alone does not drop
``ok``, because the previous valid sample keeps being advanced. A phase with no
valid sample adds 0. ``amps`` is only meaningful while ``ok`` is high. With an
empty ``carry_i`` the sum is 0 and ``ok`` is high.

With strobes every 8 clocks the age of a phase sample is about 5 to 13 clocks, so
the reset ``isum_age`` of 24 clocks rides through one suspect sample per phase and
drops ``ok`` on the second in a row.

The integral follows each phase sample through the channel's strobe, pending and
verdict stages, and the voltage strobe's integral is read four clocks before the
verdict, while the next voltage strobe cannot yet have landed. In simulation the
same stages carry the timestamps, and their match with ``iph_o[p].ts`` and the
voltage timestamp is asserted.

Engine schedule
---------------

An engine job starts when a sample n-1 enters its channel's window, and it
computes the median and threshold that sample n will be tested with. The test
itself is made at the verdict on n. The result lands in one of two slots per
channel, chosen by sample parity, because the result for n+1 can arrive before
the verdict on n has read the result for n.

The engine takes one job per clock and has a latency of 6 clocks from grant to a
readable slot. The voltage engines start in clock s + 2. The current queue holds
one request bit per phase and grants the first pending phase after the last
grant, so a request waits at most 7 clocks even when all eight phases strobe in
the same clock. The slot for sample n is therefore readable by clock s + 15 after
the strobe of n-1, before both the earliest verdict on n (s + 17) and the earliest
timeout verdict (s + T + 9 with T >= 8). The checker asserts that the slot is
ready when the verdict reads it, and the queue asserts that a phase never queues
a second job while its first is waiting.

Verification
------------

The unit testbench (``dv/unit/sense``) drives all ten channels and compares every
output, every clock, with a C model written from this note. Each test also checks
its own intent (for example, that every injected outlier leaves as an outlier).
While switching, the phase currents ripple as the gates drive them, with the
default plant's slopes unless a test says otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sense_noise``
     - 2 LSB rms noise on every channel, no suspect sample expected
   * - ``sense_outliers``
     - single outliers at 1 per 1,000 samples
   * - ``sense_pairs``
     - outliers in pairs that must not confirm each other (the second on the
       other side, or beyond the first one's reach)
   * - ``sense_stuck``
     - held codes with and without switching
   * - ``sense_missing``
     - strobes stopped for several timeouts, verdict at the timeout
   * - ``sense_saturated``
     - current codes at 0, 1023 and above the OC limit, switching from half way
       (no fault before it)
   * - ``sense_idle``
     - phases out of the sum at an end code, at a flat code and without strobes,
       then carried again, with no sensor fault and no stuck verdict
   * - ``sense_allten``
     - all ten strobes in one clock
   * - ``sense_unaligned``
     - current strobes at random offsets and spacings, phases 3 and 7 shed for a while
   * - ``sense_cold``, ``sense_cold_noise``
     - output voltage at code 0, without and with noise
   * - ``sense_step``
     - real steps, which must leave valid
   * - ``sense_wander``
     - random walks with outliers, which exercise the median, MAD and tolerance
   * - ``sense_align``
     - current ramps, sum within 8 LSB (1 LSB a phase) of the true current at the
       voltage strobe wherever no gate changed over the ages
   * - ``sense_ripple``
     - ripple of the default plant, no suspect sample and the sum always valid
   * - ``sense_ripple_slope``
     - the same with true slopes 25% above the programmed ones
   * - ``sense_reset``
     - reset in mid-run with strobes running
