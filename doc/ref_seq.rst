Reference sequencer
===================

``ag_ref_seq`` owns the voltage reference and decides when the converter may
switch. It starts the output from whatever voltage is already on it (the
pre-bias), presets the compensator to the duty that holds that voltage, ramps
the reference to the target at the soft-start slew and reports power good once
the output has followed it there.
Later target changes move the reference at a programmed slew.

The reference is held as an unsigned Q12.24 code (``vref_fine_o``), so a slow
slew still moves it every clock. ``vref_o`` is its integer part, in the output
voltage format of 0.5 mV per LSB. Every output is a register.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_i.ss_slew``
     - in
     - Soft-start slew in uV/us (``SEQ_SS_SLEW``).
   * - ``enable_i``
     - in
     - ``CTRL.ENABLE``.
   * - ``kill_i``, ``restart_i``
     - in
     - From the protection supervisor.
   * - ``target_mv_i``, ``slew_i``, ``go_i``
     - in
     - ``VREF_TARGET`` in mV, ``VREF_SLEW`` in uV/us and the pulse of a
       ``VREF_TARGET`` write.
   * - ``vout_i``
     - in
     - Output voltage verdicts. Only beats with ``ok`` high are averaged.
   * - ``terms_i``
     - in
     - Plant terms. ``valid`` and ``inv_vin`` (floor(2^32 / Vin in mV)) are used.
   * - ``event_open_i``
     - in
     - A transient event is open. Ramps pause while it is high.
   * - ``vref_o``, ``vref_fine_o``
     - out
     - Reference, integer code and Q12.24.
   * - ``run_o``
     - out
     - The converter may switch.
   * - ``pgood_o``
     - out
     - Power good, from the end of soft start (the output at the target) until
       kill, restart or disable.
   * - ``ss_active_o``
     - out
     - Soft start in progress, from the clock after the start until power good.
   * - ``ramp_busy_o``, ``ramp_done_o``
     - out
     - A ramp started by ``go_i`` is running, and its one-clock end pulse.
   * - ``low_disable_o``
     - out
     - Low sides held off.
   * - ``preset_o``, ``preset_duty_o``
     - out
     - One-clock compensator preset and its duty (Q0.16), which holds its value.

Soft start
----------

A soft start begins in a clock with ``enable_i`` high and ``kill_i`` low in
which either ``enable_i`` has just risen or ``restart_i`` pulses. Call that
clock S. The steps, with the clock in which each is seen at the outputs:

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - S + 1
     - ``ss_active_o`` rises, ``run_o`` and ``pgood_o`` are low,
       ``low_disable_o`` is high. Valid ``vout_i`` beats from this clock on
       are summed, and suspect beats are skipped.
   * - B
     - The 16th valid beat. The pre-bias level is v_pre = floor(sum / 16).
   * - B + 3
     - ``run_o`` rises, ``preset_o`` pulses with ``preset_duty_o``, and
       ``vref_o`` equals v_pre with a zero fraction. This needs
       ``terms_i.valid`` in clock B + 1. If it is low, the sequencer waits,
       and these outputs appear 2 clocks after the first clock with it high.
   * - B + 3 + N
     - ``vref_o`` reaches the target. N is the number of ramp steps (see Ramp
       arithmetic).
   * - G + 1
     - ``pgood_o`` rises and ``ss_active_o`` falls. G is the clock of the 16th
       valid beat of the first group of 16, counted from clock B + 3 + N, whose
       average lies within the output window below.

The preset duty is

    preset_duty = min(0xFFFF, (v_pre x inv_vin) >> 17)

which is (v_pre in mV x inv_vin) >> 16 with the half-millivolt kept. At
12 V in and a pre-bias of 1200 codes (600 mV) it gives 3276, or 0.04999.

The target of the soft start is ``target_mv_i`` x 2 codes, read in clock B + 2.
The ramp runs at ``cfg_i.ss_slew``, also read in clock B + 2, up or down from
v_pre as the target requires. A cold start needs nothing special: code 0 is a
valid sample, so v_pre is 0, the preset duty is 0 and the ramp starts from
zero.

``low_disable_o`` keeps the low sides off until the reference is past the
pre-bias, so that a pre-biased output is never pulled down. It falls in the
clock after ``vref_o`` is first at or above v_pre + 20 codes (10 mV), or when
the reference reaches the target if that comes first. The second case covers a pre-bias above the
target, which is ramped down with the low sides off all the way.

Power good waits for the output because the linear loop lags a soft-start
ramp by the slew over its velocity gain. With the slower compensator designs
at 0.5 MHz this lag is 170 to 220 mV at 20 mV/us, and the UV check, which is
armed by power good, would otherwise trip as soon as the ramp ends. The
sequencer sums valid beats in groups of 16 from clock B + 3 + N, the clock in
which ``vref_o`` first shows the target, and a group whose average a (floor of
the sum over 16) satisfies

    |a - target| <= (target >> 5) + 8

raises power good. Otherwise the next group is tried. The window is 3.1% of
the target plus 4 mV, 35 mV at 1.0 V. A ``go_i`` while the sequencer waits
changes the target and takes the soft start back to its ramp. The reference
takes no step in the clock of ``go_i`` or in the clock after it.

The averaging has no timeout, neither for the pre-bias nor for power good.
If no valid voltage sample arrives, the sequencer waits in soft start and the
sensor fault of the protection supervisor ends the attempt. An output that
never reaches the window leaves power good low, and the OV check, which does
not wait for power good, still applies.

Ramps
-----

A ``go_i`` pulse while power good is high starts a ramp. In the clock of
``go_i`` the sequencer takes ``target_mv_i`` x 2 as the target and ``slew_i``
as the slew, and the reference does not move in that clock. ``ramp_busy_o`` is
high from the next clock for N clocks, in each of which the reference takes
one step. ``vref_o`` equals the target, ``ramp_done_o`` pulses and
``ramp_busy_o`` falls in clock go + N + 1.

A ``go_i`` during a ramp starts a new ramp from where the reference stands,
with the new target and slew, and the interrupted ramp gives no
``ramp_done_o``. A ``go_i`` to the present reference still takes one step and
gives ``ramp_done_o`` in clock go + 2.

A ``go_i`` during the ramp of a soft start changes its target, and the soft
start goes on at the soft-start slew to the new target. The reference does not
move in that clock. No ``ramp_done_o`` is given, and power good marks the end
as usual. A ``go_i`` at any other time is ignored, because the next soft start
reads ``target_mv_i`` anyway.

Every clock with ``event_open_i`` high, in a soft-start ramp or in a ramp,
holds the reference and takes no step, so each such clock delays the end by
one clock.

Ramp arithmetic
~~~~~~~~~~~~~~~

A slew of 1 uV/us moves the reference by 3 nV per 3.0 ns clock, which is
6 x 10^-6 LSB or 100.663 units of the Q.24 fraction. The per-clock increment is
formed with one constant multiply:

    inc = (slew x 25770) >> 8

in units of 2^-24 LSB. 25770 / 256 = 100.664, which is 7.6 ppm fast. The
largest slew, 65,535 uV/us, gives 6,597,019 (0.39 LSB per clock).

Each step adds inc to the fine reference or subtracts it. The step that would
reach or pass the target puts the reference exactly on the target instead, so
a ramp of distance D (in Q12.24 units) takes

    N = ceil(D / inc)

steps, and a ramp of distance 0 takes one. A slew of 0 gives inc = 0, which we
treat as a jump to the target in one step.

.. list-table::
   :header-rows: 1

   * - Slew (uV/us)
     - inc
     - N for 0 to 1000 mV
   * - 1000 (reset value)
     - 100,664
     - 333,332 (1.0 ms)
   * - 30,000
     - 3,019,921
     - 11,112
   * - 65,535
     - 6,597,019
     - 5,087

Kill, restart and enable
------------------------

``kill_i`` high stops the converter. In the next clock ``run_o``,
``pgood_o``, ``ss_active_o`` and ``ramp_busy_o`` are low, ``low_disable_o`` is
high and the reference holds its value. The sequencer then waits for
``restart_i`` (the end of a hiccup, or a clear of a latched fault) or for
``enable_i`` to fall and rise again. A rising ``enable_i`` with ``kill_i`` high
does not start a soft start, so the sequencer waits for ``restart_i``.

``restart_i`` with ``enable_i`` high and ``kill_i`` low starts a new soft start
from any state. The pre-bias is averaged again, because the output has decayed
during the hiccup.

``enable_i`` low takes precedence over everything. In the next clock the
reference is 0, every output except ``low_disable_o`` is low and the
sequencer is idle. ``preset_duty_o`` keeps its last value.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Use here
   * - ``SEQ_SS_SLEW``
     - soft-start slew in uV/us
   * - ``VREF_TARGET``
     - target in mV, a write gives ``go_i``
   * - ``VREF_SLEW``
     - slew of later ramps in uV/us
   * - ``VREF_NOW``
     - ``vref_o``
   * - ``STATUS``
     - RUN, PGOOD, SOFT_START and RAMP_BUSY are ``run_o``, ``pgood_o``,
       ``ss_active_o`` and ``ramp_busy_o``

Verification
------------

The unit testbench (``dv/unit/seq``) feeds voltage samples every 8 clocks and
follows every ramp clock by clock against the arithmetic above. Where a test
needs power good, the samples follow the reference after the launch, and power
good must then come within two groups of 16 beats.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``seq_cold``
     - start from 0 V, launch at B + 3, low-side point, soft-start length, no
       power good with the output at 0 V or one code below the window, power
       good at its lower edge
   * - ``seq_prebias``
     - noisy pre-bias with suspect beats skipped, preset duty, pre-bias above
       the target ramped down with the low sides off, no power good one code
       above the window, power good at its upper edge
   * - ``seq_ramp``
     - ramp up and down, a 100-clock event pause, retarget mid-ramp, zero
       distance, zero slew
   * - ``seq_retarget``
     - ``VREF_TARGET`` write during soft start, with an event pause
   * - ``seq_kill``
     - kill and restart, enable under kill, kill during soft start, enable
       toggle, launch waiting for the plant terms
