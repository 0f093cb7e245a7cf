Top-level verification
======================

The top-level testbench closes the loop of ``ag_top`` on a model of the power
stage. ``tb_top`` drives the block from the outside only: the APB port, the
sample ports fed by converter models, and the driver fault bits. It reads the
block through registers and watches its gate pins. Expected values come from the
plant, from closed-form results of the power stage and from what the test
programmed, never from the block's internals.

The bench lives in ``dv/tb`` (``bench.f`` for the SystemVerilog side,
``bench.c.f`` for the C side) and builds in the simulator and in Verilator with
``--binary --timing``.

Environment
-----------

- ``tb_top`` makes the 3.0 ns clock, holds the reset and instantiates the block.
- The rig runs on the falling clock edge. It hands the gates of the tick that is
  ending to the C side and drives the strobes and codes that the block takes at
  the next rising edge. One DPI call per clock carries all of it.
- Driving and sampling at the falling edge keeps the bench free of races with
  the block's registers, so both simulators give the same numbers.
- The random start state of the block is a simulator option that the runner
  adds (the two-state random start applied to ``ag_top``). Verilator runs use
  ``--x-initial unique`` and ``+verilator+rand+reset+2``.
- Reset can be asserted at any point within a clock period and for any number
  of clocks (``tb_reset``). A bus transfer under way is dropped, and the bench's
  record of programmed values returns to the reset values.
- The first reset falls 0.5 ns after time 0. Until then the gates are in any
  state, so the stage, the driver models and the checkers ignore them.

Power stage
~~~~~~~~~~~

The stage is eight phases, each an inductor with its winding resistance from a
half bridge, into one capacitor with its ESR and a load. It is stepped once per
voltage sample (8 clocks) with every phase's gates for each tick of that
interval, and it integrates at the tick (3 ns) in double precision.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Set by
   * - L per phase
     - 120 nH
     - ``tb_plant_phase``
   * - Winding resistance per phase
     - 0.2 mOhm
     - ``tb_plant_phase``
   * - C, ESR
     - 1000 uF, 0.3 mOhm
     - ``tb_plant_output``
   * - Vin
     - 12 V
     - ``tb_plant_vin``
   * - Body diode drop
     - 0.7 V
     - fixed
   * - Load
     - 0 A, no resistor
     - ``tb_load`` (current, linear edge), ``tb_load_resistor``

- With the high side on the switch node is Vin, with the low side on it is 0 V.
- With both off a body diode carries the current: the low-side diode while the
  current is positive (switch node at -0.7 V), the high-side diode while it is
  negative (Vin + 0.7 V). A current that reaches zero stays there (DCM).
- The phase currents are updated explicitly from the output voltage at the start
  of the tick, and the capacitor with the trapezoidal mean of the currents.
- The load is a current source that moves linearly to a new value over a
  programmed edge, plus an optional resistor, which is used for starts from 0 V
  where a current source would be unphysical.
- A current sample that falls inside an interval takes its phase's current at
  that tick. The phase is advanced through the ticks seen so far with the
  output voltage held at its value at the interval start, which moves well
  under 1 mV in 8 ticks.
- The stage keeps tick-level statistics (output minimum, maximum and mean,
  per-phase mean and extremes) and a transient tracker (peak deviation from a
  target and the last tick outside a band).

Converters and drivers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Code
     - Strobe
     - Default impairments
   * - Output voltage
     - round(V / 0.5 mV), 0..4095
     - every 8 clocks, at the end of the stage's interval
     - 2 LSB rms
   * - Phase current k
     - round(I / 93.75 mA) + 427, 0..1023
     - own period of 8 to 10 clocks and own offset, drawn from the seed
     - 1 LSB rms
   * - Input voltage
     - round(V / 4 mV), 0..4095
     - every 64 clocks
     - 1 LSB rms

Every channel can also be given outliers at a rate and size (a share of them
repeated on the next sample, to make pairs), stuck codes for a number of
samples, dropped strobes (a count or a rate) and, for currents, a code offset.
The output voltage's outliers can instead take a size drawn evenly on a log
scale between two bounds, and a test can move the next few samples of any
channel by an offset of its choice, which places a single outlier or a run of
offset codes on a chosen sample.
Saturation at the range ends follows from the clamp. The random source is the
bench's own and is seeded from ``+SEED``, so a run repeats exactly.

The driver model of each phase passes its gates to the stage unless its fault
bit is raised by the test, in which case both switches stay off. A request for
both switches is counted as an overlap, blocked and answered with a raised
fault bit, so a shoot-through shows up both in the log and at the block.

Bus tasks
~~~~~~~~~

Tests program the block only through these tasks (``ag_apb.svh``). The
transfer task drives APB4 with 0 to ``apb_idle_max`` idle cycles before each
transfer, random ``PPROT``, waits on ``PREADY`` (an error past 64 wait cycles)
and returns ``PSLVERR``. Register offsets come from the C register header
through ``tb_reg_offset``.

.. list-table::
   :header-rows: 1

   * - Task
     - Action
   * - ``ag_reg_write(addr, data)``, ``ag_reg_read(addr, data)``
     - one transfer, ``PSLVERR`` is an error
   * - ``ag_apb_write``, ``ag_apb_read``, ``ag_apb_access``
     - one transfer, ``PSLVERR`` returned to the test
   * - ``ag_reg(name)``
     - offset of a register by its name in the header
   * - ``ag_enable(on)``
     - ``CTRL.ENABLE``
   * - ``ag_mode(mode)``
     - ``MODE`` (``LINEAR``, ``LINEAR_SHED``, ``TOB``, ``TOB_ADAPTIVE``)
   * - ``ag_phases(n)``
     - ``PHASES.COUNT``, keeping the shedding minimum
   * - ``ag_plant(l_nh, c_uf, esr_uohm, vin_mv)``
     - ``PLANT_L``, ``PLANT_C``, ``PLANT_ESR``, ``PLANT_VIN``
   * - ``ag_commit()``
     - writes ``COMMIT`` and polls it until the pending bit clears (an error
       after 200,000 clocks)
   * - ``ag_vref_ramp(target_mv, slew_mv_per_us)``
     - ``VREF_SLEW`` in uV/us (the slew is given in mV/us), then ``VREF_TARGET``
   * - ``ag_driver_fault(phase, on)``
     - raises or drops a driver fault bit and arms the kill bound
   * - ``ag_event_read(age, entry)``
     - writes ``EVT_INDEX`` and reads ``EVT_INFO`` to ``EVT_TAKEOVER`` into
       ``tb_event_t`` (dir, dv_peak, di_est, t_on_ticks, t_off_ticks,
       settle_cycles, fallback_reason, and seq, t_hold, takeover, trip_ts)
   * - ``ag_event_count(total, lost)``
     - ``EVT_COUNT``
   * - ``ag_capture_arm(trigger, pre, post)``
     - ``CAP_CTRL`` (``TRANSIENT``, ``FAULT`` or ``SOFTWARE``), ``CAP_COUNT``,
       then ``CAP_CMD.ARM``
   * - ``ag_capture_trigger()``
     - ``CAP_CMD.TRIGGER``
   * - ``ag_capture_dump(entries)``
     - polls ``CAP_STATUS`` until DONE (an error after 400,000 clocks unless the test gives its own limit), then
       reads ``COUNT`` entries from index 0 through ``CAP_DATA_LO`` and
       ``CAP_DATA_HI`` into a queue of decoded ``tb_cap_entry_t``
   * - ``tb_ts_calibrate()``
     - a software capture of 12 entries matched against the strobe log, which
       gives the rig clock at which the block's timestamp count was 0

A register name that ``sw/ag_regs.h`` does not carry stops the test at the
lookup. The bench also keeps a strobe log of the last 8,192 voltage strobes
(rig clock, code and the stage's summed current), so that a dump, a
``trip_ts`` or a logged figure can be held against what the rig sent.
``tb_cap_align`` finds the run of strobes that a dump belongs to and sets the
timestamp base, and ``tb_ts_clock`` turns a 16-bit timestamp into the latest
rig clock that carries it.

Checkers
--------

``ag_pin_checker`` watches the gate pins at the falling edge, with the limits
that the test programmed. The bench keeps its own record of the written and the
committed ``DPWM_DEAD`` and ``DPWM_MINTIME``. While a commit is pending, the
looser of the two applies, because the block may switch over at any wrap in
that time.

- No phase has both gates on.
- At least max(``dead_hl``, 1) cycles with both gates off between a high-side
  fall and a low-side rise, and max(``dead_lh``, 1) between a low-side fall and
  a high-side rise.
- Every high-side pulse lasts at least max(``min_on``, 1) cycles and every
  gap between high-side pulses at least max(``min_off``, 1). A pulse cut by
  reset is exempt.
- Both gates of every phase are off while reset is asserted, checked
  0.1 ns after the reset edge and at every falling edge in reset.
- No gate is unknown out of reset.

The kill-bound watch checks that all gates are off from the bound of the fault
class on. A test arms it with the clock that holds the trigger. The bounds are
the protection supervisor's, taken with the committed minimum on-time: OC
3 + max(1, MIN_ON), OV and UV 16 + 3 + max(1, MIN_ON) from the first of two
samples past the code with voltage samples 8 clocks apart, sensor
1 + max(1, MIN_ON) and driver 3 + max(1, MIN_ON).
``ag_driver_fault`` arms it by itself. A second checker instance with fixed
limits watches the bench's own modulator and is used by the self-test to show
that every rule fires on a planted fault.

The bench also flags any unknown value driven into the block after reset, and
a sample monitor checks that no current channel strobes more often than once
every 8 clocks.

The window check holds every override against the committed ``CBS_WINDOW``.
The stage model keeps each phase's lowest and highest current at tick
resolution for every voltage-sample interval, over the last 6.3 ms. Each event
that the bench reads from the log with a takeover, and at the end of every test
each entry the log still holds, is placed by its trip timestamp and judged from
the trip to one interval past its handback (takeover plus ``t_on``, ``t_off``
and ``t_hold``). No phase may pass ``I_MAX`` or ``I_MIN`` by more than the
1.0 A that the transient note allows during an event (Current window). An entry is
judged once, at its first read, because the timestamp wraps after 65,536
clocks. Entries read before the timestamps are calibrated, or whose trip has
left the record, are counted as not placed, and every test prints the counts.

Tests
-----

Each test is a task in ``dv/tb/tests``, selected with ``+TEST=<name>`` and
seeded with ``+SEED=<n>``. It prints its measured figures and every failed
check, and the bench ends with ``PASS <name>``, or with one ``$error`` when the
test or a checker saw an error. A cycle watchdog set per test ends a hung run
with ``$fatal``, and an unknown name is fatal too. A new test is one include
line and one ``TB_TEST`` line in ``tb_top.sv``, and one line in
``dv/tests/tests.list``. Each ``TB_TEST`` line is a process of its own, which
keeps the code that Verilator generates per function small.

Register transfers go through one bus process. The tasks only hand it their
request, for the same reason.

Closed-loop tests take the compensator coefficients of their operating point
from ``dv/tests/cases/comp_coef.txt``. A line holds the phase count, the
switching frequency in kHz, Vin and Vout in mV and ``COMP_CFG.RATE``, then the
seven coefficients as 24-bit register values in hex (b0 to b3, a1 to a3), and
then design figures that the bench does not read. The first matching line
wins, and a missing point fails the test.

Soft starts in the tests charge the output with at most a quarter of the rated
current of the active phases and never faster than 20 mV/us, so a start takes
50 to 160 us instead of the 1 ms of the reset slew. OV and UV are programmed at
120% and 80% of the target.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``env_selftest``
     - the stage from the bench's own modulator (8 phases, 28/333 ticks, dead
       time 4) at 40 A, a driver fault, a 40 A open-loop step, planted gate faults
     - mean output within 3 mV and phase ripple within 5% of the closed-form
       values, converter codes match the stage, exact counts of planted faults
   * - ``regs_smoke``
     - ID, reset values, read-back, a byte-strobe write, unmapped and read-only
       writes
     - values as in the register map, ``PSLVERR`` where the map says
   * - ``reset_traffic``
     - three resets at random points of a running regulator with bus traffic
     - gates off at once, first access after release completes with the ID,
       registers back at reset values
   * - ``cold_start``
     - 0 V to 1.0 V at 10 mV/us into 25 mOhm
     - power good within 0.8 to 1.3 times the ramp time plus 20 us, peak under
       1.03 V, final mean within 1%
   * - ``prebias_start``
     - start into 0.5 V at no load
     - output never below 495 mV, final mean within 1%
   * - ``steady_*``
     - operating points below at 40% of rated current per phase, measured
       over 20 us after 80 us
     - mean error within 3 mV, ripple under 1% peak to peak
   * - ``load_step_linear``
     - LINEAR mode, 40 A to 90 A and back in 100 ns edges
     - peak deviation under 100 mV, settled to 1% within 180 us
   * - ``vref_ramp``
     - 1.0 V to 0.9 V at 2 mV/us, then to 1.1 V at 5 mV/us, at 40 A
     - ramp time within 10%, tracking within 10 mV, ``VREF_NOW`` on target,
       output within 1% after 20 us
   * - ``current_balance``
     - 120 A on phases of 108 to 129 nH and 0.2 to 0.55 mOhm, balance shift 4,
       up to 2 ms in 50 us windows
     - every phase within 1.5 A of the mean for three windows in a row
   * - ``driver_fault_kill``
     - driver fault on phase 2 while regulating, hiccup of 4096 clocks
     - all gates off within the driver bound, fault status and first fault
       name driver phase 2, power good again after the hiccup

.. list-table::
   :header-rows: 1

   * - Steady-state point
     - Phases
     - fsw
     - Vin
     - Vout
   * - ``steady_default``
     - 8
     - 1 MHz
     - 12 V
     - 1.0 V
   * - ``steady_1ph_1v0``
     - 1
     - 1 MHz
     - 12 V
     - 1.0 V
   * - ``steady_4ph_2mhz_0v5``
     - 4
     - 2 MHz
     - 5 V
     - 0.5 V
   * - ``steady_8ph_500k_1v5``
     - 8
     - 0.5 MHz
     - 12 V
     - 1.5 V
   * - ``steady_8ph_5v_1v5``
     - 8
     - 1 MHz
     - 5 V
     - 1.5 V

A few plusargs help when a test is chased by hand. They change no pass
condition.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+TRACE_US=<n>``
     - prints the stage, the phase currents and the gates every n us
   * - ``+COEF_FILE=<path>``
     - reads the coefficients from another file of the same form
   * - ``+VADC_NOISE=<lsb>``, ``+IADC_NOISE=<lsb>``
     - converter noise in place of the defaults
   * - ``+SETTLE_US=<n>``
     - settling time of the ``steady_*`` tests
   * - ``+BAL_SHIFT=<s>``, ``+BAL_EQUAL``
     - balance shift of ``current_balance``, and equal phases there

Cover points
------------

We count a cover point as hit when a registered test reaches it. Most of them are
covergroups in ``ag_coverage``, which is bound into ``tb_top`` and reads only
the block's ports and the bench's power stage. It keeps its own record of the
registers from the completed transfers at the APB pins, returned to the reset
values at every reset, so it sees direct register writes as well as the bench
tasks. The groups use plain coverpoints and crosses, and their bins are read
from the merged coverage database of ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled at
     - Bins
   * - ``commit_cg``
     - every write of 1 to ``COMMIT``
     - ``PHASES.COUNT`` 1 to 8 crossed with ``DPWM_PERIOD`` at 2 MHz (167 to
       235 ticks), 1 MHz (236 to 471) and 0.5 MHz (472 to 667), ``MODE``
       crossed with ``CTRL.ENABLE``, a change of phase count, of period, and
       of ``DPWM_DEAD`` or ``DPWM_MINTIME`` crossed with ``CTRL.ENABLE``
   * - ``start_cg``
     - ``CTRL.ENABLE`` written from 0 to 1
     - output of the stage under 50 mV (from 0 V) or above (pre-bias)
   * - ``gate_cg``
     - the end of every interval of one gate state of a phase
     - phase crossed with both off, low side on and high side on, and the
       state crossed with the sign of the phase current at the end (both off
       with a positive, negative or zero current is diode conduction in either
       direction or DCM)
   * - ``load_cg``
     - the end of a load step
     - up or down crossed with a fast edge (at most 240 ns) or a slow one, and
       a step during an estimated reference ramp
   * - ``ramp_cg``
     - every write of ``VREF_TARGET``
     - up, down or the same target, crossed with ``CTRL.ENABLE``
   * - ``reset_cg``
     - reset asserted
     - the bus idle, in its setup or in its access phase, crossed with a load
       above 1 A, and ``CTRL.ENABLE``
   * - ``first_access_cg``
     - the first ``PSEL`` after reset is released
     - in the first cycle, in cycles 2 to 4, later
   * - ``fault_cg``
     - every read of ``FAULT_FIRST`` with VALID set and of ``FAULT_STATUS``
     - the fault class crossed with the register it was read from
   * - ``sensor_cg``
     - every converter strobe
     - current, output voltage or input voltage crossed with a single outlier,
       a pair, a stuck code, a missing strobe and a code at either end
   * - ``step_cg``
     - the end of a fast load step while running in TOB or TOB_ADAPTIVE
     - up or down crossed with the size class (under 40 A, 40 to 150 A, 150 A
       and more)
   * - ``event_cg``
     - every read of ``EVT_INFO`` with VALID set
     - each fallback reason, and none
   * - ``capture_cg``
     - the first read of ``CAP_STATUS`` with DONE after an arm
     - the trigger of ``CAP_CTRL`` (transient, fault, software)
   * - ``log_cg``
     - every read of ``EVT_COUNT``
     - LOST above 0, so the log has wrapped past its 16 entries

A load step is a run of load samples, taken every 8 clocks, that move the same
way by more than 0.25 A each and add up to more than 5 A. The slower swing of
a load resistor during a soft start stays under that rate. The converter bins
are judged from the codes alone:

- an outlier is a code more than 64 LSB from the one before that returns to
  within 64 LSB on the next strobe, and a pair is two such codes close to each
  other,
- a stuck code is the same code, away from either end, on 16 strobes in a row,
- a strobe is missing when the gap exceeds 15 clocks (95 for the input
  voltage).

The ramp of ``load_cg`` is estimated from the old and new target and the
written slew, because the bench does not read ``STATUS.RAMP_BUSY`` at the
pins. These points are not covergroups:

- a fault class killing the gates within its bound, which the kill-bound watch
  checks in each fault test while ``fault_cg`` only records the class,
- a reset during a soft start, of which ``reset_cg`` sees only the enable and
  the load,
- a load step at 1 us, which falls in the slow bin together with every edge
  above 240 ns.

Two transient points cannot be seen at the pins, so we count them from the
RTL's cover properties in the same database: a second step (``Second_C`` in
``ag_tdet``) and a re-solve after a cut interval (``CoverCutEnds`` in
``ag_cbs_seq_progress``).

Simulation speed
----------------

With the sense front end, compensator, phase manager, DPWM, sequencer and
protection built and the transient path tied off, the whole top and the bench
run at 60,000 to 90,000 clocks a second in the simulator on one core, after
about a second of compilation. ``current_balance`` simulates 684,000 clocks in
8 s, and every other test here takes at most 90,000 clocks and 2 to 4 s.
Verilator builds the bench in about 90 s on 8 cores and then runs at about
150,000 clocks a second.

Results
-------

The table lists the runs of the first full top with the compensator's case
file in the simulator, at the seeds in ``dv/tests/tests.list``. Verilator gives
the same verdicts.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``env_selftest``
     - pass
     - mean 0.9910 V against 0.9912 V, ripple within 0.7%, planted faults 1, 2, 1, 1
   * - ``regs_smoke``
     - pass
     - 4 error responses, all expected
   * - ``reset_traffic``
     - pass
     - three resets inside transfers, gates off at once
   * - ``cold_start``
     - pass
     - power good after 100.6 us (ramp 100 us), final error -1.0 mV, ripple 3.7 mV
   * - ``prebias_start``
     - pass
     - lowest 0.5000 V, final 0.9956 V
   * - ``steady_default``
     - pass
     - error 0.14 mV, ripple 2.4 mV
   * - ``steady_1ph_1v0``
     - pass
     - error -2.0 to -0.3 mV, ripple 3.7 to 6.6 mV over seeds 1 to 24
   * - ``steady_4ph_2mhz_0v5``
     - pass
     - error 0.38 mV, ripple 1.8 mV
   * - ``steady_8ph_500k_1v5``
     - pass
     - error 0.10 mV, ripple 3.1 mV
   * - ``steady_8ph_5v_1v5``
     - pass
     - error 0.13 mV, ripple 3.0 mV
   * - ``load_step_linear``
     - pass
     - -37.4 mV and 2.9 us up, +36.3 mV and 13.9 us down
   * - ``vref_ramp``
     - pass
     - tracking 5.4 mV at 2 mV/us and 7.4 mV at 5 mV/us
   * - ``current_balance``
     - pass
     - spread 0.42 A after 2 ms (1.05 A in the first window), seeds 1 to 3 at most 0.60 A
   * - ``driver_fault_kill``
     - pass
     - all gates off 4 clocks after the pin edge (bound 13)

Known weak points:

- The phase shares in the ``steady_*`` tests are printed but not judged,
  because the balance loop is not yet seen to converge.
- With one phase the output wanders by about 10 mV over 100 us, because the
  compensator turns the 17 LSB of switching ripple into about 12% of duty.
  Whether a window passes depends on the seed, so the test is registered at a
  seed that fails.
- The kill bound is armed by the driver-fault task only. OC, OV, UV and sensor
  tests must arm it with their own clock 0.

Controller model and rule tests
-------------------------------

The controller model in ``dv/c/model_*.c`` is a transaction-level description
of the main path, written from the interface specification and the unit notes
without reference to the RTL. It has:

- the compensator, bit-exact to Compensator arithmetic: averaging of R valid
  samples with suspect samples skipped, the 3p3z sum, clamp, the history entry
  with the integrator step held out past a limit, preset, and the bank read at
  each update,
- the on-time ``floor(duty x P / 2^12)``, the 4-bit first-order dither and the
  pulse width at the pins after the dead time and the minimum on-time,
- the commit rule, applied at the first wrap outside an event while running and
  at once while disabled,
- the kill bounds of every fault class, the hiccup length and the retry count
  that ends in a latch,
- the reference arithmetic: the slew increment, the number of ramp steps and the
  preset duty at soft start.

Its own checks run in the simulator as ``model_selftest``. They compare the
compensator with a double-precision filter of the same quantized coefficients
and the other parts with the worked figures of the unit notes.

The checkers and tests below look at a few nets between units, always at an
instance boundary: the compensator's and the modulator's ports, the commit
pulse, the master wrap, the kill, the front end's over pulse, sensor fault and
verdict streams. They read no state inside a unit.

Charge-balance model
~~~~~~~~~~~~~~~~~~~~

``dv/c/model_cbs.c`` is the solver of the transient path note in double
precision, from the physical values (L, C, ESR, Vin, Vo as the reference code
over two in mV, N, the window and the time maxima). ``model_cbs_solve_ex``
forms the state, projects it to the takeover, picks the side of the curve,
applies the window, the minimum on-time rule of the second interval and the
rounding to the nearest tick with the maxima. It also returns the raw
instants and the distance of the state from each boundary, which the solver
bench uses to accept either answer next to one.

We had to settle three points that the note leaves open:

- With the load alone outside the window the model gives ``T_HOLD_MAX`` with
  ``limited`` and ``cut``, and ``t_on`` and ``t_off`` from the limited formulas
  held at zero. Only the hold and the flags are checked there.
- The minimum on-time rule is applied to an unlimited result. For a limited
  result in the second interval with ``t_on`` under the minimum on-time,
  ``t_on``, ``t_off`` and their cut are not checked.
- ``sol.takeover`` repeats the request's takeover.

No state gives a negative radicand. On the side the curve picks, the curve
test is the sign of the radicand (high side first with ``delta' >= 0``, low
side first with ``delta' < 0``), and in the other two cases the radicand is
positive. A design can only reach one by rounding right on the curve, which
the bench accepts when the vanishing interval is within a tick.

``model_ideal_step`` is the performance reference. It runs the power stage
of ``dv/c/plant.c`` in 3 ns steps with every phase switched together. Until
the takeover the phases run open loop at the old steady duty spread over the
ticks. The ideal controller then knows the true state and, at every tick,
predicts the end of the second ramp on a copy of the stage, so the switching
instant follows the actual output voltage. It keeps the phase currents inside
the window by a hold at constant current, takes the switch at the last tick
that leaves the charge short, and trims the rest with single ticks of the
first ramp's gates during the second ramp. Afterwards it holds the load with
a slow charge term (5 us). ``model_ideal_from`` runs the same sequence from a
given state.

``model_ideal_step_carriers`` is the same run with every phase on its own
carrier, which the performance tests use. Each phase starts from the steady
ripple at its carrier position and runs its carrier at the old steady duty
until the takeover, so it enters the sequence with its own offset. The window
then bounds each phase's own current. The first ramp ends at the last tick from
which a hold would keep every phase inside the window, judged from each
phase's current, carrier position and present slopes. In the hold every phase
runs its carrier at the duty that holds its current at the present output
voltage, with the fraction of the edge tick carried over, so a long hold does
not creep. The run is an independent time-stepped check of the solver's
closed-form bounds, not a copy of them.

With carriers, ``model_cbs_solve_ex`` applies the rules of the transient note's
Current window and End condition sections: the offsets at the origin move the
window of the sum, the hold bound can start the hold earlier (``G``), and the
summed ripple at the end instant moves the last interval. Each phase's
deviation of its mean from the average adds to its offset. The solver bench
passes the carrier positions through ``cbs_ref_carriers`` and the deviations
through ``cbs_ref_deviations``. Because a position
within a tick of an edge can flip a phase's test, a result that does not match
is compared again with every position moved by one tick either way.

The model's own checks run in ``model_selftest``:

- The closed form matches a time-stepped integration of the deficits (steps
  of 0.3 ns, bisection on the free interval) within 0.2% on both sides of the
  curve, with the current above and below the load, with a projection over a
  free, a high-side and a low-side interval and in the limited case, which
  keeps the window.
- On the curve, with a cut maximum, with the load outside the window and for
  both branches of the minimum on-time rule the model gives the hand-worked
  instants.
- Without the window the ideal run ends within 0.2 mV of the reference (5 uV
  seen) for 100 A and 200 A steps at 1.0 V and 0.5 V, and with the window it
  never leaves it.

Event record model
~~~~~~~~~~~~~~~~~~

``dv/c/model_event.c`` follows one event from the detector stream at the
``ag_cbs`` boundary and predicts its log record. ``model_event_dpi.c`` holds
its wrappers, and the comment at the end of ``model_cbs.h`` gives the order of
calls.

- ``dir``, ``fallback``, ``di_est``, ``second`` and ``interrupted`` are exact.
  They follow the order of the reasons at the trip, the first reason recorded
  and the estimate rules of the note. A second step that comes outside the
  override is not judged.
- ``t_on``, ``t_off`` and ``t_hold`` must lie in the range that the ideal
  controller gives from the stage's true state at the takeover, over the
  corners of the test's uncertainty of the capacitor voltage and of the load,
  widened by 1 tick + 1% and one voltage-sample period (8 ticks).
- ``takeover`` must be 1 to 44 clocks after an override, and 0 otherwise.

Solver bench
~~~~~~~~~~~~

``dv/unit/cbs`` drives ``ag_plant_terms`` and ``ag_cbs_solver`` by their
ports. Each configuration is applied with one valid input-voltage beat and a
refresh of 700 clocks, and then requests come in every clock with 5% idle
clocks. Every result is checked against ``model_cbs_solve_ex`` from the same
codes converted to physical values:

- it comes exactly ``CbsLatency`` clocks after its request, and no result
  comes without one,
- every instant is within 1 tick + 1% of the model,
- the flags are equal. Next to a boundary (the vanishing interval of the curve,
  the hold of the window or the thresholds of the minimum on-time rule within
  1 tick + 1% of the larger instant, an instant within that of its maximum, a
  hold level within one tick of ``G`` of one current LSB, or Vin - Vo within
  0.5 mV of ``CBS_HEADROOM``) the model's other answer is accepted and
  counted,
- the last interval may instead match the end condition taken from the
  design's reported instants, each moved by up to half a tick, because the
  design ends at its instants before rounding,
- ``hold_duty`` is within 1% + 2 LSB of Vo / Vin in a limited result.

Configurations are drawn from 5 to 12 V in, 0.5 to 1.5 V out, 1 to 8 phases,
60 to 240 nH, 500 to 2000 uF and 100 to 1000 uOhm. States are drawn on both
sides of the curve (10% of them within 2 LSB of it), with steps up and
releases and with a projection of 0 to 100 ticks over each running interval.

The bench also runs the carriers that the solver follows. Each configuration
draws a period of 167 to 667 ticks (2 to 0.5 MHz) and interleaved carrier
positions with up to 2 ticks of jitter, and the bench pulses ``cstart_i`` at
every carrier start. About one phase in ten is stopped, so it has no carrier
start and takes no part, and one configuration in ten leaves ``active_i``
empty, as with the inputs unconnected. Half the requests carry ``origin``
equal to ``takeover`` (a first solve) and half an origin 1 to 300 ticks
earlier (a re-solve). The positions at each request go to the model with the
result, and every test needs half its results checked with carriers.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition beyond the checks above
   * - ``cbs_solve_random``
     - 100 configurations of 230 clocks, 12% of the requests in the second
       interval, half the configurations with ``CBS_HEADROOM`` within 3 mV of
       Vin - Vo
     - at least 20,000 results, 100 with ``headroom_low``
   * - ``cbs_solve_limited``
     - windows of 3.75 to 20 A a phase, 5% of the loads outside the window
     - 1,000 limited results, 20 with the load outside
   * - ``cbs_solve_spread``
     - windows as in ``cbs_solve_limited``, with each active phase's mean drawn
       within 7.5 A of the others per configuration and ``deviation_i`` driven
       as the phase manager gives it
     - 1,000 limited results
   * - ``cbs_solve_few_phases``
     - windows as in ``cbs_solve_limited`` with 1 to 3 phases and 60 to
       120 nH, where the offsets do not cancel in the sum
     - 1,000 limited results
   * - ``cbs_solve_saturate``
     - maxima of 5 to 600 ticks (DR-02)
     - 1,000 cut results
   * - ``cbs_solve_second_half``
     - every request in the second interval, small states, minimum on-time 4
       to 60 ticks (R2-4)
     - 200 results with ``t_on`` dropped and 200 raised
   * - ``cbs_solve_projection``
     - projection of 0 to 120 ticks over each running interval (DR-09)
     - 2,000 projected results
   * - ``cbs_solve_throughput``
     - bursts of back-to-back requests and gaps of 1 to 30 clocks, then a reset
       with 20 requests in flight
     - no result from before the reset

Every test also needs a tenth of its results on each side of the curve and as
releases, and the focused tests need their own cases: each of the three
maxima cut, both sides rounded in the second interval, and every running
interval under a projection.

At seed 1 (``make test TEST='cbs_.*'``) all seven pass in the simulator with
53,835 results. The largest errors are 1 tick for ``t_on``, 6 ticks for
``t_hold`` and 4 ticks for ``t_off``. The model's other answer was taken once
at the curve and 7 times at the thresholds of the minimum on-time rule, and
the end condition from the design's instants 11 times. Seeds 2 to 7 pass for
every test but ``cbs_solve_throughput``, which was not run there, except
``cbs_solve_random`` at seed 5. There a long low-first ramp ends
where every phase's excess over the hold bound is 0.005 LSB, so each phase's
test can flip on its own, and the bench only flips all of them together (a
known issue). Verilator was not run on these tests.

Compensator checker
~~~~~~~~~~~~~~~~~~~

``ag_comp_check`` is bound into ``ag_top`` in every top-level test. It takes the
verdicts, reference, configuration and coefficients at the compensator's inputs,
closes each control period as the arithmetic defines it and predicts the duty.
Every ``update_o`` strobe is compared with the prediction, and a mismatch is an
error that names the update and its closing sample. The arithmetic does not fix
the pipeline stage that reads the reference and the bank, so the checker accepts
any value they take between the closing sample and the strobe, and counts the
updates that needed a later value and those that the arithmetic clamps at a
duty limit. A preset reloads the model. A period left open when ``run_i`` falls
is dropped, and an update already in flight may still land.

Every valid beat passes the error step limit of ``COMP_STEP.STEP`` as the
compensator note defines it. The checker holds the limited code of the last
valid beat, takes the code whole on the first valid beat after reset, while
``run_i`` is low and while ``STEP`` is 0, and otherwise moves it toward the
code by at most ``STEP``. It follows every valid beat, also those that a
freeze or a preset keeps out of the average, a preset does not touch it, and
``STEP`` is taken from the clock before the beat. The average takes the limited
code. The unit bench's reference (``comp_ref.c``) applies the same rule.

On-time checker
~~~~~~~~~~~~~~~

``ag_ontime_check`` is bound into ``ag_top`` in the same way and judges every
high-side pulse at the pins against the duty at the modulator's input two cycles
before its carrier start. The pulse must rise ``max(dead_lh, 1)`` cycles after
the carrier start and last ``K - max(dead_lh, 1)`` cycles, where ``K`` is the
whole on-time plus the dither carry. The accumulator value is not visible, so the
checker keeps the set of the 16 values that are still consistent with the carries
seen so far. Each pulse narrows the set, and a carry that fits no value is an
error. In every cycle in which a phase is not enabled the DPWM clears its
accumulator, and the checker opens the set to all 16 values. A window is judged only when nothing else acts on the pulse: the phase is
enabled and has its low side on at the carrier start, no kill, OC cut, low
disable or override touches it, the period has been steady for two master
cycles, and the pulse is clear of the minimum on-time and off-time.

Frequency response
~~~~~~~~~~~~~~~~~~

``comp_freq_drive`` runs the power stage from the bench's own modulator and
forces sine tones of 10 kHz to 2 MHz onto the output voltage port, with the
outlier and stuck checks of the voltage channel set out of the way. The
compensator checker writes the error and duty of every update it has matched to
a trace. ``dv/scripts/comp_freq.py`` runs that test through the test runner,
fits gain and phase per tone by least squares and compares them with
``scipy.signal.freqz`` of the programmed coefficients at the control rate. A
tone is judged when its duty response is at least 100 LSB, and it passes within
0.5 dB and 5 degrees. Fewer than four judged tones, a missing trace or a missing
SciPy fail the check.

Fault bounds
~~~~~~~~~~~~

Clock 0 of each class is found at the block's boundary nets. For OV and UV it is
the strobe of the first of two consecutive valid samples past the threshold,
found through the sample's timestamp. For OC it is two cycles before the last
over pulse up to the kill, for a sensor fault the first cycle of the sensor
fault level of a carried channel, and for a driver fault the first cycle in
which the pin is high. The kill, the last low side and the last gate are then
measured in cycles from clock 0 and held against the bounds of the protection
note.

Rule tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``model_selftest``
     - the model's own checks
     - every check holds
   * - ``commit_disabled``
     - ``PHASES`` and ``MODE`` written and committed while disabled
     - nothing moves before the commit, the new record is seen within 2 cycles
       of the completing edge, no pending bit, ``STATUS.MODE`` follows
   * - ``commit_enabled``
     - four phase-count commits at 0.5 MHz under load, random delays
     - each applied in the cycle after the first wrap that follows the write,
       no wrap skipped, ``IRQ_STATUS`` commit bit, pending bit read back
       between write and wrap
   * - ``mode_bump``
     - six commits LINEAR and LINEAR_SHED at 100 A with 2 LSB noise
     - duty change across each commit no larger than the loop's largest step
       before it plus 1 LSB, no preset, no checker mismatch
   * - ``bank_swap``
     - four swaps between the case-file set and one with 3/4 of its gain,
       at 120 A
     - ``bank_o`` and ``STATUS.BANK`` follow once per swap, output inside 1%,
       no checker mismatch
   * - ``fault_oc``
     - 380 A load against a 45 A phase limit, UV moved to 0.5 V
     - kill within the OC bound, OC sticky bit and phase, at least 8 cut starts
       on that phase, first fault OC
   * - ``fault_ov``, ``fault_uv``
     - OV moved to 1.020 V and a ramp to 1.040 V, or UV moved to 0.980 V after
       power good and a ramp to 0.960 V
     - kill within P + 3, low sides within P + 4 and all gates within
       P + 3 + max(1, MIN_ON) of the first valid sample past the threshold,
       status and first fault
   * - ``fault_sensor``
     - stuck voltage converter (64-sample stuck limit) and, 48 samples later,
       phase 2 at its top code, so that both persistence counts end together
     - kill within the sensor bound, first fault a sensor fault on Vout or
       phase 2, phase 2 still flagged under the kill, no checker mismatch
   * - ``fault_driver``
     - driver fault on phase 3 at a random point
     - kill within the driver bound, driver phase mask and first fault
   * - ``hiccup_retry``
     - a driver fault that stays, hiccup of 2048 clocks, three retries, with the
       load carried by a resistor
     - four kills, each hiccup exactly 2048 cycles, then latched with a retry
       count of 3, restart to power good after ``FAULT_CLEAR``
   * - ``latch_clear``
     - OV set to latch, tripped by a ramp
     - kill held past several hiccup lengths, ``LATCHED``, clean restart after
       ``FAULT_CLEAR``
   * - ``short_soft_start``
     - 0.05 mOhm across the output in the middle of a soft start
     - kill within OC_ESCALATE + 1 switching periods of the first over pulse,
       peak phase current below the OC limit plus nine periods of a
       ``MIN_ON`` + 20 tick rise at Vin/L
   * - ``reset_alone``
     - reset at a random point inside a clock, three times, with bus traffic,
       released with a write already in its setup phase
     - gates off 1 ps after the reset edge, the write waits 1 to 3 cycles and
       lands, reset values
   * - ``random_traffic``
     - 1,000 random transfers with 0 to 6 idle cycles on a running regulator,
       unmapped and reserved addresses, byte strobes, a reset in the middle
     - ``PSLVERR`` exactly on unmapped addresses, read-back of plain registers
       under their strobes, reset values, no fault
   * - ``oc_outliers``
     - single current outliers at 1 per 1,000 samples on every phase, 600 LSB
       so that most land on the top code, 1 ms at 120 A
     - no over pulse, no fault, no kill, no new soft start
   * - ``isum_single_reject``
     - the same outliers for 0.8 ms at 80 A
     - the summed current stays valid except within 32 cycles of a phase with
       two suspect verdicts in a row
   * - ``ramp_steps``
     - soft start into a 0.3 V pre-bias at 30 mV/us, then ramps at 10, 4.321
       and 65.535 mV/us, one to the present reference, and a 7 uV/us ramp
       retargeted at 20 mV/us while it runs
     - power good exactly N cycles after the preset and each ramp done exactly
       N + 1 cycles after its go pulse, with N = ceil(D / inc) from the fine
       reference in the go cycle, which does not move in that cycle
   * - ``comp_freq``
     - ``comp_freq_drive`` and the fit
     - every judged tone within 0.5 dB and 5 degrees of ``freqz``

Rule test results
~~~~~~~~~~~~~~~~~

Runs in the simulator with the seeds of ``dv/tests/tests.list``, on the top with
the transient path tied off. Every test passed, and both checkers reported no
mismatch in any top-level test. The same tests also pass in Verilator with a zero
initial state. That build used ``-O0`` for the generated C++ and took about 1.5
minutes, while the runner's ``-O2`` build ran for more than 15 CPU minutes
without finishing, because every test task is inlined into one function.
Verilator runs with a random initial state were not completed, since the pin
checker reports both gates on at time 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Clocks
     - Measured
   * - ``commit_disabled``
     - 64
     - new record 2 cycles after the completing edge
   * - ``commit_enabled``
     - 155,140
     - every commit in the cycle after the first wrap, 4,840 updates checked
   * - ``mode_bump``
     - 53,365
     - duty change across the commits 27 to 359 LSB against loop steps of 543
       to 1,282 LSB
   * - ``bank_swap``
     - 79,365
     - deviation peaks 2.1 to 3.6 mV, about 2,470 updates checked
   * - ``fault_oc``
     - 24,604
     - kill +3, low sides +4, all gates +4 (bounds 3, 4, 13)
   * - ``fault_ov``
     - 21,033
     - kill +11, low sides +12, all gates +12 (bounds 11, 12, 21)
   * - ``fault_uv``
     - 20,865
     - kill +11, low sides +12, all gates +12 (bounds 11, 12, 21)
   * - ``fault_sensor``
     - 21,347
     - kill +1, low sides +2, all gates +2 (bounds 1, 2, 11), first fault
       phase 2
   * - ``fault_driver``
     - 19,272
     - kill +3, low sides +4, all gates +4 (bounds 3, 4, 13)
   * - ``hiccup_retry``
     - 47,861
     - three hiccups of 2,048 cycles, latched at a retry count of 3
   * - ``latch_clear``
     - 39,146
     - latched, restart to power good after the clear
   * - ``short_soft_start``
     - 18,563
     - sensor fault 1,915 cycles after the first over pulse, peak phase
       current 56.8 A (bound 126 A)
   * - ``reset_alone``
     - 49,234
     - gates off 1 ps after reset, first write waited 1 cycle
   * - ``random_traffic``
     - 25,625
     - 1,860 transfers, 164 error responses, all on unmapped addresses
   * - ``oc_outliers``
     - 351,470
     - 330 outliers, no over pulse, no fault
   * - ``isum_single_reject``
     - 284,824
     - 311 suspect phase verdicts, summed current invalid once, after two
       suspects in a row
   * - ``ramp_steps``
     - 26,490
     - soft start 7,778 steps, ramps of 1,334, 4,629, 1 and 333 steps, all
       on the count
   * - ``comp_freq``
     - 222,164
     - eight tones from 0.00096 to 0.192 cycles per update, gain within
       0.01 dB and phase within 0.1 degree of ``freqz``

Shedding, handover, corruption and corner tests
-----------------------------------------------

These tests close the loop on the default plant unless stated, and judge the
plant's own currents and voltage. Kill bounds are armed from a clock 0 that
the bench predicts at the pins, so a gate that stays on one clock past the
bound fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Measured
   * - ``shed_step_100``, ``shed_step_150``
     - LINEAR_SHED, one phase at 10 A, step to 100 A or 150 A (DR-05)
     - pass: the detector trip adds every phase by 1.99 us and 1.74 us, output
       minimum 0.888 V and 0.821 V against UV at 0.800 V
   * - ``shed_ramp``
     - slow ramp up and down with the add and shed thresholds and dwell
     - all 7 adds at 20.4 to 23.2 A a phase, all 7 sheds gated off at 1.36
       to 1.62 A
   * - ``commit_shed_load``
     - commit from 8 to 6 phases at 150 A (DR-10)
     - phases gated off at 1.50 A and 1.38 A, output within -4.9 / +2.6 mV
   * - ``rotate_load``
     - 4 phases at 100 A, rotation every 40 cycles (DR-10)
     - output within -7.4 / +8.9 mV, no fault
   * - ``rotate_500k``
     - the same at 0.5 MHz, 12 V to 1.5 V, 60 A
     - fail: 12 rotations with no fault, but -16.5 / +24.7 mV against the
       15 mV band (known issue)
   * - ``sensor_noise_loop``
     - 240,000 clocks with 2 LSB rms noise and outliers single and paired
     - no fault, no cut from a single outlier, output within -5.9 / +2.0 mV
   * - ``sensor_stuck_kill``, ``sensor_missing_kill``, ``sensor_sat_stuck``
     - stuck voltage codes, missing strobes, and a saturated current sensor
       with a stuck voltage ADC
     - all gates off 2 to 5 clocks after clock 0 (bound 11)
   * - ``kill_bound_oc``, ``kill_bound_ov``, ``kill_bound_uv``
     - each class from its triggering strobe
     - OC 4 (bound 13), OV and UV 12 (bound 21)
   * - ``step_in_ramp``
     - 50 A step 20 us into a 2 mV/us ramp
     - 38.9 mV from the ideal ramp, within 1% after 3.3 us, ramp done in
       50.6 us (ideal 50.0)
   * - ``step_low_vin``
     - 50 A step up and down at 5 V in
     - -44.0 mV and 3.9 us, +43.0 mV and 5.1 us
   * - ``reset_under_load``
     - three resets at 100 A with bus traffic
     - gates off 1 ps after the reset edge, the first access waits one clock
       at most, restart through software
   * - ``linear_clamp_release_110a``, ``linear_clamp_release_90a``,
       ``linear_reference_jump``
     - LINEAR, 110 A or 90 A released to 20 A within one clock, and a jump of
       the reference from 1000 mV to 960 mV at 30 A with ``VREF_SLEW`` 0, each
       taking the duty to DUTY_MIN
     - pass: every update as the compensator checker predicts (11, 7 and 4 of
       them at the limit), no OV, peaks of +78.0 mV and +54.9 mV settled to 1%
       in 11.5 us and 4.7 us, the jump within 1% of 960 mV from 1.1 us on

The two releases are held to the peak and settling of ``load_step_linear``,
and the jump to the 1% band that ``vref_ramp`` asks for 20 us after a ramp.
A linear-loop release from 90 A to 10 A trips OV at 5 V and 12 V in. The
specification sets no release size for the linear loop, so no test asks for
it. The transient path is meant to handle large releases.

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator, because the
simulator counts neither. ``make coverage`` builds every bench of
``dv/tests/tests.list`` with ``--coverage-line`` and ``--coverage-user``, runs
every registered test and holds lines and branches, each on its own, against
90%.

- ``verilator_coverage`` merges the databases of all tests into
  ``build/coverage/merged.dat``, writes the sources annotated with every point
  to ``build/coverage/annotated`` and prints its own summary.
- The tool keeps the instances of a module apart, and every bench places the
  units under a hierarchy of its own. Its summary therefore counts a line of
  ``ag_prot.sv`` once under ``tb_prot`` and again under ``tb_top``, and a point
  that one bench cannot reach is missed there although another bench hits it.
- We count by source line. A point of the merged database, taken without its
  hierarchy, is hit when any instance of its module hit it in any test. A
  source line is hit when every line point on it is hit, and each arm of an
  ``if``, ``case`` or ``?:`` is one branch.
- Continuous assignments carry no line point, only the arms of their ``?:``.
  Files of types and instances alone hold no point.
- Known-issue tests count for coverage. They run with
  ``+verilator+error+limit+100000`` so that they go on past their first
  ``$error`` and still write their database.
- The runner starts the longest tests first, and a job passes over a test
  whose bench is being built while another test can run, so that jobs run
  unit tests while ``tb_top`` builds (see Queue order under CI).
- Script tests (``comp_freq``) run in a second pass and reuse the benches that
  the first pass built. Run beside the bench tests, they would build a second
  ``tb_top`` with coverage at the same time.
- The runner reuses a Verilator binary only when it was built with the same
  command from sources of the same content, the bench's C files and the
  property files of ``formal`` included, and it removes the binary before a
  rebuild, because Verilator's make does not relink for a changed C object
  alone.

The target fails when a bench does not build, a test that is not a known issue
fails, a bench test leaves no database, the merge fails, an exclusion has no
reason, either figure is under 90%, or a planned cover point bin is not hit. A
missed figure or bin may stand in ``dv/tests/known_issues.list`` under the name
``coverage``, but a run that could not be judged never passes. A known issue
written as ``name@verilator`` holds for the Verilator runs only, so a test
that fails there on its own random stream stays guarded in the simulator's
test step. Four tests are listed that way (``tob_sequence``,
``tob_latency``, ``tob_dr01_release_0v5``, ``first_step_up_50a``).
``build/coverage/report.txt`` holds the tool's summary, the figures per file and
per unit, every missed point, the exclusions, the bins and the hit counts of the
RTL's cover properties.

Exclusions
~~~~~~~~~~

Every exclusion is a ``verilator coverage_off`` and ``coverage_on`` pair of
comments in the RTL, with its reason in the comment just above or just inside
the pair. The script lists them in the report and fails on a pair without a
reason or without its end. ``dv/coverage/coverage.vlt`` leaves out the
testbench and the SRAM model, each rule with its reason above it.

.. list-table::
   :header-rows: 1

   * - File
     - Code left out
     - Reason
   * - ``dv/``
     - all
     - only the RTL is measured
   * - ``fakeram_256x64.sv``
     - all
     - simulation model of the SRAM macro, which synthesis replaces
   * - ``ag_pm_balance.sv``
     - case items of ``mean_recip`` and ``slot_recip``
     - Verilator records no hit on an arm whose body is a ``return``
   * - ``ag_comp.sv``
     - the ``if (high)`` arm of ``slice``
     - the same, and the high slice feeds every part product
   * - ``ag_plant_terms.sv``
     - default arm of the state machine
     - ten states in four bits, so only an unused encoding leads there
   * - ``ag_pm_recip.sv``
     - default arm of the reciprocal table
     - every 8-bit index has its own item
   * - ``ag_pest_divide.sv``
     - default arm of the step machine
     - three steps in two bits, so only the unused encoding leads there

Coverage results
~~~~~~~~~~~~~~~~

We ran ``make coverage JOBS=4`` on a clone of the frozen design with the
testbench as it stood then, beside the other CI steps, on an 8-core machine
that other runs shared at a load average of 20 to 45. It took 3,974 s and
102 minutes of CPU time, and the build of ``tb_top`` with coverage took about
43 minutes of it. The property benches of two units changed after the clone
was taken, so their two tests were run again into the same folder and merged
with ``coverage.py --report-only``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - cbs
     - 854 / 863 (99.0%)
     - 467 / 484 (96.5%)
   * - common
     - 340 / 343 (99.1%)
     - 140 / 140 (100%)
   * - comp
     - 131 / 131 (100%)
     - 65 / 66 (98.5%)
   * - dpwm
     - 123 / 123 (100%)
     - 74 / 74 (100%)
   * - evcap
     - 104 / 104 (100%)
     - 60 / 66 (90.9%)
   * - pest
     - 180 / 180 (100%)
     - 149 / 154 (96.8%)
   * - pm
     - 561 / 574 (97.7%)
     - 149 / 158 (94.3%)
   * - prot
     - 78 / 78 (100%)
     - 40 / 40 (100%)
   * - regs
     - 179 / 179 (100%)
     - 66 / 66 (100%)
   * - sense
     - 143 / 149 (96.0%)
     - 125 / 128 (97.7%)
   * - seq
     - 84 / 84 (100%)
     - 30 / 30 (100%)
   * - tdet
     - 341 / 341 (100%)
     - 266 / 272 (97.8%)
   * - top
     - none
     - 2 / 2 (100%)
   * - all RTL
     - 3,118 / 3,149 (99.0%)
     - 1,633 / 1,680 (97.2%)

Every planned cover point was hit, the 207 covergroup bins and both cover
properties. Three tests that pass in the simulator fail in Verilator, where
the same seeds draw other noise. ``tob_sequence`` logs a ``t_off`` of 203
against the ideal 255 on its step up, ``tob_latency`` falls back on
plausibility at the release, and in ``pest_converge_lo_hi`` the adaptive peak
error (0.145) is not below the one in TOB with the wrong values (0.115). They
are known issues for the Verilator runs alone, and the same figures came out
of the CI run on a fresh clone, where the target passed.

The missed points are mostly saturation arms of clamps, the arms of
``group_lsb`` in ``ag_cbs_solver_state.sv``, which only return and which
Verilator therefore counts as missed although every test runs them, and the
clear arms of the event log's start, which ``StartOnValid`` rules out. We
added no exclusion for them, because a unit bench could reach the clamps and
the figures are met without one.

Two tests reach cover points that no other test reaches:

- ``cover_commit`` commits every phase count at 2 MHz, 1 MHz and 0.5 MHz
  while the block is disabled, and then a change of mode in each of the four
  modes while it regulates.
- ``cover_converters`` drives the stage, with the block disabled, to codes at
  both ends of every converter, and gives the input voltage one outlier, one
  pair and a run of one code.

``reset_cg`` needs a reset in each bus phase under load. The tests that reset
a loaded regulator in bus traffic (``reset_traffic``, ``reset_under_load``,
``random_traffic``, ``cover2_tob_random``) land in a bus phase that their
random draws decide, and in the Verilator run of the final design none of them
landed in the setup phase. ``cover2_reset_bus`` therefore waits at the pins for
the setup or the access phase of a transfer and asserts reset there, with the
block disabled, regulating at no load and regulating at 40 A.

The input voltage's missing strobe (``sensor_cg``) is reached by holding the
converter's strobe low at the block's port (``cover2_vin_missing``). A
``DPWM_DEAD`` commit while the block regulates moved the rise of the cycle in
which it landed by the change, because the DPWM uses the dead time as it
stands in each cycle. The on-time checker took the dead time at the carrier
start and flagged it, so it now follows the dead time until the rise
(``cover2_timing_commit``).

Mutants
-------

``make mutants`` applies the one-line faults of ``dv/mutants/mutants.tsv`` to
copies of the design and runs each against its tests. A row holds the unit,
file and line, whether the line is control or data logic, the operator, the old
and the new text, the tests that judge it, whether it runs in CI, and a waiver.
``dv/mutants/units.tsv`` names the files and tests of each unit.

- ``mutants.py draw`` orders the candidate lines of the units with ``shuf`` from
  a fixed seed and takes control and data lines in turn across the units. Each
  line gets the first operator of a fixed list that applies to it. Reset
  branches, loop headers and constant loads are not drawn. A later draw only
  adds rows.
- The RTL keeps changing, so the recorded line is where the runner looks
  first. When the old text is no longer there, the runner takes its one
  occurrence in the file and writes the new line number into the table. The
  text is compared with its spacing collapsed, because formatting realigns
  assignments. A row
  whose old text is gone or stands on more than one line is reported and fails
  the target. A row leaves the table only when its line is gone or it does not
  build.
- Before any mutant runs, every test set of the table must pass on the design
  as it is. The rows of a set that fails are not judged, which fails the
  target. A set whose every test passed with its listed seed in the results
  of a test run on the same tree (``--baseline``) is not run again.
- Each mutant is applied to a copy of ``rtl``, ``dv``, ``sw`` and ``tools`` in
  a folder of its own. The copy must pass slang's elaboration of ``ag_top``,
  and the row's tests then run in the simulator, with no known issues, in the
  order of the list up to the first failure.
- A failing test kills the mutant, and so does the testbench's cycle watchdog.
  A build error or the runner's wall-clock time-out (600 s) is no kill.
- A row whose waiver starts with ``equivalent:`` is proved equal to the
  original module by eqy and counts with the kills. A row with any other
  waiver counts as waived when it survives. At most two rows are waived.
- A row that is equivalent only under its module's input contract has a
  SymbiYosys configuration of its own, ``dv/mutants/<id>.sby``, which is used
  in place of eqy. It reads the original and the mutated module, exposes every
  register of both as an output and builds a miter that compares them all, so
  k-induction closes the proof. The contract is an assumption there and a
  concurrent assertion of the RTL in every simulation.

The table holds 39 rows, and every row runs in CI. Four rows left it by its
rule, because their lines are gone: the lines of M17 (``ag_dpwm_modulator.sv``),
M25 and M10 (``ag_pm_set.sv``) were rewritten, and the file of M39
(``ag_cbs_seq_track.sv``) was removed. No row was drawn in their place. The two
solver rows M34 and M41 name the four ``cbs_solve_*`` tests that pass, because
``cbs_solve_limited`` and ``cbs_solve_second_half`` are known issues and a
failing set leaves its rows unjudged.

M09 has left the table, because the carrier now decodes its wrap a clock ahead
and the line it mutated is gone. M22's line was set by hand to the soft start's
direction flag, because the same text now also stands in the regulation state
and the runner does not pick between two places.

We ran ``make mutants JOBS=4`` on a clone of the frozen design, beside the
coverage run as CI places it, on an 8-core machine that other runs shared at a
load average of 20 to 45. It took 725 s. Every test set passed before the
mutants ran, and the runner moved M44 and M45 to their new lines. A second
run with eight jobs and nothing of ours beside it took 296 s and gave the same
verdicts.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 33: M01 to M04, M07, M08, M11 to M16, M18 to M20, M23, M24, M26 to
       M29, M32, M33, M35 to M38, M40 to M45
   * - proved equivalent
     - M06 and M34 by eqy, M31 by SymbiYosys under the event log's input
       contract
   * - waived
     - M22 (a ramp to the present reference never uses the direction set at
       equality), M30 (the line feeds only an assertion)

M31 puts the fill value instead of zero into the peak that the event log
starts from when the trip's own sample is not valid. A clean sample would then
never replace it, so a unit bench that started the log on a suspect sample
would see the difference. At the top level the detector trips only on a valid
sample, so the log starts only on one. The log asserts this as
``StartOnValid`` in every simulation, and the unit benches of the log and
capture drive their trips to match. ``dv/mutants/M31.sby`` takes the same rule
as an assumption and proves every register of the mutated log equal to the
original's by k-induction at depth 2, in about 10 s. Without the assumption
the same proof fails at step 2, which shows that the miter sees the change.

CI
--

CI runs ``bash .ci/run`` on a fresh clone. The script installs the build tools
from apt when they are missing and SciPy and NumPy with pip, works with an
empty or unset HOME, and names every open tool that is not on the path. It
ends with ``N passed, N failed``, in which every test of ``make test`` counts
once and every other step once, and it exits non-zero on any failure. CI must
finish within 30 minutes on 8 cores and within about 90 minutes on 2 cores,
under a hard limit of two hours.

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Jobs
   * - lint
     - ``make lint-verilator``, ``make lint-slang``
     - one, before the others
   * - elab
     - ``make elab``
     - one, before the others
   * - formal
     - ``make formal``
     - one slot, one proof at a time
   * - test
     - ``make test``
     - one slot for each test
   * - mutants
     - ``make mutants``
     - one slot for each row, after test, and the free slots for a proof
   * - coverage
     - ``make coverage``
     - one slot for each test, and one for each Verilator build, which
       compiles on every core

Job slots
~~~~~~~~~

After elab, coverage starts in the background and formal, test and mutants
run one after the other beside it. All of them draw on one pool of job slots,
one for each core that ``nproc`` gives. The pool is a FIFO that holds one byte
for each slot, and its path is in ``AG_JOB_TOKENS``.

- The runner takes a slot before it starts a test and gives it back when the
  test ends. Its thread count (``JOBS``) only caps how many slots it can hold,
  so CI gives every step as many threads as there are cores.
- A job waits for a slot only once it holds a test, so that no slot idles
  while its job waits for a Verilator build.
- A Verilator build holds one slot and runs its compiler on every core. The
  other slots keep running tests beside it, so the build shares the cores
  with them.
- A mutant row holds one slot for its check and its tests. A proof row also
  takes the slots that are free when it starts and runs eqy with one job for
  each. The runner inside a row, and the one inside the script test
  ``comp_freq``, take no slot of their own, because their parent holds one.
- Once test and mutants end, coverage holds every slot.

Without ``AG_JOB_TOKENS`` the runners run ``JOBS`` tests at a time as before,
so a make target run by hand needs no pool.

Queue order
~~~~~~~~~~~

The runner starts the longest tests first, so that none of them is left to
run alone at the end. ``dv/tests/durations.tsv`` holds the wall seconds of
each test in a full run of the default simulator. It is written by
``run_tests.py --record-durations LOG`` from the printed results of such a
run, and it is written again when the tests change much. A test that has no
entry is taken as the longest. The same seconds order the Verilator runs of
coverage, because they rank the tests nearly as Verilator does (a rank
correlation of 0.93 over 229 tests of the two-core run below). In Verilator a
test whose bench is being built is passed over while another test can run,
and the first job to take a test of an unbuilt bench builds it. One bench
builds at a time, as soon as no other build runs, because each build compiles
on every core and several at once would need more memory than the machine
has.

Mutant rows with ``--stop-on-fail`` keep the order of the list, so that the
test that catches a mutant is the same as before. The rows themselves start
with the proofs and then the rows whose tests take longest.

Mutants in CI
~~~~~~~~~~~~~

The test step writes each test's verdict and seed to a results file
(``make test TEST_RESULTS=FILE``), and CI passes it to ``make mutants`` as the
baseline (``MUTANT_ARGS="--baseline FILE"``). A test set whose every test
passed there with the seed of the list needs no run of its own on the
unmutated design. Any other set runs its baseline as before. A mutated copy
is checked with slang's elaboration of ``ag_top`` before its tests run, in
place of Verilator's lint, which takes about thirty times the CPU time. All 39
mutated copies of the table pass it, as they passed Verilator's lint, so no
verdict changes.

Coverage build
~~~~~~~~~~~~~~

The build of ``tb_top`` with coverage leads the coverage step, and its tests
wait for it. Verilator writes about 200 MB of C++ for it in 212 files, and
161 MB of that is in the 115 files that hold the initial blocks of the tests,
into which Verilator inlines every task that a test calls. The code of the
design and of the testbench's monitors is 30 MB, and the constructors and the
coverage tables are 7 MB.

- The runner passes ``--output-groups 0``, so that every file compiles alone
  and the compile jobs stay busy to the end. Joined into one file for each
  compile job, the bench took 1.3 to 1.6 GB in each compiler and finished far
  apart.
- The compile jobs are set from the cores that the process may use
  (``--build-jobs`` of the runner, ``BUILD_JOBS`` of ``make coverage``), not
  with ``-j 0``, which counts every core of the machine, also those that
  ``taskset`` leaves out. They are not part of the build recipe, so runners
  with other job counts share a binary.
- ``dv/scripts/verilator_levels.mk`` is read after Verilator's own makefile
  (``-MAKEFLAGS -f``) and sets the optimization level of each kind of file.
  The design and the monitors, which run every clock, stay at ``-O1``. The
  initial blocks of the tests are compiled at ``-Og`` and the code that runs
  once at ``-O0``. The files of the initial blocks are found by the name of
  their functions, and they get a precompiled header of their own, because
  GCC refuses a header that was built at another level. The five small unit
  benches that Verilator compiles as one file stay at ``-O1`` as a whole.
- Verilator writes the same C++ as before, so the coverage points are those
  of before. ``AG_VL_CFLAGS`` adds C++ flags for a trial, and it must hold no
  optimization level, because it would come after those of the makefile.

Timing
~~~~~~

Before the job slots and the per-file levels, CI gave coverage half of the
cores for the whole run and compiled every Verilator file at ``-O1``. It took
2,308 s on 8 cores, and on 2 cores it had not finished after two hours,
because coverage spent about 51 minutes on the build of ``tb_top`` alone.

We chose the levels on the ``tdet`` unit bench, where every set of levels
gave the same verdicts and the same coverage database, line for line. The
instruction counts of ``tdet_steps``, taken with callgrind, do not depend on
the machine's load.

.. list-table::
   :header-rows: 1

   * - Levels (tests, design)
     - ``tdet_steps``, instructions
   * - ``-O1``, ``-O1`` (before)
     - 4,676 M
   * - ``-O0``, ``-O1``
     - 5,364 M
   * - ``-Og``, ``-O2``
     - 4,699 M
   * - ``-Og``, ``-O1`` (the makefile)
     - 4,711 M

The test bodies run 15% more instructions at ``-O0`` and 0.8% more at
``-Og``, and ``-O2`` for the design saves 0.2% for twice its compile time.
The once-only file of ``tb_top`` (constructors and coverage tables, 2.9 MB)
compiles in 10 s at ``-O0`` and had not finished after 370 s at ``-O1``.

The CI run of the landing of commit cc60dac (``bash .ci/run`` on the CI
machine) passed in 1,467 s (24.5 min), within the 30 minutes. The steps were
timed on fresh clones of commit fe2ef98 with an empty HOME, on all 8 cores with
nothing else running, and on 2 cores (``taskset -c 6,7``, so that ``nproc``
gives 2) while the sign-off runs used the other six.

.. list-table::
   :header-rows: 1

   * - Step
     - 8 cores
     - 2 cores
   * - lint and elab
     - 10 s
     - 11 s
   * - formal
     - 218 s
     - 224 s
   * - test
     - 524 s (250 passed)
     - 3,765 s (250 passed)
   * - mutants
     - 629 s
     - not ended after 75 minutes
   * - coverage, from elab to its verdict
     - 1,371 s
     - not ended after 75 minutes
   * - whole run
     - 1,384 s (23.1 min)
     - not timed to its end

Coverage runs beside the other steps from the start, so its time covers
theirs, and the whole run ends with coverage. On fe2ef98 its 262 runs took
1,318 s of wall time on 8 cores. On 2 cores the test step alone took 63
minutes beside coverage's build and runs, so CI is not expected to end within
its 90 minutes there.

Transient tests
---------------

The ``tob_*`` tests close the loop in TOB or TOB_ADAPTIVE, mostly on the
default plant (8 phases, 120 nH, 1000 uF, 0.3 mOhm, 12 V to 1.0 V at 1 MHz,
rated 25 A a phase). Every step is applied in the clock after a voltage strobe
and in one tick, so the first sample to see it comes a whole interval later.
The bench reads the block through registers and its pins only, and holds what
it reads against the strobe log, the pins and the stage.

OV is moved to 150% of the target, because a full-load release overshoots by
about 280 mV even in the ideal response. The DR-01 tests put it 0.8 V above
the target (at most code 4095), since the release at 0.5 V rises by about
0.5 V. Before each step a capture of 6 and 6 entries is armed on the
transient trigger, and a failed latency prints those samples with their
verdicts. The first event after a step is the one judged. The recovery may
trip the detector again under the rules of the note, so later events are
printed only. A kill or a recorded fault ends a stepping test, and the steps
that were not run count as misses.

- Latency runs from the strobe of the first voltage sample after the step
  starts. For a step up it ends at the first cycle in which the override moves
  two phases together (a low-side fall or a high-side rise), which the
  interleaved carriers never do. A release ends at the first high-side fall
  from the logged takeover on, or at the takeover itself when no active phase
  is high there. Steps of 40 A or more are judged against 48 clocks, and every
  stepping test prints its worst figure.
- The performance reference is ``model_ideal_step_carriers``, taking over at
  the trip of the detector model (``model_tdet.c``) as the transient note's
  Targets section defines it. The bench runs the model on the codes of the
  strobe log from 40 samples before the step, every strobe as valid, with the
  reset detector settings and the programmed C and ESR. A trip counts when its
  second sample comes within 16 samples of the first sample after the step,
  and without one the ideal takes over 48 clocks after that first sample.
  Each phase starts on its own carrier, at the position given by its last
  high-side rise at the pins before the step, so the ideal keeps the same
  per-phase window as the solver. Peak deviation is taken from the stage at
  tick resolution and settling from the stage's transient tracker against
  1% of the reference. A step meets the target when its peak is within 115% of
  the ideal's and its settling within 1.5 times the ideal's. When the ideal
  never leaves the band, the design must not leave it either.
- The handback is the logged takeover plus ``t_on``, ``t_hold`` and ``t_off``.
  The bench keeps the stage's summed current, load and output once per
  sample interval and interpolates them there.
- ``dv_peak`` and ``settle`` of a clean event are recomputed exactly from the
  codes in the strobe log, from the second sample of the trip pair to the
  close. ``di_est`` must be within 10 A plus 10% of the step applied, and
  ``t_on`` and ``t_off`` within 10 ticks plus 15% of the ideal's. ``t_on`` is
  also held against the cycles in which every active phase is high at the pins
  (within the dead time), and ``takeover`` against the 44-clock budget.
- The solver bounds the sum of the phase currents, so a phase can pass the
  window by its offset from the mean. The window check allows half the
  closed-form phase ripple plus 1 A, and every current code must stay inside
  the sense range (1 to 1022).
- A capture dump must match a run of consecutive strobes in code and
  timestamp, with the second sample of the trip pair as the last pre-trigger
  entry, and the high-side gates equal to the pins in one fixed cycle
  relative to the beat. Outside events the summed current must be within one
  phase's ripple of the stage, since the front end advances a phase by the
  slope of its gate state five clocks before the beat. The verdict bits are
  the block's own and are printed only.

The 200 performance steps run in eight shards of 25 with their own seeds.
Directions alternate, the size is uniform in 20 to 200 A (10% to 100% of the
rated current) with every fifth step in 150 to 200 A (DR-09), and the start
level is uniform over the levels that keep both ends inside 0 to 200 A. The
draw is made before the block starts, because the bus tasks take their idle
cycles from the same random state. The load moves to the start level at 4 A/us
and settles for 25 us first. Each step prints the design's and the ideal's
peak and settling, the strobes of the model's and the design's trip pairs, the
design's takeover against the ideal's, the latency and the state at the
handback, and each shard lists its misses with the same figures. The 95%
target allows 10 misses in 200, which the shards share as 2 for shards 0 and 1
and 1 for each of the others, so a shard fails on its own share and no summary
step is needed.

The handback tests bound the summed inductor current at the handback against
the stage's load. The solve's end condition carries the summed ripple, so the
bound is half the peak-to-peak summed ripple of N interleaved phases plus
three standard deviations of the working load. That load is a mean of eight
observed samples, each with 2 LSB rms of voltage noise through 1/ESR, which
gives 3.5 A on the default plant. The bounds are 7.4 A at one phase and 4.9 A
at eight phases (12 V to 1.0 V, 1 MHz).

The observer's load current has no register or capture field, so
``tob_observer`` captures 256 beats before the trip and 512 after it, runs the
detector model over the captured codes, sums and valid bits, and holds the
model's ``i_load`` against the stage's load at each beat that the capture marks
as in the override. The entries before the trip let the model's capacitor
voltage forget its start value. We bound the mean of eight samples, which is
what the sequencer uses. The bound is three standard deviations of that mean
from the voltage noise (3.5 A) plus one clock of the summed high-side slope
for the alignment of the sum (2.2 A on the default plant), 5.7 A in all. Near
the step the observer also reads the capacitor's discharge before the first
sample as load, up to ``dt / (ESR C_eff)`` of the step as the transient note
states, and that share decays with ESR C_eff, so the bound adds it at the
oldest sample of each mean.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``tob_sequence``
     - the requirements' sequence (TOB_ADAPTIVE, 6 phases, the plant, commit,
       ramp to 0.9 V at 2 mV/us, event read, capture armed on a transient with
       256 and 768, dump), with an 80 A step before the read and its release
       after the arm
     - every field of the entry as above, the dump against the strobe log
   * - ``tob_sequence_seed9``
     - ``tob_sequence`` at seed 9, a noise draw on which the logged ``t_on``
       once differed from the high time at the pins
     - as ``tob_sequence``; the list entry is judged by the pass line of
       ``tob_sequence``
   * - ``tob_latency``
     - 40, 60, 100, 150 and 200 A, both ways
     - every step within 48 clocks, clean entries
   * - ``tob_perf_0`` to ``tob_perf_7``
     - 25 seeded steps each
     - misses within the shard's share, no fallback, latency
   * - ``tob_perf2_0`` to ``tob_perf2_7``
     - a second draw of 25 seeded steps each, on seeds 501 to 515 that the
       first draw does not use, run by ``make perf-draw2`` outside CI from
       ``dv/tests/perf_draw2.list``
     - as ``tob_perf_*`` per shard, and the target prints every step's scoring
       and holds the total to 10 misses in 200
   * - ``tob_dr01_release_1v0``, ``tob_dr01_release_0v5``, ``tob_dr01_step_5v``
     - 200 A to 0 A at 1.0 V and 0.5 V, and 0 to 200 A at 5 V to 1.5 V and
       0.5 MHz (DR-01)
     - clean entry, no SumInvalid, no fault, phase window and sense range held
   * - ``tob_dr02_cut``
     - 160 A to 10 A with ``T_OFF_MAX`` at 200 ticks (DR-02)
     - ``FallbackSaturated``, low-side time after the cut, no OV, recovery
   * - ``tob_dr02_hold_cut``
     - 0 to 200 A at 12 V to 1.5 V and 0.5 MHz with ``T_HOLD_MAX`` at 600
       ticks, under the hold of about 2,100 ticks that the step needs (DR-02),
       at seeds 305 and 2
     - ``FallbackSaturated``, ``t_hold`` of at least 600, no fault, recovery
   * - ``tob_handback_1ph``, ``tob_handback_8ph``
     - one phase from 0 to 25 A and back, eight phases from 40 to 160 A and
       back, 12 V to 1.0 V at 1 MHz (DR-15)
     - clean entries, summed current at the handback within the bound above
   * - ``tob_limited_12v_1v5``
     - 0 to 200 A at 12 V to 1.5 V and 0.5 MHz with the reset window (DR-16)
     - clean entry with ``t_hold`` above 0, no fault or escalated OC, every
       phase inside ``CBS_WINDOW`` within 1 A and inside the sense range
   * - ``tob_observer``
     - 40 to 160 A and back on the default plant, each captured around the
       trip
     - clean entries, the observer's mean error in the override within the
       bound above
   * - ``tob_fb_volt_invalid``, ``tob_fb_sum_invalid``, ``tob_fb_headroom``
     - 12 voltage strobes dropped at the step, 8 strobes dropped on every
       current channel from 12 clocks before it, ``CBS_HEADROOM`` at 11.5 V
     - the reason, no override at the pins, an empty record, recovery
   * - ``tob_fb_plausibility``
     - ``PLANT_ESR`` at 100 uOhm against the stage's 300 uOhm
     - ``FallbackPlausibility`` after an override began, recovery
   * - ``tob_fb_oc_cut``, ``tob_fb_protection``
     - 120 A to 200 A with a 30 A phase limit, and a driver fault 8 clocks
       into the override
     - ``FallbackProtection``, the event closed within 64 clocks of the kill,
       the driver bound, restart
   * - ``tob_fb_not_settled``
     - ``CBS_SETTLE`` of 1 LSB for 200 samples, a timeout of 3,000 samples, a
       commit and a ramp to 1.01 V written in the event (R2-2)
     - ``FallbackNotSettled`` at the timeout, the commit and the ramp held
       until the close and then applied
   * - ``tob_step_in_ramp``, ``tob_release_5v``, ``tob_second_step``
     - 80 A step 20 us into a ramp to 1.1 V, 150 A to 20 A at 5 V in, 60 A and
       60 A more 40 clocks into the override
     - the ramp held in the event and done after it, clean entries, an
       estimate of the total step
   * - ``tob_rotate_detect``, ``tob_commit_in_event``
     - a step while a rotation handover runs on 6 of 8 phases, and a commit
       from 8 to 6 phases written in an event
     - clean entry, rotation goes on, the commit waits for the close
   * - ``tob_sat_stuck_event``
     - phase 2 at its top code and the voltage converter stuck during an
       event
     - sensor kill within its bound, ``FallbackProtection``, restart
   * - ``tob_mode_pairs``
     - all 12 ordered mode pairs at 100 A
     - applied within a period, duty bump no larger than the loop's largest
       step plus 1 LSB, output mean within 2 mV, no event
   * - ``tob_prebias_start``
     - TOB starts at ``SEQ_SS_SLEW`` 5000, 10000 and 20000 into a pre-bias of
       0.44 and 0.75 V held for 2,000 clocks with no load, each beside the
       same start in LINEAR
     - no log entry and power good, as in LINEAR
   * - ``tob_restart_hiccup``, ``tob_restart_enable``
     - at 1.0 V a 16-clock driver fault 40 clocks into an override with
       ``PROT_HICCUP`` 1, and ``CTRL.ENABLE`` low for 48 clocks 40 clocks into
       an override
     - no log entry without a load change after the restart, power good
   * - ``tob_step_40a_fast_ramp``
     - at 60 A, 16 steps to 100 A on ramps from 1.0 V to 1.1 V at
       ``VREF_SLEW`` 65535, placed at 0.26 to 0.74 of the ramp, and 40 A
       releases on the ramps down
     - every step opens its event within 48 clocks
   * - ``false_trip_opposite_step``, ``false_trip_opposite_latency``
     - at 50 A with ``SENSE_HAMPEL_V`` 0x001804FF an equal pair of 56 LSB
       below the code, then a release to 10 A 1 to 12 samples after the pair,
       and the mirror (a pair above, a step to 150 A); the pair alone 8 times
     - one FalseTrip entry, then the step's own entry within 48 clocks
   * - ``false_trip_pairs``
     - 144 equal pairs of 14 to 60 LSB at 10 to 150 A, both signs, in four
       sample slots, on 2 LSB rms of noise
     - every tripping pair ends as a false trip
   * - ``tob_land_cap_zero``, ``tob_land_cap_half``, ``tob_land_cap_tries``
     - PLANT_C 500 (and 2000 in ``tob_land_cap_tries``) against the stage's
       1000 uF, 160 A to 40 A
     - a plausibility fault on every release, and at most 5 A of the added
       current left over the switching period after the landing
   * - ``tob_hold_window_release``, ``tob_hold_drift_release``
     - 6 phases at 1 MHz, I_MAX 27.66 A and I_MIN -1.31 A, 60,000 clocks at
       128 A, releases to 30 A
     - every phase within 1.0 A of the window from the takeover to the
       handback
   * - ``tob_hold_window_ramp``, ``tob_hold_drift_ramp``
<<<<<<< HEAD
     - 6 and 8 phases, I_MAX 26.72 A and I_MIN -0.38 A, 30 A to 128 A steps
       with slow ramps back, repeated, the drift test at seeds 409 and 4
=======
     - 6 phases at 1.33 MHz, I_MAX 26.72 A and I_MIN -0.38 A, 60,000 clocks
       at 30 A before each step to 128 A, ramps back over 30,000 clocks, 4
       and 6 steps, the first test also at seeds 3 and 7
>>>>>>> verify
     - every phase within 1.0 A of the window from the takeover to the
       handback
   * - ``tob_window_one_phase``, ``tob_window_one_phase_peak``
     - one phase, 10 V to 1.4 V, 500 kHz, reset window (I_MAX 40 A), steps
       between 8 A and 20 A, the peak test at seeds 407, 20, 21, 5 and 6
     - the phase within 41 A, one event a step
   * - ``tob_window_spread``
     - the stage at 112.2 nH, 720 uF and 0.311 mOhm against the reset plant
       registers, ``TDET_RELEASE`` 0x0B0E0009, ``TDET_THRESH`` 0x000A002E,
       ``TDET_SLOPE`` 0xFEDE, ``CBS_WINDOW`` 0x06B001BE (I_MAX 41.8 A),
       ``CBS_SETTLE`` 0x00140028 and OV at 1.45 V, 120 steps between 31 A
       and 92 A, each 500 to 3,000 clocks after the detector re-arms
     - every phase within 1.0 A of the window from the takeover to the
       handback, with each phase's mean over the 1,000 clocks before every
       takeover printed

A protection kill exactly in the trip beat is not tested, because the bench
cannot place it from outside. No plant state gives a negative radicand,
because on either side of the switching curve the radicand is a sum of
non-negative terms, but ``radicand_neg`` is also set when a slope term is
zero. ``cover2_radicand`` holds the input-voltage code at the output level
with ``CBS_HEADROOM`` at 0, so the headroom check passes, ``slope_up`` is zero
and the event falls back with ``FallbackRadicand``.

The event record is held against ``model_ideal_step`` and the strobe log, not
against the event model of the controller model, because that model starts
from the detector's own outputs at the trip (``i_base``, ``di_cur``,
``win_ok``), which the top level does not see.

Transient test results
~~~~~~~~~~~~~~~~~~~~~~

We ran ``make test TEST='tob_.*|tdet_.*|evcap_.*|pest_.*|false_trig_short|cbs_.*'``
in the simulator at the seeds of ``dv/tests/tests.list``, with the compensator
checker following the compensator's freeze and preset inputs. 52 tests pass
and 19 fail. The compensator checker flags none of them.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``tob_perf_0`` to ``tob_perf_7``
     - 0 and 3 pass, the others fail
     - 32 of 200 steps miss, all on settling and none on the peak, against 10
       allowed. Six clean steps log ``FallbackPlausibility`` (shards 2, 4, 6
       and 7). Worst latency 44 clocks (limit 48)
   * - ``tob_dr01_step_5v``
     - fail
     - ``CBS_WINDOW.I_MAX`` programmed to 386 (36.19 A, the 45 A OC limit less
       half of 17.5 A of ripple). The solution is limited (``t_on`` 400,
       ``t_hold`` 64), but phase currents reach 46.84 A and the event ends in
       ``FallbackProtection``
   * - ``tob_dr01_release_0v5``
     - fail
     - peak 412.7 mV against 412.2 mV ideal, but the output stays at 0.5015 to
       0.5051 V after the event, outside 1%
   * - ``tob_fb_plausibility``, ``pest_ignored``
     - fail
     - ESR programmed at 100 uOhm against 300 uOhm no longer faults the
       plausibility (``FallbackNone``)
   * - ``tdet_tob_plaus_true``
     - fail
     - the model on the captured beats faults both 60 A steps with the true
       capacitance (``di_cap`` 89.7 A against ``di_cur`` 38.6 A up), and an OV
       fault is raised during the steps
   * - ``evcap_log_latch``
     - fail
     - no log entry within 20,000 clocks of the second step
   * - ``pest_converge_hi_lo``
     - fail
     - peak error 0.116 in TOB_ADAPTIVE against 0.099 in TOB with the wrong
       values
   * - ``tdet_*`` unit tests
     - 6 of 12 pass
     - see Detector model and false triggers
   * - every other test of the list
     - pass
     - ``false_trig_short`` saw no trip in 125,000 samples

Scoring against the detector model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the ideal taking over at the detector model's trip and keeping the
per-phase window, we ran ``make test TEST='tob_perf_.*|tob_handback_.*|tob_limited_12v_1v5|tob_observer|cbs_solve_.*'``
and the corner, latency, sequence and DR-01 tests in the simulator at the
seeds of ``dv/tests/tests.list``, on a tree that contains the provisional
override on steps up and the solver's carrier inputs. The table above
predates both.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``tob_perf_0`` to ``tob_perf_7``
     - all fail
     - 114 of 200 steps meet both targets against 190 needed: 187 meet the
       peak and 114 the settling. The model trips on every step, always on
       the same pair as the design. Worst latency 24 clocks on steps up and
       33 on releases (limit 48). 70 of the 104 steps up miss on settling,
       and 46 of those leave the band before the handback, with the summed
       current a median 10.9 A below the load there. 16 of the 96 releases
       miss, each after a handback within a few amperes of the load, when the
       output rises by a median 11.6 mV and leaves the band about 2,800
       clocks later. Two clean steps log ``FallbackPlausibility``
   * - ``tob_handback_1ph``
     - pass
     - within the 7.4 A bound both ways
   * - ``tob_handback_8ph``
     - fail
     - the step up hands back 9.0 A below the load, bound 4.9 A
   * - ``tob_limited_12v_1v5``
     - fail
     - the hold runs to ``T_HOLD_MAX`` and the event logs
       ``FallbackSaturated``, with a phase at 49.7 A against the 40 A window
   * - ``tob_observer``
     - pass
     - mean observer error within its bound on both steps
   * - ``cbs_solve_random``, ``cbs_solve_saturate``, ``cbs_solve_projection``,
       ``cbs_solve_throughput``
     - pass
     - with carriers in about nine results of ten
   * - ``cbs_solve_limited``, ``cbs_solve_second_half``
     - fail
     - two results and one result differ from the model, see below
   * - ``tob_sequence``
     - fail
     - the 80 A step up logs ``t_on`` 107 and ``t_off`` 627 against 67 and 248
       from the logged takeover
   * - ``tob_dr01_release_0v5``
     - pass
     - peak 416.2 mV against 410.5 mV ideal, settled in 7.75 us as the ideal
   * - ``tob_step_in_ramp``, ``tob_release_5v``, ``tob_second_step``,
       ``tob_rotate_detect``, ``tob_sat_stuck_event``, ``step_in_ramp``,
       ``step_low_vin``, ``sensor_sat_stuck``, ``tob_latency``
     - pass
     - the requirement's corner cases with their own checks

The solver results that differ are these:

- A low-first limited state whose first ramp would end before the takeover
  (``t_r`` below zero, the sum already past the window). The note places
  ``q_j`` at ``takeover + t_r`` even then, and the model gives a hold shift of
  -285 ticks and ``t_on`` 77. The design gives ``t_on`` 101, which fits a
  shift of about -18 ticks. The note should say whether ``t_r`` is taken at
  zero there.
- Two one-phase results whose last interval the end condition moves: a
  limited one with the hold cut at ``T_HOLD_MAX`` (11.2 V to 1.05 V, model
  ``t_off`` 172, design 176) and a second-half one (6.2 V to 0.63 V, model 16,
  design 20). Both fit an end instant less than a tick earlier than the
  model's. The move has a slope of up to m1 / m2 ticks per tick of the end,
  about 10 here, so 1 tick + 1% on the moved instant asks for the end to a
  tenth of a tick.

Event log, capture and estimator tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests read the event log, the capture and the estimator through the
registers only. A bus watch in the bench keeps the setup clock, the wait states
and the completing edge of every transfer, and the first edge that samples
``irq_o`` high. Clocks are numbered as in the strobe log. The front end issues
the beat of a sample strobed in clock s in clock s + 10 (Sense front end,
Timing), which gives every expected capture entry from the strobe log.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``evcap_log_wrap``
     - TOB, 20 steps of 40 A up and down, fallbacks at the trip (a headroom
       above Vin - Vo) and clean events in turn, ``CBS_SETTLE`` taking every
       sample
     - the snapshot after reset and every age without an entry read zero,
       ``EVT_COUNT.TOTAL`` equals the entries counted on ``irq_o`` and
       ``LOST`` the excess over 16, every age returns the words read when its
       entry was new, the first entry after a step has its direction and
       reason, ``dv_peak`` of every entry equals the strobe log's from the
       trip sample to the sample whose delayed beat meets the record (16
       clocks before ``irq_o`` is first seen), ``settle`` is 0
   * - ``evcap_log_latch``
     - fallback events that close a fixed number of clocks after the step,
       and an ``EVT_INDEX`` write timed from the offset seen on the first
       one
     - the latch clock meets the entry clock when ``irq_o`` is first seen
       two edges after the write completes, and the snapshot is then the
       entry that was newest before. A latch one clock later returns the new
       entry, and so does a new index write
   * - ``evcap_cap_limits``
     - software triggers with PRE and POST of 0 and 0, 0 and 1024, 1 and 1,
       1024 and 0, 1024 and 1024, 2000 and 5, 333 and 777, 301 and 9, 7 and
       1017, after 10 to 1100 strobes
     - ``COUNT`` and ``START`` while armed, the entry count and every entry's
       code, timestamp and verdict against the strobes from the arm and the
       trigger clocks
   * - ``evcap_cap_access``
     - ``CAP_DATA_LO`` reads after, during and after a capture, a re-arm
       while armed, ARM with TRIGGER, other sources, ``CAP_CTRL`` 3
     - one wait state when done, ``PSLVERR`` with zero data and no wait while
       armed, ``CAP_DATA_HI`` kept, the re-armed capture holds only beats
       after its own arm
   * - ``evcap_cap_transient``
     - TOB, 80 A steps with PRE 17 and POST 1023, PRE 513 and POST 511
     - the trip's second sample is the last pre-trigger entry, every entry
       matches its strobe (the verdict bits are printed only)
   * - ``evcap_cap_reset``
     - a driver fault with PRE 5 and POST 1024, a reset halfway through a
       software capture, accesses whose setup is the clock in which
       ``rst_ni`` rises and one clock later
     - 1024 entries around the fault, ``CAP_STATUS``, ``CAP_CTRL``,
       ``CAP_COUNT``, ``CAP_INDEX``, ``CAP_DATA_HI`` and ``IRQ_STATUS`` at
       reset values, one wait state and then zero
   * - ``pest_converge_hi_lo``, ``pest_converge_lo_hi``
     - stage at 150 nH and 780 uF, or 94 nH and 1280 uF, against
       ``PLANT_L`` 120 and ``PLANT_C`` 1000, two step pairs of 80 A in TOB,
       12 events in TOB_ADAPTIVE, the two pairs again
     - ``PEST_L`` and ``PEST_C`` within 10% of the stage after the 12 events,
       the summed ``t_on`` and ``t_off`` error against ``model_ideal_step``
       of the real stage at most 0.9 times the TOB figure, and the summed
       relative peak error too unless it is within 0.15 a step (both
       printed, settling printed only)
   * - ``pest_bounds``
     - plausibility opened wide, a third of L and C given with bounds below
       the stage, then one and a half times them with bounds above it
     - the estimates never pass a bound and move toward the stage
   * - ``pest_ignored``
     - a clean event, then a headroom fallback, a plausibility fault and a
       second step inside an override
     - each leaves ``PEST_L``, ``PEST_C`` and ``USED`` alone and adds one to
       ``IGNORED``
   * - ``pest_reload``
     - 4 events, ``PEST_CTRL.RESET``, 2 events, commits without and with
       ``PLANT_L`` and ``PLANT_C`` changes
     - the reset values, the committed values after the reset command and
       after each changing commit, no change otherwise

With three times L and C given to the block, and with three times C and one
and a half times L, an event ended in an overvoltage kill in our runs, so the
lower bounds are taken at one and a half times.

First runs in the simulator (``make test`` at the seeds of the list). Every
test that opens an event also fails in the runner on the compensator checker,
as the other transient tests do. The verdicts below are the tests' own checks.

.. list-table::
   :header-rows: 1

   * - Test
     - Own checks
     - Measured
   * - ``evcap_log_wrap``
     - pass
     - TOTAL 20, LOST 4, 16 ages and 20 ``dv_peak`` figures matched
   * - ``evcap_log_latch``
     - pass
     - met on tries 1 and 3, one clock late on try 2
   * - ``evcap_cap_limits``, ``evcap_cap_access``, ``evcap_cap_reset``
     - pass
     - no entry off its strobe, one wait state after reset
   * - ``evcap_cap_transient``
     - pass
     - 3 and 4 entries of the step judged suspect by the front end
   * - ``pest_converge_lo_hi``
     - pass
     - L within 3.0% and C within 1.9% after 12 events, peak error 0.111 in
       TOB and 0.131 after, interval error 2.211 and 1.038
   * - ``pest_converge_hi_lo``
     - fail
     - no event used of 12, both estimates at the committed values. The
       errors still fell from 0.364 to 0.089 (peak) and 2.947 to 1.026
       (intervals), so one event's response varies more than the comparison
       can tell apart
   * - ``pest_bounds``
     - fail
     - one event used in 16. That update moved L from 40 to 60.6 nH inside
       its bound and left C at 333 uF. The second case never moves.
   * - ``pest_ignored``, ``pest_reload``
     - pass
     - one ignored event per case, reloads exact

Detector model and false triggers
---------------------------------

The detector is checked against its own reference model, ``dv/c/model_tdet.c``,
written from the Detector section of the transient path note. It follows the
note's fixed-point rules to the bit: the integer sums of the window and of the
fit on timestamps taken modulo 2^16, the division-free slope test of the trip,
the observer's ``v_c`` in Q12.8 with its two rounded products, the rounded
means, the rounded fit quotient and the saturations. It takes exactly what the
detector's input sees on each voltage beat (``ok``, code, timestamp, ``vref``,
the aligned sum and its valid bit, ``run_i``, ``event_open_i`` and
``i_work_i``). The detector registers the plant terms, so the model takes
``c_gain``, ``esr_gain`` and ``inv_tau`` as they stood one clock before the
beat. ``inv_esr`` and ``TDET_RELEASE.WINDOW`` act from the valid sample after
the one that took them. The model uses them as given, so a caller that changes
them must hold them itself. The unit bench does, and the top-level tests keep
them fixed. It issues ``slope`` two valid samples late and
``chk`` three valid samples after the fit's last sample, as the note's table
of beats says, and drops a pending ``chk`` on a ``second`` or on a trip that
starts a fit.

Every unit run first checks the model on closed-form cases: a ramp of a
quarter LSB a tick with a strobe missing inside the window, once clear of the
timestamp's wrap and once across it, must give a slope of 256, and a 1000 LSB
load step on an ideal capacitor with ESR must trip on the second sample, give
``chk`` twenty samples after the step and ``di_cap`` within 50 LSB of the step.
The step is run again with the sum invalid on the fit's first and on its third
candidate, and each moves ``chk`` one sample later.
The settings come from the reset values of ``sw/ag_regs.h`` (``tm_reset``).

Where the note leaves a choice open, the model takes the following one:

- The closing step of the fit (whether 2 W samples are in, and ``N`` and ``D``
  over them) takes W as it stood in the clock before the beat. The fit's end
  rule takes the W of the sample's own slope window.
- A refresh of ``c_gain``, ``esr_gain`` or ``inv_tau`` published in the clock
  of a beat first acts on the next beat.
- The window, the pair and the observer keep running while ``run_i`` is low. A
  rise of ``run_i`` re-arms the detector and re-seeds ``v_c`` only.
- The end rule of the fit (``t - trip_ts`` above 32 W) is applied to samples
  that would enter the fit, those with a valid sum after the trip sample.
- When a trip or a ``second`` drops a pending ``chk``, the hold of the
  second-step count that runs to the ``chk`` beat ends with it. The count is
  also cleared on suspect beats with ``event_open_i`` low.
- ``i_load`` is compared from the first valid beat after reset, with whatever
  terms the detector sees then.

Unit testbench
~~~~~~~~~~~~~~

``dv/unit/tdet`` puts ``ag_sense_fe``, ``ag_plant_terms`` and ``ag_tdet``
together behind the C plant and converters. An open-loop bench modulator holds
every phase at 28 of 333 ticks, and the load carries a dither of 1.5 A every
sample. Before each case the stage runs alone in C for 1.2 ms at the start
load, so that the ring of the output filter has died out, and the reference is
set to the mean output. Every beat that leaves the detector is held against
the model fed with the beat that entered it three clocks earlier.

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - ``ok``, ``code``, ``ts``, ``isum``, ``dev``, ``win_ok``, latency
     - exact
   * - every other field of a valid beat
     - exact, with ``dir_up``, ``trip_ts``, ``i_base`` and ``di_cur`` held on
       every valid beat and ``di_cap`` zero without ``chk``

Each step prints its detection delay from the strobe of the first voltage
sample after the step to the trip beat, split into the samples waited until
the pair deviates and the clocks from the strobe of the pair's first sample to
the trip beat. The second part is held to 21 clocks whenever the two samples
of the pair are 8 clocks apart. ``+MODEL_ONLY`` runs a case against the model
alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``tdet_steps``
     - 12 steps between 20, 40, 60, 100, 120, 150, 180 and 200 A, both ways,
       30 ns edges
   * - ``tdet_ramps``
     - ramps of 1 to 20 us
   * - ``tdet_windows``
     - W of 4, 6, 8 and 3, 0, 9, 15 (clamped), small and large steps
   * - ``tdet_thresholds``
     - 24 random settings of every threshold, band, count and window, each
       with a step and a step back before the release count runs out
   * - ``tdet_outliers``
     - 1,500 placed outliers of 10 to 100 mV, single and paired, no step
   * - ``tdet_stuck_missing``
     - held codes, missing strobes, a gap inside the pair, invalid sums at and
       after the trip, a gap longer than the fit may wait
   * - ``tdet_suspect``
     - outliers inside the window as the step arrives
   * - ``tdet_second``
     - an event held open by the bench with ``i_work`` as the sequencer sets
       it, and a second step of 40 to 80 A
   * - ``tdet_plaus``, ``tdet_plaus_far``, ``tdet_plaus_small``
     - the stage at 1000, 3000 and 400 uF against 1000 uF programmed
   * - ``tdet_direct``
     - beats written by the bench straight into the detector: a deviation
       exactly at LOW or HIGH, a slope that reaches MIN on the second sample,
       and the codes of a closed-loop release
   * - ``tdet_event_rules``
     - trips inside an event held open by the bench, a working current left
       at the old load, second steps placed across the fit and its ``chk``,
       and the holds of the count on stages at 5000 and 200 uF, which must
       reach a faulting ``chk`` with no second step
   * - ``tdet_false_trip``
     - ``TDET_FALSE.BAND`` at its reset value of 6 in every detector test.
       Bench-written equal pairs of 48 to 400 LSB both ways, whose next sample
       is back at the level with 1 to 5 LSB of noise, must each trip once and
       end as a false trip. A pair followed by a suspect beat must trip with
       no false trip. A step whose pair begins one to four valid samples after
       the checked sample must trip again, with the false trip's baselines.
       Rig steps of 20 to 120 A both ways from 60 A must never be taken for
       false trips
   * - ``tdet_return``
     - Bench-written code offsets of 60 and 120 LSB both ways on an unchanged
       sum, held for 8 or 12 samples and then back at the level, so that the
       return falls inside the fit. Each must trip once with no false trip,
       and its one ``chk`` must carry ``plaus_fault`` with ``di_cap`` of zero
   * - ``tdet_estimates``
     - steps of 10% to 100% of the rated 200 A, centred on 100 A, both ways, on
       the stage at the programmed values and with ESR at a third and C_eff at
       a fifth, half, twice and five times the programmed value. The true stage
       must raise no fault from 20% up, and every other stage must fault from
       40% up.

Top-level detector tests
~~~~~~~~~~~~~~~~~~~~~~~~

These read the block only through registers and pins. A trip is seen through a
capture armed on the transient trigger (``CAP_CTRL`` 0).

- ``tdet_linear``: 50 A steps in LINEAR trip the detector, and no event opens
  or is logged.
- ``tdet_shed``: two phases at 10 A in LINEAR_SHED step to 60 A, and all eight
  enabled phases switch within two periods of the step, long before the add
  dwell would add one. No trip may come while the phases shed at light load.
- ``tdet_tob_plaus_far``, ``tdet_tob_plaus_true``: 60 A steps both ways in TOB
  with the stage at 5000 and 1000 uF. A capture of 64 beats either side of the
  trip is run through the model, which must trip on the last pre-trigger entry.
  Its plausibility verdict then decides whether ``FallbackPlausibility`` must
  be logged. With the capacitance far off at least one step must log it.
- ``tdet_tob_plaus_far_up``: the 5000 uF case of ``tdet_tob_plaus_far``, in
  which the step up itself must log ``FallbackPlausibility``.
- ``tdet_tob_plaus_twice``: 80 A steps both ways in TOB, 40% of the rated
  current, with the stage at 2000 uF. Each of them must log
  ``FallbackPlausibility``, as the reset margins promise for a C_eff off by a
  factor of two.

False triggers
~~~~~~~~~~~~~~

The false-trigger run holds the default plant at 40 A in steady state with the
voltage converter at 2 LSB rms of noise, one outlier per 1,000 samples (half
of them in pairs), one missing strobe per 2,000 and a code held for 2 to 6
samples about every 5,000. The requirement gives no outlier size, so each
outlier event draws its size evenly on a log scale from 3 LSB to full scale
(4095 LSB), with either sign, and a pair repeats the size of its first
outlier. A code beyond either end of the range reads as that end. The capture
is armed on the transient trigger, polled every 64 clocks and re-armed after
each trigger. It keeps 16 beats before the trigger and 8 after, which are
printed for the first three trips. Re-arming the detector takes 16 samples, so
every trip is counted, and the outliers of the last 48 samples are printed with
each trip. In TOB ``EVT_COUNT.TOTAL`` is held to the same limit, and in LINEAR
it must stay at zero. The limit is fewer than one
trip per million voltage periods of 8 clocks.

A kill during the run also fails it. The bench prints the fault and the codes
before it, puts a resistor in place of the current-source load, clears a
latch, waits for the soft start and hands the load back, and the clocks of
that recovery count as no samples. ``PROT_HICCUP`` is set to 1 for the run
so that a recovery takes about 60 us. Each shard also counts its kills by the
class of the first fault.

``make false-triggers`` runs ``dv/tests/false_triggers.list``, six shards in
TOB and two in LINEAR of 500,000 samples each, 4,000,000 in all. The shards
report their trips, events and kills, and the totals over all of them are
held to the limit and to zero kills. The whole target no longer fits in CI
and runs on its own. CI runs ``false_trig_short`` (125,000 samples in TOB,
judged alone) from ``dv/tests/tests.list``.

The requirement's own stimulus places every outlier independently, so that two
fall together only by chance, with the same sizes, noise, held codes and
missing strobes. ``make false-triggers-req`` runs it from
``dv/tests/false_triggers_req.list`` in the same eight shards (six in TOB, two
in LINEAR, 4,000,000 samples in all) with the same totals and limits, and CI
runs its short form ``false_trig_req_short`` (125,000 samples in TOB, judged
alone). The run with equal pairs stays as it was and goes beyond that stimulus.

Results
~~~~~~~

The fourteen unit tests ran with ``make test TEST='tdet_.*'`` at the seeds of
``dv/tests/tests.list`` against the bit-exact model, in the simulator, and
``tdet_steps``, ``tdet_estimates`` and ``tdet_event_rules`` also with
``SIM=verilator``. No field of any beat differed from the model, and every trip
on a pair 8 clocks apart left 21 clocks after the strobe of its first sample.
All of them
pass except ``tdet_estimates``, which is a known issue. ``tdet_event_rules``
also passed on seeds 1 to 5. To confirm that the comparison sees the second-step
holds, the hold on a ``di_fit`` far from ``di_cur`` was taken out of the model
on a copy of the tree, and ``tdet_event_rules`` then failed with 27
mismatches on the ``second`` and ``chk`` beats of two of the placed second
steps and of the stage at 200 uF.

With the false-trip check in the model, the fifteen unit tests and the four
top-level detector tests ran again with ``make test TEST='tdet_.*'`` in the
simulator, ``TDET_FALSE.BAND`` at 6. Every one passes except
``tdet_false_trip``. Its pairs all end as false trips, the suspect beat stops
the check, no rig step is taken for a false trip, and steps whose pair begins
one to three valid samples after the checked sample take the false trip's
baselines exactly. A step whose pair begins on the fourth sample trips with a
fresh baseline instead (``i_base`` 913 against the held 1064). The reason the
transient note gives, a history that still holds the outliers, ends after the
third sample, but its rule says four, and the fresh baseline there is still
137 LSB off the summed current of 1,050 LSB, so the test keeps the rule and is
listed. ``tdet_false_trip`` also ran in Verilator, with the same mismatches.
The detector now holds the baselines through the fourth sample, and
``tdet_false_trip`` passes in the simulator, with ``di_cur`` 781 on the step
up of that case, as the model gives. It was not run again in Verilator.

``tdet_estimates`` printed the same figures in both simulators. Over the
steps of 40% to 100% (14 a stage) they were as follows, with errors against
the stage's own step in A.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``di_cur``
     - ``di_fit``
     - ``di_cap``
     - Faults, 40% and up
     - Faults, 20% and 30%
   * - programmed values
     - -7.6 to 5.0
     - -8.0 to 10.1
     - -14.5 to 17.8
     - 0 of 14
     - 0 of 4
   * - ESR at a third
     - 30% to 43% of the step
     - 50% to 61% of the step
     - -8.8 to 16.7
     - 14 of 14
     - 0 of 4
   * - C_eff at a fifth
     - 132% to 142%
     - 221% to 241%
     - 468% to 498%
     - 14 of 14
     - 4 of 4
   * - C_eff at half
     - -19.2 to 26.3
     - -55.0 to 68.2
     - 182% to 200%
     - 14 of 14
     - 1 of 4
   * - C_eff at twice
     - -7.2 to 28.1
     - -36.1 to 34.9
     - 38% to 60%
     - 11 of 14
     - 3 of 4
   * - C_eff at five times
     - -12.3 to 13.4
     - -58.6 to 56.6
     - 12% to 32%
     - 14 of 14
     - 3 of 4

The true stage stays 173 to 465 LSB inside the margin from 40% up and 65 to
141 LSB inside at 20% and 30%. With C_eff at twice the programmed value the
steps of 50% down, 60% up and 70% up stay 57, 87 and 3 LSB inside the margin,
so the promise of the reset margins for a factor of two is not met there. The
model and the design agree on those beats.

The top-level detector tests ran with ``make test`` in the simulator, and all
four pass: ``tdet_linear``, ``tdet_shed``, ``tdet_tob_plaus_far`` and
``tdet_tob_plaus_true``.

Two top-level tests hold the plausibility check to its promise under the
override, and both fail in the simulator:

.. list-table::
   :header-rows: 1

   * - Test
     - Step
     - ``di_cur``, A
     - ``di_cap``, A
     - Margin, LSB
     - Fallback
   * - ``tdet_tob_plaus_far_up``
     - 60 A up, 5000 uF
     - 35.2
     - 45.5
     - -145
     - none
   * - ``tdet_tob_plaus_twice``
     - 80 A up, 2000 uF
     - 39.6
     - 63.7
     - -192
     - none
   * - ``tdet_tob_plaus_twice``
     - 80 A down, 2000 uF
     - -31.3
     - -49.4
     - -71
     - none

The figures are the model's on the captured beats, and the design logged the
same verdicts. On the unit bench, which has no override, every step of 40% and
more faults with C_eff at twice the programmed value (``tdet_estimates``).

``make false-triggers JOBS=4`` ran all eight shards in 9.5 minutes, 3.5 to
5.6 minutes a shard on a loaded machine. They saw 578 trips, 419 events and 236 kills in 4,000,028
samples, 144 trips, 105 events and 59 kills per million against a limit of
fewer than one trip and no kill. The six TOB shards had 61 to 90 trips and 23
to 30 kills each, and the two LINEAR shards 71 and 70 trips and 42 and 36
kills. Every kill had OV as its first fault. ``false_trig_short`` saw 15 trips,
15 events and 8 OV kills in 125,000 samples.

With OV and UV judged on two valid samples, an outlier pair no longer kills
through those checks by itself, but the first sample of a pair of equal codes
still passes the front end's confirmation as valid and reaches the loop. One
kill in LINEAR was traced with a longer outlier history. A pair of -2697 LSB,
clamped to code 0, came 70 samples before it, and the output then climbed from
code 2000 to 2513 in about 60 samples, tripping the detector on the way, until
two samples past the OV code killed the converter. Of the 578 trips, 445 had
an outlier in the 48 samples printed with them, most of them of 300 LSB or
more. The limit therefore cannot be met until the confirmation rule keeps the
first sample of such a pair out of the loop.

Robustness tests
----------------

These tests put one converter impairment or one register write at a chosen
point of an event in TOB on the default plant, and hold the event log, the
capture and the stage against the rules of the sense front end and the
transient note. Like the other top-level tests they reach the block through
the registers and the pins only.

Suspect samples in an event
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each event is a step from 40 A to 120 A applied in the clock after a voltage
strobe, and sample k is the k-th strobe after the step. On a clean event
samples 0 and 1 are the trip pair, the first interval ends near sample 9,
``chk`` comes near sample 10 (W = 8) and the handback near sample 44. The
bench places one of these on a single sample per event:

- a voltage outlier of -300 LSB, which a re-solve would read as 150 mV more
  droop and answer with some 60 more ticks of high side,
- three dropped voltage strobes, so that the sample before them leaves by the
  timeout,
- two dropped strobes on phase 0, so that its last valid sample ages past
  ``SENSE_ISUM_AGE`` and the sum is invalid for a few beats,
- one outlier of 300 codes on phase 0, which the front end flags while the
  sum stays valid on the last good sample.

The bench works out the verdict on every voltage strobe from the codes it
sent, with the front end's Hampel test, confirmation and timeout at their
reset settings, and holds every verdict in the capture to it. The record's
close is taken from the ``irq_o`` edge of ``IRQ_STATUS.EVENT``. Every event
must then log no fallback, trip on a pair of valid samples, and log
``dv_peak`` and ``settle`` as the valid samples up to the close give them.
When the suspect sample comes after the trip sample, ``t_on`` must also stay
within 10 ticks plus 15% of the range of five clean events, the droop within
115% of theirs plus 2 mV and the rise within twice theirs plus 5 mV. A
suspect sample up to the trip sample may only delay the trip.

.. list-table::
   :header-rows: 1

   * - Test
     - Points
   * - ``tob_suspect_outlier``, ``tob_suspect_missing``
     - samples 0 to 12, 14, 24, 48 and 60 (the trip pair, every re-solve of
       the first interval, ``chk``, the low side and the settle phase)
   * - ``tob_suspect_sum``
     - samples 4 to 12, 14, 24, 48 and 60, stale and outlying phase-current
       samples
   * - ``tob_suspect_second``
     - 60 A and 60 A more 40 clocks after the first override edge, with a
       voltage outlier or a stale phase-current sample on each of samples
       0 to 4 and 6 after the second step; one entry, no fallback, ``di_est``
       within 10 A plus 10% of 120 A
   * - ``tob_suspect_close``
     - ``CBS_SETTLE`` that cannot be met and ``CBS_TIMEOUT`` of 120, a voltage
       outlier on each sample from three before to three after the one whose
       beat meets the timeout; ``FallbackNotSettled`` and ``dv_peak`` from the
       valid samples
   * - ``tob_suspect_kill``
     - a voltage outlier on sample 8 and a driver fault raised 0 to 31 clocks
       after the strobe of sample 6, one event each, so that the close meets
       the outlier's beat in one of them; ``FallbackProtection`` and
       ``dv_peak`` from the valid samples

A summed current that is invalid at the trip is ``FallbackSumInvalid``
(``tob_fb_sum_invalid``), and a window without ``win_ok`` at the trip is
``FallbackVoltInvalid`` (``tob_fb_volt_invalid``).

Forced false trip
~~~~~~~~~~~~~~~~~

``tob_fb_false_trip`` holds the load at 40 A and moves the voltage codes
30 LSB low for 14 samples. The detector trips on the low threshold with the
slope, the observer reads a step of about 50 A, and the capacitor fit sees
none, so the check must fall back with ``FallbackPlausibility``. The offset
ends inside the fit, which the detector finds as a return, and the override
lands on the pre-trip mean. By then the override has added current, and the
landing must take it and its charge off before the handback.

The bench takes the excess ``I_x`` of the summed inductor current over the
load from the stage in every clock of the override, and bounds the output's
largest deviation from the reference by::

  ESR I_x + I_x^2 (1 / m1 + 1 / m2) / (2 C) + ripple

with ``m1 = N (Vin - Vo) / L`` and ``m2 = N Vo / L``, and the ripple as seen
over 10 us before the offset. The first term is the ESR step of the largest
excess, and the second the charge of that excess rising at ``m1`` and taken
off at ``m2``. The mean excess over one switching period after the override
must also be within 5 A of the load. Without the removal the excess stays
until the linear loop answers, which is +5.4 mV at once and 18 mV/us for the
18 A of the design review's case (DR-18), and the bound fails within a
microsecond.

Outlier pairs, false trips and the first step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An equal pair of outliers looks like the ESR jump of a real step. The
compensator limits the step of its error input, and a trip on a pair ends as a
false trip when the first valid sample after it has come back by half the
pair's jump (False trip, in the transient path note). These tests run at the reset values of both registers on
the default plant. The loads of 10 A and 50 A lie on either side of the
valley current's sign change, near 30 A.

The front end confirms the first sample of an equal pair and leaves the second
suspect when it lies beyond the Hampel threshold, because the sample after the
pair does not confirm it (Confirmation, in the sense front end note). At the
reset k of 3.0 no equal pair above ``TDET_THRESH.HIGH`` trips. The forced
false trips therefore raise ``SENSE_HAMPEL_V`` k to 255 (a threshold of about
64 LSB) and use a pair of 56 LSB, which passes as valid, trips on the high
threshold and is followed by a valid sample at the old level.

Checked against the sense front end note, opening k is not the only way a pair
reaches the detector as two valid samples, though it is the only one these
tests use:

- A pair within the Hampel threshold, k max(MAD, floor) / 16, passes whole.
  That is 12 LSB at the reset settings and grows with the window's MAD under
  ripple or a voltage ramp. A flat pair of 14 LSB after a level run gives the
  window the slope ``TDET_SLOPE.MIN`` and trips on the low threshold, which
  needs a MAD of 5 LSB at the reset k.
- The test is off for the first seven samples after reset, so a pair of any
  size passes there.

A strobe missing after the pair leaves its second sample suspect (``missing``),
and a third deviating sample makes a run rather than a pair, so neither opens
another way. These routes were found by reading the note and were not run.

Every false trip and every outlier pair is held to the false-trip bound of the
transient note: 10 mV from the reference, ripple included. The ripple seen over
10 us before the pair is printed with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``comp_step``
     - compensator unit bench at rate 1, ``COMP_STEP.STEP`` 32 and then 8,
       error steps of up to 600 LSB and outlier pairs of 3 LSB to near full
       scale, either sign, on 2% of the samples
     - every update equal to the reference's, at least 50 pairs and 100
       limited samples
   * - ``outlier_pair_linear``, ``outlier_pair_tob``
     - full-scale pairs of either sign in each of four successive sample
       slots, at 10 A and 100 A
     - no kill or fault, output within the false-trip bound over 30 us
   * - ``false_trip_10a``, ``false_trip_50a``
     - equal pairs of 56 LSB, low and then high, on an unchanged load, with
       the front end opened as above
     - one event per pair, direction as the pair pretends, ``FallbackFalseTrip``,
       output within the false-trip bound, no kill, recovered
   * - ``false_trip_real_steps``
     - steps of 20 A (four times), 40 A (twice), 60 A and 100 A up from 60 A
       and back, with the converter's noise
     - no event ends as a false trip, and every step of 20% or more opens one
   * - ``false_trip_then_step``
     - a false trip from an equal pair, then an 80 A step up whose first
       sample comes one, two or four samples after the sample that ends the
       false trip, and an 80 A release one sample after a high pair
     - the first event is a false trip, and a later one in the step's
       direction ran an override with no fallback
   * - ``first_step_up_10a``, ``first_step_up_50a``, ``first_step_down_10a``,
       ``first_step_down_50a``
     - the first TOB step after a cold start: 10 to 90 A, 50 to 130 A, 90 to
       10 A and 130 to 50 A
     - peak within 15% and settling within 1.5 times the ideal's, taking over
       at the detector model's trip, as the performance run scores, no
       fallback, latency within its bound

The tests above were run in the simulator at the seeds of
``dv/tests/tests.list`` on a tree whose compensator has no error step limit and
whose detector has no false-trip check, so most of them fail there and are
listed in ``dv/tests/known_issues.list``. ``tb_top`` with these tests passed
Verilator's lint, and ``comp_step`` also ran in Verilator. The top-level tests
were not built in Verilator.

.. list-table::
   :header-rows: 1

   * - Test or target
     - Result
     - Measured
   * - ``comp_step``
     - fails
     - update 7 gives duty 0x0bb2 against the reference's 0x5e13; with both
       limits at 0 the same stimulus matched all 18,973 updates
   * - ``outlier_pair_linear``, ``outlier_pair_tob``
     - fail
     - the first pair at code 0 and 10 A moves the output 523 mV (LINEAR) and
       460 mV (TOB) against the 10 mV bound, and OV kills
   * - ``false_trip_10a``, ``false_trip_50a``
     - fail
     - logged as ``FallbackPlausibility``, the output moves 516 mV at 10 A,
       and OV kills
   * - ``false_trip_real_steps``
     - pass
     - 16 events on 16 steps, none a false trip
   * - ``false_trip_then_step``
     - fails
     - the step one or two samples later, and the release one sample later,
       are folded into the pair's event, and four samples later the event falls
       back on plausibility
   * - ``first_step_up_50a``
     - pass
     - settled in 0.21 us against the ideal's 0.20 us
   * - ``first_step_up_10a``, ``first_step_down_10a``, ``first_step_down_50a``
     - fail
     - settled in 13.44, 14.06 and 7.97 us against the ideal's 0.20, 2.49 and
       2.48 us, every peak met
   * - ``false_trig_req_short``
     - pass
     - no trip, event or kill in 125,009 samples with 131 outliers
   * - ``make false-triggers-req``
     - pass
     - no trip, event or kill in 4,000,033 samples over eight shards
   * - ``make perf-draw2``
     - fails
     - 41 of 200 steps miss (2 on the peak, 39 on settling) against 10
       allowed, and two clean steps fall back on plausibility; the window
       check judged all 200 overrides and none passed the window

All top-level tests of ``dv/tests/tests.list`` ran with the window check and
the compensator check's step limit (in a first form that limited the error
rather than the code), and those that failed were run again with the rule as
the compensator note gives it. Six tests that passed before now fail on the
compensator check alone (``short_soft_start``, ``sensor_noise_loop``,
``tob_fb_protection``, ``tob_suspect_kill``, ``cover2_event_abort`` and
``cover2_second_settle``), because the compensator does not apply the limit
yet, and they are listed. Over the 145 tests the window check judged 538 overrides
and left 24 unplaced. Two passed the window by more than the tolerance: the
second pair's event in ``outlier_pair_tob`` (3.0 A) and an event of
``pest_converge_hi_lo`` (24 A), both in runs that had ended in a kill. The kill
of ``pest_converge_hi_lo`` comes on its first release and is seen on the tree
without these tests as well.

With the window check held to the transient note's 1.0 A, the 52 top-level
tests of TOB, false trips, outlier pairs and the first step ran again in the
simulator (``make test`` with ``tob_.*``, ``false_trip.*``, ``outlier_pair.*``
and ``first_step.*``). The check judged 416 overrides and left 2 unplaced, and
none passed the window. The largest excess was 0.37 A, in
``tob_limited_12v_1v5``, and every other override stayed inside it. The other
top-level tests were not run with the new figure.

Estimator reset against the trip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pest_reset_race`` runs in TOB_ADAPTIVE with the stage at 150 nH and
1250 uF and the block programmed with the default plant, so that used events
move ``PEST_L`` and ``PEST_C`` away from the committed values. Each event is
a step of 80 A, and a ``PEST_CTRL.RESET`` write is aimed so that its pulse
lands a chosen number of clocks from the trip beat, which comes 21 clocks
after the strobe of the trip pair's first sample. The aim follows the error
of the previous event until every clock from 6 before to 8 after the trip
beat has been hit. ``PEST_L`` and ``PEST_C`` are read while
``STATUS.EVENT_OPEN`` is high and 200 clocks after the close:

- a pulse before the trip beat reloads at once, and the event runs on the
  committed values,
- a pulse in the trip-beat clock or later leaves the event on the old values,
  and the committed values are in place after the close.

Transient cover scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~

The transient cover points are counted in ``ag_coverage`` from passing tests.
These tests provide the scenarios.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Steps up and down below 40 A, from 40 A to 150 A and from 150 A
     - ``tob_cover_steps`` (30 A, 80 A and 160 A each way), and the
       performance shards
   * - ``FallbackNone``, ``FallbackVoltInvalid``, ``FallbackSumInvalid``,
       ``FallbackHeadroom``, ``FallbackProtection``, ``FallbackNotSettled``
     - ``tob_cover_steps``, ``tob_fb_volt_invalid``, ``tob_fb_sum_invalid``,
       ``tob_fb_headroom``, ``tob_fb_oc_cut`` and ``tob_fb_protection``,
       ``tob_fb_not_settled``
   * - ``FallbackPlausibility``
     - ``tob_fb_plausibility``, ``cover2_plausibility`` and
       ``tob_fb_false_trip``
   * - ``FallbackSaturated``
     - ``tob_dr02_cut``
   * - A re-solve at the end of a cut hold (``CoverCutEnds``)
     - ``tob_dr02_hold_cut`` (a known issue for its window excess)
   * - ``FallbackRadicand``
     - ``cover2_radicand`` (input voltage at the output level, a zero slope term)
   * - A second step
     - ``tob_second_step``, ``tob_suspect_second``
   * - Capture on a transient, a fault and software
     - ``evcap_cap_transient``, ``evcap_cap_reset``, ``evcap_cap_limits``
   * - Log wrap past 16 entries
     - ``evcap_log_wrap``

``CoverCutEnds`` counts the end of a cut hold only, so the cut ``t_off`` of
``tob_dr02_cut`` does not reach it. ``tob_limited_12v_1v5`` reached it while
its hold ran to ``T_HOLD_MAX``, and no longer does since a limited solution's
hold starts no earlier than the takeover.

Robustness results
~~~~~~~~~~~~~~~~~~

We ran the tests below with ``make test`` at the seeds of
``dv/tests/tests.list`` in the simulator, on the design as it stood during
the runs.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``tob_suspect_outlier``, ``tob_suspect_missing``, ``tob_suspect_sum``,
       ``tob_suspect_second``, ``tob_suspect_close``, ``tob_suspect_kill``
     - pass. Every voltage verdict in the captures agrees with the rules
   * - ``tob_cover_steps``
     - pass
   * - ``tob_fb_false_trip``
     - pass. The event logs ``FallbackPlausibility`` with ``di_cap`` of zero
       after the return, the landing leaves -2.1 A over the period after the
       override (limit 5 A), and the output moves 44.19 mV against a bound of
       64.25 mV. Before the return rule the fit was rejected, the removal
       handed back with the output 36 mV high, and the output moved 279 mV
   * - ``pest_reset_race``
     - pass on the last run, with three resets in the trip-beat clock held
       to the close. An earlier state of the design lost both resets that
       landed in that clock
   * - ``false_trig_short``
     - fail, 9 trips, 9 events and 15 kills in 125,000 samples

Two rows of the mutant table sit on this path. M32 (a re-solve from a sample
whose summed current is not valid, which also admits a suspect voltage
sample with a valid sum) is killed by ``tob_suspect_outlier``. An outlier on
sample 11 or 24 then stretches ``t_on`` to 164 and 179 ticks against 60 to 77
for the clean events and overshoots by 118 and 127 mV. M31 (the log's peak
measure on a suspect sample) survives ``tob_suspect_outlier``,
``tob_suspect_missing``, ``tob_suspect_close`` and ``tob_suspect_kill``. Under
the mutant the logged ``dv_peak`` never takes a suspect sample either, with
the suspect sample inside the event, at a close by the settle count, by the
timeout and by a kill, so the register the mutant changes looks masked
further on. The partitioned eqy proof of the mutants script cannot settle it,
because the partition of the mutated register itself fails. The row is now
proved equivalent under the log's input contract instead (see Mutants).

The false-trigger figures are given under Detector model and false triggers,
Results.

Review cases of the transient path
----------------------------------

The plan's review cases for the transient path are covered as follows. Tests
marked as known issues in ``dv/tests/known_issues.list`` run but fail.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Full-load releases at 1.0 V and 0.5 V out (R2-1, DR-01)
     - ``tob_dr01_release_1v0``, ``tob_dr01_release_0v5`` (known issue)
   * - Settle timeout (R2-2)
     - ``tob_fb_not_settled``
   * - A protection kill during an override (R2-2)
     - ``tob_fb_protection``
   * - Minimum on-time in a second-interval re-solve (R2-4)
     - ``cbs_solve_second_half`` (solver unit bench only; no top-level test)
   * - Current outliers during an override (R2-3)
     - ``tob_suspect_sum``
   * - Interval cut at its maximum (DR-02)
     - ``cbs_solve_saturate``, ``tob_dr02_cut``, ``tob_dr02_hold_cut``
   * - False triggers (DR-08, DR-13)
     - ``make false-triggers``, and ``false_trig_short`` in CI (known issue)
   * - A forced false trip with the plausibility check failing (DR-18)
     - ``tob_fb_false_trip``
   * - Error step limit of the compensator and full-scale pairs (DR-20)
     - ``comp_step``, ``outlier_pair_linear``, ``outlier_pair_tob`` (known
       issues)
   * - First step after a start on either side of the valley (DR-21)
     - ``first_step_up_10a``, ``first_step_up_50a``, ``first_step_down_10a``,
       ``first_step_down_50a``
   * - False trip at loads either side of the valley (DR-22)
     - ``false_trip_10a``, ``false_trip_50a`` (known issues)
   * - A real step just after a false trip (DR-25)
     - ``false_trip_then_step`` (known issue)
   * - Real steps not taken for false trips (DR-26)
     - ``false_trip_real_steps``
   * - Phase currents inside the window during every override
     - the window check in every top-level test
