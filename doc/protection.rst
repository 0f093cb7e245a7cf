Protection supervisor
=====================

``ag_prot`` watches the phase currents, the output voltage, the sensor health
flags and the gate-driver fault bits, and owns the one signal that turns every
gate off, ``kill_o``. It runs every clock and is a single pipeline stage: every
input except ``blank_i`` is judged in the clock it arrives, and every output is
a register, so each response appears in the clock after its cause.

We keep two kinds of overcurrent action apart. The cycle-by-cycle cut ends one
phase's high side for the rest of that phase's switching cycle and is part of
normal operation. A fault is rarer: it kills all gates and then either hiccups
or latches, as programmed per class.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_i``
     - in
     - Committed ``PROT_*`` registers (``cfg_prot_t``). The OC limit field is
       used by the sense front end, not here.
   * - ``enable_i``
     - in
     - ``CTRL.ENABLE``. Nothing is detected while it is low.
   * - ``clear_i``
     - in
     - One-clock pulse from a ``FAULT_CLEAR`` write.
   * - ``vout_i``
     - in
     - Output voltage verdicts. Only beats with ``ok`` high are judged.
   * - ``over_i[p]``
     - in
     - One-clock pulse from the sense front end: two consecutive raw samples of
       phase p over the OC limit, the top code counting as over.
   * - ``blank_i[p]``, ``cstart_i[p]``
     - in
     - Leading-edge blanking level and carrier-start pulse from the DPWM.
   * - ``carry_i``
     - in
     - Phases in the current sum. OC and phase sensor faults are judged only
       for these phases.
   * - ``sensor_fault_i``
     - in
     - Persistent suspect levels of Vout, Vin and each phase current.
   * - ``drv_fault_i``
     - in
     - Driver fault bits after the two-flop synchronizer in the top.
   * - ``pgood_i``
     - in
     - Power good from the reference sequencer. UV is judged only while it is
       high.
   * - ``kill_o``
     - out
     - All gates off.
   * - ``oc_cut_o[p]``
     - out
     - Ends phase p's high side until its next carrier start.
   * - ``oc_event_o[p]``
     - out
     - One-clock pulse in the first clock of every cut.
   * - ``restart_o``
     - out
     - One-clock pulse that makes the sequencer redo its soft start.
   * - ``status_o``
     - out
     - ``fault_status_t``, read through ``FAULT_STATUS`` and ``FAULT_FIRST``.
   * - ``fault_new_o``
     - out
     - One-clock pulse with every new fault.

Cycle-by-cycle overcurrent
--------------------------

An ``over_i[p]`` pulse starts a cut on phase p when all of these hold in its
clock:

* ``enable_i`` is high and ``kill_o`` is low,
* phase p is in ``carry_i``,
* ``blank_i[p]`` was low 2 clocks earlier,
* phase p has no cut yet, or ``cstart_i[p]`` is high in the same clock.

The sense front end issues ``over_i`` exactly 2 clocks after the strobe of the
sample that completes the pair, so the blanking test looks at the strobe clock.
We keep a 2-clock delay of ``blank_i`` for it. A sample strobed inside blanking
therefore never cuts, even when blanking has ended by the time its pulse
arrives, and a sample strobed before a new high-side pulse still cuts although
that pulse is blanked when ``over_i`` comes.

``oc_cut_o[p]`` and ``oc_event_o[p]`` rise in the next clock. The cut stays
until the clock after ``cstart_i[p]``. A pulse that coincides with the carrier
start cuts the new cycle too, because a current that is still over the limit
at the valley must not get a fresh high-side pulse. That new cut gives a new
``oc_event_o`` pulse while ``oc_cut_o`` stays high. Cuts are cleared in the
clock after ``kill_o`` rises, after ``enable_i`` falls or after the phase leaves
``carry_i``.

Escalation counts, per phase, the run of consecutive switching cycles that
contain a cut, the present cycle included. A carrier start ends the run when
the cycle that just finished had no cut. The fault is raised at the cut start
that makes the run reach ``PROT_OC`` escalation (``OC_ESCALATE``), so with the
reset value of 8 it fires on the eighth consecutive cut cycle, in the clock
after that cycle's first over pulse. An escalation of 0 behaves as 1, so the
fault can never be switched off. The run counter saturates at 255 and is
cleared while ``kill_o`` is high, while ``enable_i`` is low and while the phase
is not carried.

An output short during soft start (the case of a current sensor stuck at its
top code) is therefore cut in every cycle from the second saturated sample on,
and killed after ``OC_ESCALATE`` cycles at most.

Fault classes
-------------

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Detected in a clock with ``enable_i`` high when
   * - OC
     - 0
     - a cut start completes an escalation run (see above)
   * - OV
     - 1
     - a valid ``vout_i`` beat has ``code > OV`` and so had the previous beat
   * - UV
     - 2
     - a valid ``vout_i`` beat has ``code < UV`` and so had the previous beat,
       with ``pgood_i`` high in the clocks of both
   * - Sensor
     - 3
     - ``sensor_fault_i.vout`` or ``.vin`` is high, or ``.iph[p]`` is high for a
       phase p in ``carry_i``
   * - Driver
     - 4
     - any bit of ``drv_fault_i`` is high

OV and UV are judged on pairs, as the detector's trip is. Both beats must have
``ok`` high, so a suspect beat between two samples past the code breaks the
pair, and that includes the verdict that a missing strobe issues at the
timeout. A valid beat inside the code and a clock with ``enable_i`` low break it
too. A single valid sample past the code is not enough, because the sense front
end's confirmation passes the first sample of an outlier pair of equal size as
valid (Sense front end, section Confirmation) and only the second as suspect.
Once the output stays past the code, every further valid beat is detected.

Sensor and driver faults are levels and are seen in every clock in which they
are high. OC cannot be detected while ``kill_o`` is high, since no cut starts
then.

A phase's sensor fault is judged only while the phase is in ``carry_i``, from
the clock in which it joins. The sense front end holds the count of a phase out
of ``carry_i`` at zero (Sense front end, section Persistence and sensor fault),
so a phase that rejoins brings no stale fault with it.

Kill bounds
-----------

The bounds below count clocks from clock 0, which is the clock that holds the
triggering strobe, or the clock in which the input rises. They include the
sense front end's latency, the synchronizer, our own register and the DPWM's
registered gate outputs. We count the DPWM as it is specified to act on
``kill_o``: low sides fall in the clock after ``kill_o`` rises, and a high side
falls once its pulse has lasted the minimum on-time. A high-side pulse that
started just before ``kill_o`` can therefore run for ``MIN_ON`` clocks
(``DPWM_MINTIME``, 10 after reset), and that is the last column.

.. list-table::
   :header-rows: 1

   * - Class
     - Clock 0
     - ``kill_o`` high from
     - Low sides off from
     - All gates off from
     - With reset values
   * - OC
     - strobe of the second over-limit sample in the escalating cycle
     - 3 at most
     - 4 at most
     - 3 + max(1, MIN_ON)
     - 13
   * - OV, UV
     - strobe of the first of two samples past the threshold
     - P + 3 at most
     - P + 4 at most
     - P + 3 + max(1, MIN_ON)
     - 29
   * - Sensor
     - first clock of ``sensor_fault_i``
     - 1
     - 2
     - 1 + max(1, MIN_ON)
     - 11
   * - Driver
     - clock in which ``drv_fault_i`` rises at the pin
     - 3
     - 4
     - 3 + max(1, MIN_ON)
     - 13

Notes on the table:

* OC: ``over_i`` arrives 2 clocks after its strobe, so the cut of the
  faulting phase's own high side (``oc_cut_o`` from clock 3, gate low from
  clock 4 at most) needs no minimum on-time, since the pulse is past blanking.
  The escalation itself takes ``OC_ESCALATE`` switching cycles, which are not
  part of the bound. Because a single over-limit sample never trips OC, the
  bound counted from the strobe of the first of the two over-limit samples is
  longer by that phase's sample spacing: 8 clocks at the fastest strobe, so
  21 clocks with reset values.
* OV and UV: the fault comes with the verdict on the second sample, which
  waits for the strobe after it. P is therefore two voltage sample spacings,
  from clock 0 to the second sample's strobe and from there to the next one
  (16 nominal). The 3 holds the front end's 2 clocks and our register. The
  reset-value column assumes P = 16. A missing strobe after either sample makes that
  sample's verdict suspect, so the pair starts again with the next valid
  sample past the threshold, and clock 0 moves with it.
* Sensor: the front end raises ``sensor_fault_i`` after its persistence count,
  which is not part of the bound. Counted from the strobe of the sample that
  completes the count, the front end adds its verdict latency (the next strobe
  plus 2 clocks, 10 at 8-clock spacing) and 1 clock for the flag, so all gates
  are off 22 clocks after that strobe with reset values. For a missing strobe
  the verdict comes at the timeout plus 2 clocks instead.
* Driver: the pin edge must meet setup at the end of clock 0. A first flop that
  goes metastable and settles low adds one clock to every column.

Response
--------

A detection is a new fault when ``kill_o`` is low in its clock, or when it falls
in the same clock as a ``clear_i`` that releases a latch. A new fault raises
``kill_o`` and ``fault_new_o`` in the next clock. It latches when any class
detected in that clock has its ``PROT_RESP`` latch bit set, when the retry
count already equals ``PROT_RESP`` retries (``RETRIES``), or when a latch is
held and not cleared in that clock. Otherwise it starts a hiccup and the retry
count goes up by one. With ``RETRIES`` = 3 the first three faults hiccup and
the fourth latches, and with ``RETRIES`` = 0 every fault latches. The latch and
a hiccup are never held together.

Hiccup
~~~~~~

``kill_o`` stays high for exactly max(1, ``HICCUP`` x 1024) clocks, where
``HICCUP`` is ``PROT_HICCUP`` (100 after reset, so 102,400 clocks or 307.2 us).
In the clock after the last one, ``kill_o`` is low and ``restart_o`` pulses, and
the sequencer redoes its soft start. The status bit ``hiccup`` is high exactly
while ``kill_o`` is held by a hiccup. A fault whose level is still present at
the restart is detected again in that clock and counts as the next retry.

We count a run as successful once ``pgood_i`` has been high, with ``enable_i``
high and ``kill_o`` low, for 65,536 consecutive clocks (196.6 us). The retry
count then returns to zero. A fault in the same clock is judged with the count
already at zero.

Latch
~~~~~

A latched fault holds ``kill_o`` until software writes ``FAULT_CLEAR``. The
clear releases it: in the next clock ``kill_o`` is low and, if ``enable_i`` is
still high, ``restart_o`` pulses. A clear during a hiccup clears the status and
the retry count but lets the off time run to its end.

Enable low
~~~~~~~~~~

With ``enable_i`` low nothing is detected, ``kill_o`` is low from the next
clock, cuts and escalation runs are cleared and a hiccup in progress is dropped
without a restart. The sticky status, the first fault, the retry count and the
latch are kept. If the latch is set when ``enable_i`` rises again, ``kill_o``
rises in the next clock without a ``fault_new_o`` pulse, so a latched fault
always needs ``FAULT_CLEAR``. A fault detected in that clock is new, because
``kill_o`` is still low, and it joins the latch without a hiccup or a retry. A
reset returns every field to zero.

Status
------

Every detection while ``enable_i`` is high sets its class's sticky bit, also
while ``kill_o`` is already high. The OC phase mask collects the phases whose
escalation fired, and the driver phase mask collects every ``drv_fault_i`` bit
seen. ``clear_i`` clears the sticky bits, both masks, the first fault, the
latch and the retry count. A detection in the clock of the clear is recorded
after it.

The first fault is taken from the first clock with any detection while no
first fault is held, whether or not that detection is new. When several are
detected in that clock, the lowest class code wins (OC, OV, UV, sensor,
driver), and within a class the lowest phase or channel. Channels are numbered
as in ``FAULT_FIRST``: phases 0 to 7, Vout 8, Vin 9. OV and UV report channel
8.

.. list-table::
   :header-rows: 1

   * - Register field
     - Source
   * - ``FAULT_STATUS[4:0]``
     - sticky per class, bit = class code
   * - ``FAULT_STATUS[15:8]``
     - OC phases (escalated)
   * - ``FAULT_STATUS[23:16]``
     - driver phases
   * - ``FAULT_STATUS[24]``, ``[25]``
     - latched, hiccup in progress
   * - ``FAULT_STATUS[31:28]``
     - retry count
   * - ``FAULT_FIRST``
     - valid, class, phase or channel
   * - ``STATUS[5]`` KILL, ``STATUS[6]`` LATCHED
     - ``kill_o`` and the latch. KILL can be low with LATCHED high while
       ``CTRL.ENABLE`` is low.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Use here
   * - ``PROT_OC``
     - escalation run, 0 acts as 1
     - consecutive cut cycles that make an OC fault
   * - ``PROT_OVUV``
     - OV and UV codes
     - OV is strictly above, UV strictly below
   * - ``PROT_RESP``
     - latch bits, retries
     - response per class and number of hiccups before a latch
   * - ``PROT_HICCUP``
     - off time in 1024 clocks
     - hiccup length

Verification
------------

The unit testbench (``dv/unit/prot``) drives the inputs directly and checks the
cut and escalation rules, the hiccup length, retry counting and the 65,536-clock
forgiveness, latch and clear, enable low, sticky and first-fault rules and the
one-clock input-to-kill latency of the sensor and driver inputs. The bounds in
clocks from pins and strobes to gates are checked at the top level.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``prot_oc_cut``
     - cut start and end, blanking, phases not carried, pulse at carrier start, disable
   * - ``prot_blank_strobe``
     - sample strobed in the last clock of blanking, sample strobed just before a
       blanked pulse
   * - ``prot_oc_escalate``
     - run reset by a clean cycle, escalation at the third cut, latch and clear, escalation 0
   * - ``prot_hiccup``
     - OV threshold, off time of 2048 clocks, two hiccups then latch, retry forgiveness
   * - ``prot_classes``
     - UV with power good, sensor channels, latch per class, faults under kill,
       enable low, clear with a fault, first-fault priority
   * - ``prot_relatch``
     - a hiccup-class fault in the clock in which enable rises over a held latch
   * - ``prot_ovuv_pairs``
     - OV and UV pairs broken by a single sample, a suspect beat, a beat inside
       the code, enable low and opposite sides, detection on every further
       beat, UV power good on both beats
