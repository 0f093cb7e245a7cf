Formal proofs
=============

We prove the safety rules of the two units that turn the gates on and off: the
gate guard with the whole DPWM around it, and the protection supervisor that
owns the kill. On the transient path we prove the event sequencer's ordering
and progress, the commit hold around events, the event log's order and
snapshot, and the ownership of the capture RAM. These are the rules that
simulation is most likely to miss, because a break needs a rare line-up of
requests, kills, cuts, trips, reads and configuration changes. Every proof
runs on the RTL as it is, at its full size (eight phases, 8-bit guard timers,
the 26-bit hiccup timer, the 46-clock solver pipe, sixteen log entries), so no
reduced build is needed.

The proofs use SymbiYosys with the SystemVerilog front end of Yosys. That front
end takes immediate assertions and clocked ``assert property`` statements of a
single expression, so every rule is written from small history registers (the
pin value of the last cycle, runs of cycles with a pin on or off) and one
Boolean expression. Each property file holds the same rules a second time as
concurrent SVA with the project's assertion macros, and the simulator runs that
form (see Simulation).

Setup
-----

- The property modules are bound into the unit (``bind``), so they see its ports
  and, for the proof lemmas, a few of its registers.
- Where a rule spans units, a small harness in ``formal/`` wires the units as
  the top level does, and the properties are bound into the harness. The
  transient harness holds the event sequencer, the DPWM's override sequencer
  and the register file's shadow bank, with the commit hold formed as in the
  top level. The capture harness holds the capture engine and the register
  file's APB front end. The capture RAM is replaced by a port of the same shape
  whose read data is free, because its contents play no part in who owns it.
- The first cycle of every trace has ``rst_ni`` low. From then on the reset is a
  free input, so a reset may fall in any cycle of any sequence.
- The asynchronous reset is modelled as acting in the cycle in which it is low.
  A reset edge between clock edges is left to simulation (``dpwm_reset``).
- Every other input is free in every cycle. The configuration records, the
  requests, ``kill_i``, the cuts, low disable, the override command and every
  fault input can change in any cycle, so a configuration held constant or
  changed only at a commit is included.
- Time is counted from the pins. A run counts the cycles up to and including
  the previous one in which a pin or input was high, saturating at 255, and
  starts at 0 out of reset like the guard itself.

Each job is a ``.sby`` file in ``formal/`` with a ``prove`` and a ``cover``
task. ``make formal`` runs all jobs into ``build/formal`` and fails if any task
fails, is undecided or times out.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit
     - Property file
     - Prove
     - Cover
   * - ``gate_guard``
     - ``ag_gate_guard``
     - ``ag_gate_guard_props.sv``
     - k-induction, depth 4
     - BMC, depth 24
   * - ``dpwm``
     - ``ag_dpwm``
     - ``ag_dpwm_props.sv`` (with one guard property set per phase)
     - k-induction, depth 4
     - BMC, depth 24
   * - ``prot``
     - ``ag_prot``
     - ``ag_prot_props.sv``
     - k-induction, depth 6
     - BMC, depth 16
   * - ``transient``
     - ``ag_cbs_seq`` with ``ag_dpwm_override`` and ``ag_regs_shadow``
     - ``ag_transient_props.sv``
     - k-induction, depth 4
     - BMC, depth 14
   * - ``evcap_log``
     - ``ag_evcap_log``
     - ``ag_evcap_log_props.sv``
     - k-induction, depth 4
     - BMC, depth 24
   * - ``capture``
     - ``ag_evcap_cap`` with ``ag_regs_apb``
     - ``ag_capture_props.sv``
     - k-induction, depth 4
     - BMC, depth 12

All tasks use the ``smtbmc`` engine with Bitwuzla. We tried ABC's PDR on the
guard first. It was still unrolling at frame 134 after five minutes, because it
has to learn how the pin runs relate to the guard timers bit by bit, so we give
that relation as lemmas instead (see Lemmas).

Gate guard
----------

The guard job checks one ``ag_gate_guard`` under any request. With the
configuration of the cycle in which each decision is made, the pins obey:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``GateOverlap``
     - The two gates are never on in the same cycle.
   * - ``DeadLowToHigh``
     - A high-side rise follows at least ``max(dead_lh, 1)`` cycles with the low
       side off.
   * - ``DeadHighToLow``
     - A low-side rise follows at least ``max(dead_hl, 1)`` cycles with the high
       side off.
   * - ``MinOn``
     - A high-side fall ends a pulse of at least ``max(min_on, 1)`` cycles. A
       reset is the only exception.
   * - ``MinOff``
     - A high-side rise follows a gap of at least ``max(min_off, 1)`` cycles.
   * - ``KillLowAtOnce``
     - ``kill_i`` high in cycle k turns the low side off in cycle k + 1.
   * - ``KillHighOnceMet``, ``CutHighOnceMet``
     - A kill or cut in a cycle in which the pulse has met ``min_on`` turns the
       high side off in the next cycle.
   * - ``KillHighBound``, ``CutHighBound``
     - After ``max(min_on, 1)`` cycles of kill or cut the high side is off.
   * - ``NoHighRiseInKill``
     - The high side never rises in the cycle after a kill or cut.
   * - ``NoLowRiseInKill``, ``LowDisableDrops``
     - The low side never rises after a kill or low disable, and low disable
       turns it off in the next cycle.
   * - ``BlankMatchesPins``
     - ``blank_o`` is high exactly while the high side is on and its pulse,
       this cycle included, is shorter than ``min_on``.
   * - ``HighRiseOnRequest``
     - The high side rises only on a lone high request with no kill or cut.
   * - ``HighHeldForMinOn``
     - A high side that is no longer wanted stays on only while its pulse is
       shorter than ``min_on``.
   * - ``LowOnRequest``
     - The low side is on only when it is wanted, that is on a lone low
       request, or on a lone high request under a cut, with no kill and no low
       disable.

Whole DPWM
----------

The DPWM job checks the pin rules of the table above, except the three that
read the request, at the ports of ``ag_dpwm`` for each of the eight phases:
``pwmh_o[p]``, ``pwml_o[p]`` and ``blank_o[p]`` against ``cfg_i``, ``kill_i``,
``oc_cut_i[p]`` and ``low_disable_i``. Because the checks sit at the unit's own
ports, they also cover the wiring of every guard. In addition, for each phase:

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``GateMatchesPins``
     - ``gate_o[p]`` equals ``pwmh_o[p]`` and ``pwml_o[p]``.
   * - ``DisabledNoHighRise``
     - The high side never rises in the cycle after the phase was disabled
       (``run_i`` low or the phase not in ``active_i``).
   * - ``DisabledLowOff``
     - The low side is off in the cycle after the phase was disabled.
   * - ``DisabledHighFalls``
     - A disabled phase keeps its high side only until its pulse meets
       ``min_on``.
   * - ``NoLowBeforeStart``
     - The low side is on only if, in the cycle before, the phase had started
       at its own carrier start or an override owned its requests.

The carrier, the modulators and the override sequencer are part of the proof,
not cut out, and the override command is free, so the rules hold for every
request that they can make.

Protection supervisor
---------------------

Detections are written from the fault class table of the protection document.
The escalation run of each phase is modelled from its rules (a carrier start
after a cycle without a cut ends the run, a cut start adds one, kill, enable low
and a phase that is not carried clear it). A detection is new when ``kill_o`` is
low, or when a ``clear_i`` releases the latch in the same clock. OV and UV
are detected on the second of two valid voltage beats in a row past the code,
so the model keeps whether the previous beat was one, and the lemmas
``OvPairMatches`` and ``UvPairMatches`` tie that bit to the unit's own.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``OcKills``, ``OvKills``, ``UvKills``, ``SensorKills``, ``DriverKills``
     - A new detection of the class raises ``kill_o`` and ``fault_new_o`` in
       the next clock. A detection while ``kill_o`` is already high needs no
       action, so every class meets its bound of one clock from the unit's
       input.
   * - ``NewFaultHasCause``
     - ``fault_new_o`` follows a new detection.
   * - ``StickyFollowsRules``
     - The sticky class bits are the old bits, cleared by ``clear_i``, with
       every detection of the last clock added.
   * - ``LatchHoldsKill``, ``LatchKept``
     - A latched fault keeps ``kill_o`` high while enabled, and the latch stays
       until ``clear_i``.
   * - ``LatchByFault``, ``LatchWhenDue``
     - The latch is set only with a new fault, and always when a class with its
       latch bit set is newly detected, or when the retry count has reached
       ``RETRIES`` with no clear and no power good that could forgive it.
   * - ``HiccupWhenDue``
     - A new fault that does not latch starts a hiccup and adds one retry.
   * - ``HiccupLength``, ``HiccupNotEarly``
     - A hiccup keeps ``kill_o`` for exactly ``max(1, HICCUP x 1024)`` clocks,
       with the off time of the clock that started it, and is followed by a
       ``restart_o`` pulse.
   * - ``RestartNotKilled``, ``RestartAfterKill``
     - ``restart_o`` is never high with ``kill_o``, and only follows a clock
       with ``kill_o`` and ``enable_i`` high.
   * - ``KillHasCause``, ``KillHasHolder``, ``HiccupKills``, ``NewFaultKills``
     - ``kill_o`` rises only with a new fault or a held latch, is high only
       while a hiccup or a latch holds it, and is high in every hiccup clock.
   * - ``LatchedOrHiccup``
     - The latch and a hiccup are never held together.
   * - ``DisableDropsKill``, ``KillClearsCuts``
     - Enable low clears ``kill_o``, ``restart_o`` and every cut in the next
       clock, and ``kill_o`` clears every cut in the next clock.
   * - ``CutFollowsRules``, ``EventAtCutStart``
     - ``oc_cut_o[p]`` follows the cut start and end rules exactly, and
       ``oc_event_o[p]`` marks every cut start.

Transient path
--------------

The transient job checks the event sequencer with the DPWM's override
sequencer answering it and the shadow bank committing its configuration, so
the settle timeout and the mode change only at a commit, as in the chip. The
detector stream, the solver result, the converter inputs, the register writes,
the commit requests, enable and the carrier wrap are free. The solver result is
free in every field, its valid flag included, which covers every answer the
solver can give. Two rules of the detector's output are assumed, and the
detector asserts both itself: a trip, check, second step or plausibility fault
comes only with a valid voltage sample, and a valid sample only with a beat.

An accepted trip beat is a detector beat with ``trip`` set, in TOB or
TOB_ADAPTIVE, with ``run_i`` high and no event open. A trip beat of either
direction after a ``false_trip`` beat in the open event takes the event over,
and the bound then restarts for the new event. The bound on an event is
the settle timeout (``CBS_TIMEOUT`` x 8 clocks, the largest value committed
while the event is open) plus 8,199 clocks. The longest case is a removal of
the full 13-bit tick range that starts just before the timeout, after which a
second step can reopen the solve.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``OpenOnTrip``
     - An event opens in the clock after an accepted trip beat, and at no
       other time.
   * - ``RecordOnce``, ``RecordCloses``, ``CloseHasRecord``
     - Every event writes exactly one record, in its last open clock. A record
       comes only while an event is open that has not written one, the event
       is closed in the next clock unless a trip took it over, and every close
       follows a record.
   * - ``RenewRecords``, ``RenewOpens``
     - A trip that takes a false trip's event over comes with that event's
       record, and the new event is open in the next clock.
   * - ``RenewDrives``
     - In the clock after such a trip the override is loaded with a
       provisional of the trip's own direction, or aborted when the trip fell
       back at once.
   * - ``CloseInTime``
     - An event closes within the bound above.
   * - ``BusyInEvent``
     - The override is busy only while an event is open.
   * - ``CommitOutsideEvent``
     - A commit with ``enable_i`` high in the clock before never lands in a
       clock in which an event is open or was open in the clock before. The
       register file holds the commit from the trip beat on, so the sequencer
       never sees one in the clock in which its event opens.
   * - ``RequestValidSample``
     - A solver request carries a detector beat with a valid voltage sample
       and a valid summed current.

Event log
---------

The log job checks ``ag_evcap_log`` under any record, trip, latch and age.
A reference log in the property file keeps the last sixteen records with their
sequence numbers. The peak and the settle time are measured by the log itself
and are left to the unit bench.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``LogTotal``, ``LogHeld``, ``LogLost``
     - ``TOTAL``, ``HELD`` and ``LOST`` equal the reference counts: every
       record counted once, at most sixteen held, and the rest counted as
       lost, saturating.
   * - ``LogOnePerRecord``
     - ``logged_o`` pulses exactly once for every record, in the next clock.
   * - ``LatchShowsAge``
     - In a latch clock the entry shown is the record with sequence number
       ``TOTAL - AGE`` with every field it copies, or zero when no more than
       ``AGE`` entries are held. No record is lost, repeated or out of order.
   * - ``SnapshotHolds``
     - Outside a latch clock the entry shown does not change, whatever records
       arrive.

Capture RAM
-----------

The capture job checks ``ag_evcap_cap`` with the APB front end that reads its
RAM, under any APB traffic, arm, trigger and sample. The RAM has one port,
which the capture engine owns while a capture runs and an APB read of
``CAP_DATA_LO`` may use otherwise.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``RamOneOwner``
     - A capture write and an APB read request never meet in one clock.
   * - ``ReadGetsPort``, ``PortOnlyOnDemand``
     - An APB read request gets the port as a read at its own address, and
       the port is used only by a write or a read request.
   * - ``WriteWhileArmed``
     - The capture engine writes only while armed, and armed in the clock
       before.
   * - ``ReadWhileIdle``
     - A read request follows a setup clock in which no capture ran.
   * - ``ReadReturns``
     - Read data is marked valid exactly one clock after each request.

Lemmas
------

k-induction starts from any state, so a rule that depends on a long count
needs a lemma that ties the count to the unit's own registers. The lemmas are
assertions like any other and are proved with the rest.

- ``TimerHighOn``, ``TimerHighOff`` and ``TimerLowOff`` tie the guard timers to
  the pin runs. Out of reset the guard does not count the reset cycle, so the
  off timers equal the pin run until that side has pulsed once, and the run plus
  one after that.
- ``KillWithinPulse`` and ``CutWithinPulse`` state that a high side on during a
  kill or cut has been on for the whole of it.
- ``RunMatches`` ties each phase's escalation run to the model, and
  ``TimerMatches`` ties the hiccup timer to the clocks left in the hiccup.
- ``ElapsedCounts`` ties the sequencer's event clock to the clocks since the
  event opened, and ``OpenMatchesState`` ties ``event_open_o`` to its state.
- ``SolveInTime``, ``RemovalLoadInTime`` and ``RemovalInTime`` bound the event
  clock in the solve and run states, when a removal is loaded, and, together
  with the override's remaining ticks, while it runs. ``RemovalOneInterval``
  states that a removal is a single interval, also when an abort precedes it
  while the removal waits for its count.
- ``IdleNoOverride``, ``WindDownNoLoad`` and ``SettleNoOverride`` state which
  states may still hold a loaded or running override, ``OverrideTicks`` ties
  the override's busy flag to its remaining ticks, and ``RecordedClosed``
  states that a recorded event is closed.
- ``LogMatchesModel`` and ``PointerMatches`` tie every log entry and the write
  pointer to the reference log.
- ``DoneNotArmed`` states that a capture is never armed and done together.

Covers
------

The covers show that the proofs are not vacuous. Every one is reached.

.. list-table::
   :header-rows: 1

   * - Job
     - Cover
     - Reached at step
   * - ``gate_guard``
     - ``CutToLow``: low side on under a cut of a high request
     - 3
   * - ``gate_guard``
     - ``DeadThenHigh``: a high rise exactly ``dead_lh`` = 2 after the low side
     - 6
   * - ``gate_guard``
     - ``KillDuringPulse``: a kill ends a pulse at ``min_on`` = 3
     - 6
   * - ``dpwm``
     - ``OverridePulse``: a high-side rise under an override
     - 4
   * - ``dpwm``
     - ``ModulatorPulse``: a pulse of 3 cycles or more with no override seen
     - 10
   * - ``prot``
     - ``EscalatedKill``: OC escalation of 3 raises the kill
     - 3
   * - ``prot``
     - ``HiccupRestart``: a hiccup of one clock ends in a restart
     - 4
   * - ``prot``
     - ``RetriesLatch``: a fault latches on the retry count alone
     - 7
   * - ``transient``
     - ``CommitAfterClose``: a commit in the clock after a close
     - 4
   * - ``transient``
     - ``EventRecorded``: an event of more than four clocks closes on its
       record
     - 9
   * - ``transient``
     - ``RemovalRuns``: a removal runs on the override after a fallback
     - 6
   * - ``transient``
     - ``RenewInRemoval``: a trip takes a false trip's event over during its
       removal
     - 6
   * - ``transient``
     - ``RenewOpposite``: such a trip against the false trip's direction
     - 6
   * - ``transient``
     - ``TimeoutClose``: an event records after a committed, non-zero
       timeout
     - 13
   * - ``evcap_log``
     - ``SnapshotOverWrite``: a snapshot held while a record is logged
     - 6
   * - ``evcap_log``
     - ``LogFullAndLost``: the oldest of sixteen entries read with two lost
     - 21
   * - ``capture``
     - ``ReadBeforeArm``: a read granted in setup is served after an arm
     - 3
   * - ``capture``
     - ``ReadAfterCapture``: a read of a finished capture
     - 6

Results
-------

Run with Yosys 0.69, SBY 0.68 and Bitwuzla 0.8.2 by ``make formal`` on one
machine of the team, shared with other jobs at the time. The tasks of a job run
side by side, and the jobs one after another.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``gate_guard`` prove
     - Every property proved
     - 3 s
   * - ``gate_guard`` cover
     - 3 of 3 reached
     - 3 s
   * - ``dpwm`` prove
     - Every property proved, all eight phases
     - 15 s
   * - ``dpwm`` cover
     - 2 of 2 reached
     - 20 s
   * - ``prot`` prove
     - Every property proved
     - 5 s
   * - ``prot`` cover
     - 3 of 3 reached
     - 4 s
   * - ``transient`` prove
     - Every property proved
     - 16 s
   * - ``transient`` cover
     - 6 of 6 reached
     - 94 s
   * - ``evcap_log`` prove
     - Every property proved
     - 28 s
   * - ``evcap_log`` cover
     - 2 of 2 reached
     - 31 s
   * - ``capture`` prove
     - Every property proved
     - 1 s
   * - ``capture`` cover
     - 2 of 2 reached
     - 1 s
   * - ``make formal``
     - Passes
     - 2 min 46 s

To check that the properties can fail, we applied 18 one-line faults to copies
of the gate guard, the DPWM and the protection supervisor (a dropped interlock,
a swapped dead time, a cut wired to the wrong phase, a kill without the hiccup,
a hiccup one clock short and the like). Each one failed a proof. The hiccup
that is one clock short is left undecided rather than failed, because its
counterexample lies more than 1,024 clocks deep, and an undecided proof fails
the target as well.

The same check on the transient path used six faults: the APB front end
granting a capture read without the busy refusal (``ReadWhileIdle``), the
shadow bank applying at a wrap inside an event (``CommitOutsideEvent``), the
log reading one entry off its age (``LatchShowsAge``), the settle state without
its timeout (``SolveInTime``), ``event_open_o`` low in the close state
(``OpenOnTrip``, ``RecordOnce``) and a solve request from a suspect voltage
sample (``RequestValidSample``). Each one left its proof undecided at depth 4,
which fails the target. The first and the last also fail their assertions in
the simulation form. With the event bound set to 8,194 or 8,197 clocks in place
of 8,199, the proof does not close.

Simulation
----------

The concurrent form of every property runs in the simulator and in Verilator.
The ``dv/unit/props`` bench binds the first three property files into every guard,
the DPWM and the protection supervisor, and the ``dv/unit/transient_props``
bench binds the other three into the two harnesses and the event log. Its
solver stand-in answers every request after the solver's latency with the
request's own takeover, so the sequencer's checks on its results hold, and its
detector stream keeps the detector's output rules.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``props_dpwm``
     - 60,000 clocks of random duty, active masks, ``run_i``, kills, cuts, low
       disables, override loads and aborts, timing fields from 0 to their
       maximum, and resets between clock edges
     - Pass
   * - ``props_prot``
     - 120,000 clocks of random faults of every class, enable, clear, power
       good and configuration, with hiccups of one and 1,024 clocks
     - Pass
   * - ``props_relatch``
     - A latched fault, enable low for two clocks, and enable high again in a
       clock with a driver fault that hiccups
     - Pass
   * - ``props_transient``
     - 100,000 clocks of random detector beats with trips, checks,
       plausibility faults, second steps and false trips (mostly on the first
       valid beat after a trip), solver results, kills, cuts, ``run_i``,
       enable, commits of the mode, timeout, settle rule and headroom, and
       resets between clock edges (63 events with seed 1 in the simulator
       and 90 in Verilator, 12 and 18 of them closed on a false trip, and at
       least one such close is required)
     - Pass
   * - ``props_evcap_log``
     - 100,000 clocks of events from 1 to 80 clocks long, latches at random
       ages in 3% of clocks, and resets between events (1,544 records with
       seed 1)
     - Pass
   * - ``props_capture``
     - 100,000 clocks of arms, triggers of every source, limits up to 1,100
       entries, and back-to-back APB reads of ``CAP_DATA_LO`` and
       ``CAP_STATUS`` (4,749 reads served and 7,902 refused with seed 1)
     - Pass

Not proved
----------

- The carrier timing, the on-time and dither, the override sequence and the
  return to the carrier are not proved. The pin rules hold whatever they
  request, and the DPWM unit bench checks their timing against its model.
- The 65,536-clock forgiveness of the retry count, the first fault with its
  channel, and the OC and driver phase masks are not proved. The proofs only
  use the retry rule in clocks with power good low, where no forgiveness can
  happen. The protection unit bench covers these.
- The kill bounds through the sense front end, the driver fault synchronizer
  and the DPWM together are not proved. The proofs cover the one-clock step
  inside the supervisor and the guard's bound, and the top-level fault tests
  measure the whole chain.
- A reset edge between clock edges is not modelled, as noted in Setup.
- The solver's result timing is not proved with the sequencer. The transient
  job takes any result, valid or not, in any clock, and the sequencer's own
  checks on a result's takeover run in simulation only.
- The estimator reset's hold around the trip beat is not proved. It is one
  gate in the register file, and ``pest_reset_race`` lands the reset on every
  clock from six before the trip beat to eight after it.
- The content of the capture RAM and the log's peak and settle figures are
  not proved. The capture and log unit benches check them against their
  models.
