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

``ag_event_read``, ``ag_capture_arm`` and ``ag_capture_dump`` will join this set
with the event and capture registers.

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
3 + max(1, MIN_ON), OV and UV 8 + 3 + max(1, MIN_ON) with the next voltage
sample 8 clocks later, sensor 1 + max(1, MIN_ON) and driver 3 + max(1, MIN_ON).
``ag_driver_fault`` arms it by itself. A second checker instance with fixed
limits watches the bench's own modulator and is used by the self-test to show
that every rule fires on a planted fault.

The bench also flags any unknown value driven into the block after reset, and
a sample monitor checks that no current channel strobes more often than once
every 8 clocks.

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

We count a cover point as hit when a passing test reaches it. Most of them are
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
- ``ag_event_read``, ``ag_capture_arm`` and ``ag_capture_dump`` do not exist
  yet, since their registers are not mapped.

Controller model and rule tests
-------------------------------

The controller model in ``dv/c/model_*.c`` is a transaction-level description
of the main path, written from the interface specification and the unit notes
without reference to the RTL. It has:

- the compensator, bit-exact to Compensator arithmetic: averaging of R valid
  samples with suspect samples skipped, the 3p3z sum, clamp, the clamped value
  in the history, preset, and the bank read at each update,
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

Compensator checker
~~~~~~~~~~~~~~~~~~~

``ag_comp_check`` is bound into ``ag_top`` in every top-level test. It takes the
verdicts, reference, configuration and coefficients at the compensator's inputs,
closes each control period as the arithmetic defines it and predicts the duty.
Every ``update_o`` strobe is compared with the prediction, and a mismatch is an
error that names the update and its closing sample. The arithmetic does not fix
the pipeline stage that reads the reference and the bank, so the checker accepts
any value they take between the closing sample and the strobe, and counts the
updates that needed a later value. A preset reloads the model. A period left
open when ``run_i`` falls is dropped, and an update already in flight may still
land.

On-time checker
~~~~~~~~~~~~~~~

``ag_ontime_check`` is bound into ``ag_top`` in the same way and judges every
high-side pulse at the pins against the duty at the modulator's input two cycles
before its carrier start. The pulse must rise ``max(dead_lh, 1)`` cycles after
the carrier start and last ``K - max(dead_lh, 1)`` cycles, where ``K`` is the
whole on-time plus the dither carry. The accumulator value is not visible, so the
checker keeps the set of the 16 values that are still consistent with the carries
seen so far. Each pulse narrows the set, and a carry that fits no value is an
error. A window is judged only when nothing else acts on the pulse: the phase is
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
the strobe of the first valid sample past the threshold, found through the
sample's timestamp. For OC it is two cycles before the last over pulse up to the
kill, for a sensor fault the first cycle of the sensor fault level of a carried
channel, and for a driver fault the first cycle in which the pin is high. The
kill, the last low side and the last gate are then measured in cycles from
clock 0 and held against the bounds of the protection note.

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
     - fail: UV after 2.48 us and 1.34 us, no phase added in time (known
       issue, the detector trip is not built)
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

A linear-loop release from 90 A to 10 A trips OV at 5 V and 12 V in. The
specification sets no release size for the linear loop, so no test asks for
it. The transient path is meant to handle large releases.

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator, because the
simulator counts neither. ``make coverage`` runs ``dv/scripts/coverage.py``,
which builds every bench of ``dv/tests/tests.list`` with ``--coverage-line``
and ``--coverage-user``, runs every registered test and holds the merged figure
against the target of 90% of the RTL's lines and branches.

- The benches are built first, all at once, through the runner's own build
  step, and the tests then run through the runner in ``build/coverage/run``.
  Each test writes its ``coverage.dat`` in its own run folder.
- The databases are merged with ``verilator_coverage``. Points of files under
  ``rtl/`` are kept, the exclusions are dropped, and the annotated sources are
  written to ``build/coverage/annotated``.
- ``build/coverage/report.txt`` holds the figures per unit and per file, the
  hit counts of the cover properties, every excluded point with its reason
  and every point that was missed.

We count as follows:

- ``--coverage-line`` gives two kinds of point. A line point covers a block of
  statements or a case item, and a branch point is one arm of an ``if``, an
  ``else`` or a ``?:``. ``--coverage-user`` adds the ``AG_COVER`` properties.
- A point is merged over every instance and bench that holds it, so a line is
  hit when any test reaches it in any instance.
- A line is a source line inside a line or branch point. The figure is the
  lines and branches hit over the lines and branches in total.
- Continuous assignments carry no line point, only the arms of their ``?:``.
  Files of types and instances alone (``ag_pkg.sv``, ``ag_regs_pkg.sv``,
  ``ag_phase_mgr.sv``, ``ag_top.sv``) hold no point and are listed as such.

The target fails when a bench does not build, a test fails that is not a known
issue, a test leaves no database, the merge fails, an exclusion no longer
matches its code, or the figure is under 90%. A missed target can be listed in
``dv/tests/known_issues.list`` under the name ``coverage``. Known-issue tests
count for coverage. They run with ``+verilator+error+limit+100000`` so that
they go on past their first ``$error`` and still write their database.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line, as file, anchor,
kind and reason, separated by ``|``.

- The anchor is text that must stand on exactly one line of the file, a range
  ``first .. last`` from such a line to the next line that holds the second
  text, or ``*`` for the whole file. An exclusion therefore follows its code
  when lines move, and fails the target when the code is gone.
- The kind is ``line``, ``branch`` or ``all``, and can be narrowed to one
  point comment of Verilator (``line/case``, ``branch/if``).

.. list-table::
   :header-rows: 1

   * - File
     - Points
     - Reason
   * - ``fakeram_256x64.sv``
     - all
     - simulation model of the SRAM macro, which synthesis replaces with the
       macro
   * - ``ag_pm_balance.sv``
     - case items of ``mean_recip``
     - Verilator records no hit on an arm whose body is a ``return`` (shown
       on a small module), and the function runs every clock
   * - ``ag_comp.sv``
     - the ``if (high)`` arm of ``slice``
     - the same, and the high slice feeds every part product
   * - ``ag_plant_terms.sv``
     - default arm of the state machine
     - ten states in four bits, so the arm is reached only from an unused
       encoding

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage`` on 8 cores with the
125 registered tests. Every test passed except the three known issues, whose
databases were merged too. The run took 286 s, of which the bench builds took
257 s, the tests 27 s and the report 2 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Lines and branches
   * - common
     - 506/509
     - 126/126
     - 99.5%
   * - regs
     - 161/161
     - 40/40
     - 100.0%
   * - sense
     - 349/355
     - 107/108
     - 98.5%
   * - seq
     - 138/138
     - 22/22
     - 100.0%
   * - comp
     - 212/214
     - 66/67
     - 98.9%
   * - pm
     - 706/712
     - 107/112
     - 98.7%
   * - dpwm
     - 208/211
     - 70/70
     - 98.9%
   * - prot
     - 142/142
     - 38/38
     - 100.0%
   * - all RTL
     - 2422/2442 (99.2%)
     - 576/583 (98.8%)
     - 99.1%

The missed points, by file:

.. list-table::
   :header-rows: 1

   * - File
     - Lines and branches
     - Missed
     - Reachable by
   * - ``ag_dpwm_override.sv``
     - 94.9%
     - an override loaded with a zero first length, hold and last length
     - an all-zero override in the DPWM unit bench
   * - ``ag_pm_cycle_avg.sv``
     - 95.7%
     - the saturation of a cycle average at either end
     - a phase current code at the range ends for a whole window
   * - ``ag_sense_isum.sv``
     - 96.3%
     - the clamp of the extrapolated phase current at either end
     - ``sense_ripple_slope`` with currents near the range ends
   * - ``ag_pm_handover.sv``
     - 97.5%
     - a handover started with a length of zero, and a leaving phase named
       while its handover has not started
     - a shed with ``PM_HANDOVER`` at zero
   * - ``ag_sense_chan.sv``
     - 98.2%
     - the repeat counter and the strobe timer held at their top value
     - a stuck code or a missing strobe that lasts past the counter range
       with the check turned off
   * - ``ag_pm_set.sv``
     - 98.6%
     - the substitution of 1 for a zero add or shed dwell, and a handover in
       which more phases are wanted but not more than the window holds
     - ``pm_shed_add`` with zero dwells
   * - ``ag_plant_terms.sv``
     - 98.8%
     - the downward correction step of the quotient
     - plant values for which the reciprocal estimate comes out high
   * - ``ag_comp.sv``
     - 98.9%
     - a push into the pending-update queue in the cycle that an update
       starts
     - a control period that closes in the cycle an update starts
   * - ``ag_pm_balance.sv``
     - 98.9%
     - the clamp of a phase duty at the top
     - a trim that adds to a duty near its maximum

Cover point status
~~~~~~~~~~~~~~~~~~

None of the cover points of this plan is yet a covergroup or a cover
property of the testbench. The RTL's own cover properties reach two of them,
and the rest are shown only by the tests that pass.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Measured by
   * - every phase count and switching frequency
     - nothing
   * - diode conduction both ways and DCM
     - nothing
   * - start from 0 V and into pre-bias
     - ``ColdStart`` (42 hits) and ``PreBiasStart`` (22) in ``ag_ref_seq``
   * - load steps up and down, 100 ns and 1 us edges
     - nothing
   * - reference ramps down and up, and a ramp during a load step
     - nothing. ``RampRetarget`` and ``RampPaused`` in ``ag_ref_seq`` cover a
       retarget and a pause, not the direction
   * - commits while running and of dead time or minimum times
     - nothing
   * - reset inside a transfer, between transfers and in a soft start
     - nothing
   * - a bus access in the first cycle after reset
     - nothing
   * - each fault class killing the gates within its bound
     - partly. ``HiccupRestart``, ``LatchByRetries`` and ``EscalatedOc`` in
       ``ag_prot`` and ``KillInBlank`` in ``ag_gate_guard`` are hit, but none
       is per class or per bound
   * - each converter impairment
     - nothing

Planned tests of the transient path
-----------------------------------

The transient detector, the solver, the estimator and the event and capture
unit are not built, so these tests are planned and not written. Each comes
from a case in the design review, and the rules they check are in the
transient path note.

.. list-table::
   :header-rows: 1

   * - Planned test
     - Case
     - Pass condition
   * - ``release_full_load``
     - TOB, 200 A to 0 A and 100 A to 0 A releases at 1.0 V and 0.5 V out
       (R2-1, DR-01)
     - no suspect current sample, the phase window held, the output back
       inside plus or minus 1% within 1.5 times the ideal solution's settling
       time, where the ideal solution integrates the actual output voltage
   * - ``settle_timeout``
     - TOB with coefficients that leave a 15 mV oscillation, then a load step
       (R2-2)
     - the event closes at the settle timeout with one log entry marked not
       settled, and a commit and a reference ramp written after it proceed
   * - ``event_kill_closes``
     - a protection fault during an override (R2-2)
     - the event closes with ``FallbackProtection`` logged
   * - ``resolve_min_on``
     - TOB, 40 A step up with 1 mV of voltage noise at the re-solve (R2-4)
     - no high-side pulse shorter than the minimum on-time is requested, and
       the sequence ends within 2 A of the load
   * - ``outlier_in_override``
     - TOB, 200 A release with current outliers at 1 per 1,000 (R2-3)
     - the override runs to its end with no fallback
   * - ``cut_interval``
     - release with the time maximum below the needed t_off (DR-02)
     - a re-solve at the end of the cut interval, no OV
   * - ``false_trigger``
     - 24 million clocks of noise, outliers single and paired, stuck and
       missing strobes (DR-08, DR-13)
     - fewer than one trigger per million samples, run time reported
