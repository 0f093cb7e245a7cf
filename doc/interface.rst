Argentite-PWM interface
=======================

Argentite-PWM has one clock, ``clk_i`` (333.33 MHz, 3.0 ns), and one DPWM tick is
one clock. Every sample port is qualified by a one-clock strobe that is an enable
in ``clk_i``. The only asynchronous inputs are ``rst_ni`` and ``drv_fault_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, rising edge.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Release is synchronized inside.
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control, sampled at the rising edge. See Register access.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte strobes, honoured on read-write registers.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored. Every access is allowed whatever its protection type.
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data, from a register. Zero outside the access cycle of a read and
       on an error.
   * - ``apb_pready_o``
     - out
     - 1
     - Low while the internal reset is held, and for the one wait state of a
       ``CAP_DATA_LO`` read (see Capture). High otherwise.
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error response in the access cycle, see Register access. Low at all
       other times.
   * - ``vout_code_i``, ``vout_stb_i``
     - in
     - 12, 1
     - Output voltage sample, unsigned, 0.5 mV per LSB. Nominal strobe every 8 clocks.
   * - ``iph_code_i[k]``, ``iph_stb_i[k]``
     - in
     - 8 x 10, 8
     - Phase current samples. Current is (code - 427) x 93.75 mA. Each phase has its
       own strobe, at most one every 8 clocks, not aligned to the others.
   * - ``vin_code_i``, ``vin_stb_i``
     - in
     - 12, 1
     - Input voltage sample, 4 mV per LSB.
   * - ``pwmh_o[k]``, ``pwml_o[k]``
     - out
     - 8, 8
     - High- and low-side gate commands, registered.
   * - ``drv_fault_i[k]``
     - in
     - 8
     - Gate-driver fault, asynchronous, synchronized by two flops.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, high while any ``IRQ_STATUS`` bit is set whose
       ``IRQ_ENABLE`` bit is set. It changes at the same clock edge as those
       registers.

Numeric formats
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Output voltage and reference
     - Unsigned code, 0.5 mV per LSB (12 bits)
   * - Phase current
     - Signed, 93.75 mA per LSB, code minus 427 (11 bits)
   * - Summed current
     - Signed, 93.75 mA per LSB (15 bits)
   * - Input voltage
     - Unsigned code, 4 mV per LSB (12 bits)
   * - Duty
     - Unsigned Q0.16 fraction of the period
   * - On-time
     - Ticks with 4 fraction bits (14 bits)
   * - Compensator coefficient
     - Signed 24 bits, see Compensator arithmetic
   * - Timestamps
     - Free-running 16-bit clock count

Compensator arithmetic
----------------------

The compensator runs once per control period of R valid voltage samples, where
R is ``2^COMP_CFG.RATE``. The average is ``v_avg = (sum of R valid codes) >> RATE``,
each code taken after the step limit of ``COMP_STEP`` (Compensator and plant terms,
Error step limit), and the error is ``e[n] = vref - v_avg`` (signed, 0.5 mV per LSB), where ``vref``
is the integer part of the reference at the update. Suspect samples are not
counted. With the output history ``u`` held as signed Q2.22 duty, and with
``lo = DUTY_MIN * 2^6`` and ``hi = DUTY_MAX * 2^6``::

    acc  = sum(i=0..3) b_i * e[n-i] * 2^20  -  sum(i=1..3) a_i * u[n-i]
    x    = acc >>> 20
    duty = clamp(x, lo, hi) >> 6

``>>>`` is an arithmetic shift (floor). The history takes x and not the
clamped value, so that the zeros and the poles of the bank keep their own
state through a clamp. The anti-windup is a conditional integration on the
integrator step ``g = (b0 + b1 + b2 + b3) * e[n]``::

    u[n] = max(x - g, hi)    if x > hi and g >= 0
    u[n] = min(x - g, lo)    if x < lo and g < 0
    u[n] = x                 otherwise

saturated to the signed 24-bit range of the history (-2^23 to 2^23 - 1). For a
bank whose denominator has its root at z = 1 (1 + a1 + a2 + a3 = 0, as in every
design of the coefficient script), leaving g out of ``u[n]`` leaves the
integrator where it was. Past a limit the integrator therefore goes no further
than that limit, while the other terms follow the error, and once the error
turns the duty leaves the limit without a wound-up integrator behind it. From
there the duty is the bank's linear response, so the lead brakes an output that
falls back toward the reference with a duty above its steady value. On the
default plant a 110 A to 20 A release in LINEAR peaks at about 1,079 mV, and the
duty then reaches 7,000 to 7,100 against a steady 6,360 while the output is
still 5 to 15 mV above the reference and falling.

A preset loads ``u[n-1..n-3]`` with the preset duty times 2^6 and clears the
error history, so the integrator starts at the preset duty. A constant error E
after a preset then takes the bank's step response, on the reset bank 7,082 E,
10,872 E and 7,077 E above the preset in history LSB on the first three updates,
falling toward the integrator's ramp after that. Where that response reaches a
limit, the integrator still moves only by its own steps and not by the clamp.
The bank is taken from the committed ``COMP_CFG.BANK`` at the start of each
update, so a swap falls between two updates and keeps the history.

The following rules settle the cases that the formula leaves open:

- ``vref``, the bank and the duty limits are taken in the clock of the beat
  that closes the control period. The coefficients are read while the
  products are formed, so software must never write the bank in use.
- When ``DUTY_MIN`` is above ``DUTY_MAX`` the output is ``DUTY_MAX``, because
  the upper limit is applied last.
- ``RATE`` values above 4 act as 4. A change of the rate in force discards
  the partial average and starts a fresh one, so a change from 5 to 6 does not.
- A preset also discards the partial average and cancels an update that has
  not yet been issued. It sets the duty output directly without an update
  pulse, since the phase manager reads the duty level.
- While the converter is stopped the partial average is cleared. An update
  whose closing beat was already taken still completes.

Register access
---------------

The register file is an APB4 slave with 32-bit data. Every transfer but a read
of ``CAP_DATA_LO`` takes a setup cycle and one access cycle with no wait state, and the next transfer can
start in the clock after the access cycle with no idle cycle between them.
We number clock edges from the rising edge that ends the access cycle, edge 0.

- A write takes effect at edge 0. A read whose setup cycle follows edge 0 (a
  back-to-back read) already returns the new value.
- A read returns the register contents of the clock before the access cycle,
  as they stand just before the edge that ends the setup cycle. A change made
  at that edge is seen by the next read.
- ``PADDR[1:0]`` and ``PPROT`` are ignored. Every register is one 32-bit word.
- Fields that are not listed read as zero, and writes to them are ignored.
- ``PSTRB`` selects the bytes that a write changes on every read-write,
  shadow, coefficient and W1C register. A write with ``PSTRB`` = 0 changes
  nothing and answers without error. A command bit (``COMMIT``,
  ``FAULT_CLEAR``) acts only when its byte strobe is set.
- The write-only registers ``FAULT_CLEAR``, ``PEST_CTRL`` and ``CAP_CMD``
  read as zero without an error.
- A read of ``CAP_DATA_LO`` is judged like every other read, on the state in
  its setup cycle. If a capture is armed and not done in that clock, the read
  is refused. Otherwise the RAM is read in the first access cycle, ``PREADY``
  is low for that one clock, and the word is returned in the second.

A transfer answers with ``PSLVERR`` high in its access cycle in the cases
below. The transfer has no effect and ``PRDATA`` is zero.

.. list-table::
   :header-rows: 1

   * - Case
     - Direction
   * - Address not in the map, or in a reserved range
     - read and write
   * - Read-only register (``ID``, ``STATUS``, ``FAULT_STATUS``,
       ``FAULT_FIRST``, ``VREF_NOW``, ``TELEM_*``, ``EVT_INFO`` to
       ``EVT_COUNT``, ``PEST_L``, ``PEST_C``, ``PEST_COUNT``, ``CAP_STATUS``,
       ``CAP_DATA_LO``, ``CAP_DATA_HI``), with any strobes
     - write
   * - ``CAP_DATA_LO`` while a capture is armed and not done
     - read
   * - Coefficient of a bank in use while ``CTRL.ENABLE`` is 1, with any
       strobes (see Coefficient banks)
     - write

Register map
------------

The access types are:

- RO: read only.
- RW: read and write, acts at once.
- RW, shadow: read and write. Reads return the shadow, and the units see the
  copy taken at the last commit.
- W1C: a one written to a bit clears it.
- WO: write only, reads as zero.
- CMD: a written one starts an action, and reads return a status bit.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - 0x41475057
     - [31:0] "AGPW"
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000000
     - [0] ENABLE (0). The block starts and runs while it is 1.
   * - 0x008
     - ``COMMIT``
     - CMD
     - 0x00000000
     - [0] write 1 requests a commit, reads PENDING (0). Writing 0 does nothing.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x00FF0800
     - [0] RUN, [1] PGOOD, [2] COMMIT_PENDING, [3] SOFT_START, [4] RAMP_BUSY,
       [5] KILL, [6] LATCHED, [7] EVENT_OPEN (also high in the clock of an
       accepted trip beat), [11:8] N_ACTIVE, [23:16] ACTIVE mask, [25:24] MODE
       (committed), [26] BANK used by the compensator
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - [0] FAULT, [1] PGOOD rose, [2] COMMIT applied, [3] RAMP done,
       [4] EVENT logged, [5] CAPTURE done
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - [5:0] one enable per ``IRQ_STATUS`` bit (0)
   * - 0x018
     - ``FAULT_STATUS``
     - RO
     - 0x00000000
     - [4:0] sticky per class (OC, OV, UV, SENSOR, DRIVER), [15:8] OC phases,
       [23:16] driver phases, [24] LATCHED, [25] HICCUP, [31:28] retry count
   * - 0x01C
     - ``FAULT_FIRST``
     - RO
     - 0x00000000
     - [0] VALID, [6:4] class, [11:8] phase or channel (8 Vout, 9 Vin)
   * - 0x020
     - ``FAULT_CLEAR``
     - WO
     - 0x00000000
     - [0] write 1 clears the sticky status and a latched fault
   * - 0x024
     - ``VREF_TARGET``
     - RW
     - 0x000003E8
     - [10:0] target in mV (1000). A write may start a ramp (see Commands).
   * - 0x028
     - ``VREF_SLEW``
     - RW
     - 0x000003E8
     - [15:0] ramp slew in uV/us (1000)
   * - 0x02C
     - ``VREF_NOW``
     - RO
     - 0x00000000
     - [11:0] present reference code
   * - 0x030
     - ``TELEM_V``
     - RO
     - 0x00000000
     - [11:0] last valid Vout code, [27:16] last valid Vin code
   * - 0x034
     - ``TELEM_I``
     - RO
     - 0x00000000
     - [30:0] last summed current, sign-extended from 15 bits, [31] its valid
       bit
   * - 0x038
     - ``TELEM_DUTY``
     - RO
     - 0x00000000
     - [15:0] compensator duty
   * - 0x03C
     - reserved
     -
     -
     -
   * - 0x040
     - ``MODE``
     - RW, shadow
     - 0x00000000
     - [1:0] 0 LINEAR, 1 LINEAR_SHED, 2 TOB, 3 TOB_ADAPTIVE (0)
   * - 0x044
     - ``PHASES``
     - RW, shadow
     - 0x00000108
     - [3:0] COUNT 1..8 (8), [11:8] MIN for shedding (1)
   * - 0x048
     - ``PLANT_L``
     - RW, shadow
     - 0x00000078
     - [15:0] per-phase inductance in nH (120)
   * - 0x04C
     - ``PLANT_C``
     - RW, shadow
     - 0x000003E8
     - [15:0] output capacitance in uF (1000)
   * - 0x050
     - ``PLANT_ESR``
     - RW, shadow
     - 0x0000012C
     - [15:0] ESR in uOhm (300)
   * - 0x054
     - ``PLANT_VIN``
     - RW, shadow
     - 0x00002EE0
     - [15:0] nominal input voltage in mV (12000)
   * - 0x058
     - ``DPWM_PERIOD``
     - RW, shadow
     - 0x0000014D
     - [9:0] switching period in ticks, 167..667 (333)
   * - 0x05C
     - ``DPWM_DEAD``
     - RW, shadow
     - 0x00000404
     - [5:0] high-to-low dead time (4), [13:8] low-to-high dead time (4), ticks,
       [16] COMP_OFF, 1 switches the dead-time compensation off (0)
   * - 0x060
     - ``DPWM_MINTIME``
     - RW, shadow
     - 0x00010A0A
     - [7:0] minimum on-time (10), [15:8] minimum off-time (10), [16] DITHER (1)
   * - 0x064
     - ``COMP_CFG``
     - RW, shadow
     - 0x00000002
     - [2:0] RATE, R = 2^RATE, 0..4 (2), [8] BANK (0)
   * - 0x068
     - ``COMP_DUTY_LIM``
     - RW, shadow
     - 0x80000000
     - [15:0] DUTY_MIN (0), [31:16] DUTY_MAX (0x8000)
   * - 0x06C
     - ``PM_ROTATE``
     - RW, shadow
     - 0x00000000
     - [15:0] cycles between rotations, 0 off (0)
   * - 0x070
     - ``PM_BALANCE``
     - RW, shadow
     - 0x02000006
     - [3:0] integrator shift (6), [26:16] trim limit in duty LSB (0x200)
   * - 0x074
     - ``PM_SHED_THRESH``
     - RW, shadow
     - 0x005500D5
     - [14:0] ADD current per active phase (213), [30:16] SHED (85), current LSB
   * - 0x078
     - ``PM_DWELL``
     - RW, shadow
     - 0x00400004
     - [11:0] add dwell (4), [27:16] shed dwell (64), switching cycles
   * - 0x07C
     - ``PM_HANDOVER``
     - RW, shadow
     - 0x00100020
     - [7:0] ramp-down cycles (32), [23:16] zero band in current LSB (16)
   * - 0x080
     - ``SEQ_SS_SLEW``
     - RW, shadow
     - 0x000003E8
     - [15:0] soft-start slew in uV/us (1000)
   * - 0x084
     - ``PROT_OC``
     - RW, shadow
     - 0x0008038B
     - [9:0] OC limit code (907), [23:16] escalation run in cycles (8)
   * - 0x088
     - ``PROT_OVUV``
     - RW, shadow
     - 0x06400960
     - [11:0] OV code (2400), [27:16] UV code (1600)
   * - 0x08C
     - ``PROT_RESP``
     - RW, shadow
     - 0x00000300
     - [4:0] latch per class, 1 latch, 0 hiccup (0), [11:8] hiccup retries (3)
   * - 0x090
     - ``PROT_HICCUP``
     - RW, shadow
     - 0x00000064
     - [15:0] hiccup off time in units of 1024 clocks (100)
   * - 0x094
     - ``SENSE_V_RANGE``
     - RW, shadow
     - 0x0FA00000
     - [11:0] LO (0), [27:16] HI (4000)
   * - 0x098
     - ``SENSE_I_RANGE``
     - RW, shadow
     - 0x03FE0001
     - [9:0] LO (1), [25:16] HI (1022)
   * - 0x09C
     - ``SENSE_VIN_RANGE``
     - RW, shadow
     - 0x0FA000FA
     - [11:0] LO (250), [27:16] HI (4000)
   * - 0x0A0
     - ``SENSE_STUCK``
     - RW, shadow
     - 0x08000800
     - [15:0] voltage (2048), [31:16] current (2048), samples, 0 off
   * - 0x0A4
     - ``SENSE_STUCK_VIN``
     - RW, shadow
     - 0x00000000
     - [15:0] input voltage, samples, 0 off (0)
   * - 0x0A8
     - ``SENSE_TIMEOUT``
     - RW, shadow
     - 0x02002018
     - [7:0] voltage (24), [15:8] current (32), [25:16] input voltage (512), clocks
   * - 0x0AC
     - ``SENSE_HAMPEL_V``
     - RW, shadow
     - 0x00180430
     - [7:0] k in Q4.4 (48), [15:8] MAD floor (4), [23:16] confirm tolerance (24)
   * - 0x0B0
     - ``SENSE_HAMPEL_I``
     - RW, shadow
     - 0x00100430
     - [7:0] k (48), [15:8] floor (4), [23:16] tolerance (16)
   * - 0x0B4
     - ``SENSE_HAMPEL_VIN``
     - RW, shadow
     - 0x00080430
     - [7:0] k (48), [15:8] floor (4), [23:16] tolerance (8)
   * - 0x0B8
     - ``SENSE_PERSIST``
     - RW, shadow
     - 0x00101010
     - [7:0] voltage (16), [15:8] current (16), [23:16] input voltage (16), samples
   * - 0x0BC
     - ``SENSE_ISUM_AGE``
     - RW, shadow
     - 0x00000018
     - [7:0] maximum age of a phase sample in the sum, clocks (24)
   * - 0x0C0
     - ``TDET_THRESH``
     - RW, shadow
     - 0x000C0030
     - [11:0] HIGH (48), [27:16] LOW (12), deviation in voltage LSB
   * - 0x0C4
     - ``TDET_RELEASE``
     - RW, shadow
     - 0x08100008
     - [11:0] BAND (8), [23:16] COUNT in samples (16), [27:24] WINDOW W, 4..8 (8)
   * - 0x0C8
     - ``TDET_SLOPE``
     - RW, shadow
     - 0x00000100
     - [15:0] MIN, slope magnitude for the low threshold, voltage LSB per tick,
       Q5.10 (256, two LSB a sample)
   * - 0x0CC
     - ``TDET_PLAUS``
     - RW, shadow
     - 0x006B0030
     - [7:0] REL in 1/256 (48), [30:16] ABS in current LSB (107, 10 A)
   * - 0x0D0
     - ``TDET_SECOND``
     - RW, shadow
     - 0x00040140
     - [14:0] STEP in current LSB (320, 30 A), [23:16] COUNT in samples (4)
   * - 0x0D4
     - ``CBS_WINDOW``
     - RW, shadow
     - 0x06AB01AB
     - [10:0] I_MAX (427, 40.0 A), [26:16] I_MIN (-341, -32.0 A), signed
       per-phase current LSB
   * - 0x0D8
     - ``CBS_TMAX``
     - RW, shadow
     - 0x1F401F40
     - [12:0] T_ON_MAX (8000), [28:16] T_OFF_MAX (8000), ticks
   * - 0x0DC
     - ``CBS_THOLD``
     - RW, shadow
     - 0x00001F40
     - [12:0] T_HOLD_MAX in ticks (8000)
   * - 0x0E0
     - ``CBS_HEADROOM``
     - RW, shadow
     - 0x000003E8
     - [15:0] minimum Vin - Vo in mV (1000)
   * - 0x0E4
     - ``CBS_SETTLE``
     - RW, shadow
     - 0x00200014
     - [11:0] BAND in voltage LSB (20, 1% of 1.0 V), [23:16] COUNT in samples (32)
   * - 0x0E8
     - ``CBS_TIMEOUT``
     - RW, shadow
     - 0x00002000
     - [15:0] settle timeout in voltage-sample periods of 8 clocks (8192)
   * - 0x0EC
     - ``PEST_GAIN``
     - RW, shadow
     - 0x00000002
     - [3:0] SHIFT, each update moves by the error >> SHIFT (2)
   * - 0x0F0
     - ``PEST_L_BOUNDS``
     - RW, shadow
     - 0x00F0003C
     - [15:0] MIN (60), [31:16] MAX (240), nH
   * - 0x0F4
     - ``PEST_C_BOUNDS``
     - RW, shadow
     - 0x07D001F4
     - [15:0] MIN (500), [31:16] MAX (2000), uF
   * - 0x0F8
     - ``TDET_FALSE``
     - RW, shadow
     - 0x00000006
     - [11:0] BAND, voltage LSB. A trip's pair is checked for a false trip
       when its mean lies at least twice BAND beyond the pre-trip deviation.
       0 switches the false-trip check off (6)
   * - 0x0FC
     - ``COMP_STEP``
     - RW, shadow
     - 0x00000020
     - [7:0] STEP, largest change of the compensator's error input from one
       valid sample to the next in voltage LSB, 0 switches the limit off (32)
   * - 0x100 to 0x118
     - ``COEF0_B0`` .. ``COEF0_A3``
     - RW
     - see below
     - [23:0] bank 0 coefficients b0, b1, b2, b3, a1, a2, a3, sign-extended on read
   * - 0x11C
     - reserved
     -
     -
     -
   * - 0x120 to 0x138
     - ``COEF1_B0`` .. ``COEF1_A3``
     - RW
     - 0x00000000
     - [23:0] bank 1 coefficients
   * - 0x13C to 0x1FC
     - reserved
     -
     -
     -
   * - 0x200
     - ``EVT_INDEX``
     - RW
     - 0x00000000
     - [3:0] AGE, 0 is the newest entry (0). A write latches the snapshot read
       through ``EVT_INFO`` to ``EVT_TAKEOVER`` (see Event log).
   * - 0x204
     - ``EVT_INFO``
     - RO
     - 0x00000000
     - [0] VALID, [1] DIR (1 step up, 0 release), [7:4] FALLBACK, [31:16] SEQ
   * - 0x208
     - ``EVT_PEAK``
     - RO
     - 0x00000000
     - [31:0] peak deviation v - vref in voltage LSB, sign-extended from 14 bits
   * - 0x20C
     - ``EVT_DI``
     - RO
     - 0x00000000
     - [31:0] step estimate used in current LSB, sign-extended from 15 bits
   * - 0x210
     - ``EVT_TIMES``
     - RO
     - 0x00000000
     - [12:0] T_ON, [28:16] T_OFF, ticks
   * - 0x214
     - ``EVT_HOLD``
     - RO
     - 0x00000000
     - [12:0] T_HOLD, ticks
   * - 0x218
     - ``EVT_SETTLE``
     - RO
     - 0x00000000
     - [23:0] settling time in clocks
   * - 0x21C
     - ``EVT_TAKEOVER``
     - RO
     - 0x00000000
     - [15:0] TAKEOVER in clocks, [31:16] TRIP_TS
   * - 0x220
     - ``EVT_COUNT``
     - RO
     - 0x00000000
     - [15:0] TOTAL events logged, [31:16] LOST entries overwritten
   * - 0x224 to 0x22C
     - reserved
     -
     -
     -
   * - 0x230
     - ``PEST_L``
     - RO
     - 0x00000780
     - [19:0] effective L per phase in nH, Q16.4 (120)
   * - 0x234
     - ``PEST_C``
     - RO
     - 0x00003E80
     - [19:0] effective C in uF, Q16.4 (1000)
   * - 0x238
     - ``PEST_COUNT``
     - RO
     - 0x00000000
     - [15:0] USED events, [31:16] IGNORED events
   * - 0x23C
     - ``PEST_CTRL``
     - WO
     - 0x00000000
     - [0] write 1 loads the effective L and C from the committed
       ``PLANT_L`` and ``PLANT_C``, after the close of an open event
   * - 0x240
     - ``CAP_CTRL``
     - RW
     - 0x00000000
     - [1:0] TRIGGER: 0 transient (a detector trip), 1 fault, 2 software (0);
       3 acts as software
   * - 0x244
     - ``CAP_COUNT``
     - RW
     - 0x03000100
     - [10:0] PRE (256), [26:16] POST (768), entries
   * - 0x248
     - ``CAP_CMD``
     - WO
     - 0x00000000
     - [0] ARM, [1] TRIGGER (software trigger)
   * - 0x24C
     - ``CAP_STATUS``
     - RO
     - 0x00000000
     - [0] ARMED, [1] TRIGGERED, [2] DONE, [14:4] COUNT of entries held,
       [25:16] START, RAM address of the oldest entry
   * - 0x250
     - ``CAP_INDEX``
     - RW
     - 0x00000000
     - [9:0] entry to read, counted from the oldest (0)
   * - 0x254
     - ``CAP_DATA_LO``
     - RO
     - 0x00000000
     - [31:0] bits 31:0 of entry ``CAP_INDEX``, one wait state
   * - 0x258
     - ``CAP_DATA_HI``
     - RO
     - 0x00000000
     - [31:0] bits 63:32 of the entry of the last ``CAP_DATA_LO`` read. The read
       advances ``CAP_INDEX`` by one, modulo 1024.
   * - 0x25C to 0xFFC
     - reserved
     -
     -
     -

The reset values of ``STATUS``, ``FAULT_*``, ``VREF_NOW`` and ``TELEM_*`` are
what the block reports after a reset while it is disabled and sees no sample.
While the converter is stopped, ``STATUS.ACTIVE`` and ``STATUS.N_ACTIVE`` show
the committed phase window (Phase manager, Reset and run low), which is
phases 0 to 7 after reset.

Values outside the ranges given above are stored as written. The units that
use them clamp or refuse them as their own sections state, and software must
keep to the ranges.

Bank 0 resets to the coefficients designed for the default plant (8 phases of
120 nH, 1 MHz, 12 V to 1.0 V, R = 4), read back sign-extended:

.. list-table::
   :header-rows: 1

   * - Register
     - Reset
   * - ``COEF0_B0``
     - 0x00001BAA
   * - ``COEF0_B1``
     - 0xFFFFE54A
   * - ``COEF0_B2``
     - 0xFFFFE458
   * - ``COEF0_B3``
     - 0x00001AB8
   * - ``COEF0_A1``
     - 0xFFE7FCEC
   * - ``COEF0_A2``
     - 0x00056E42
   * - ``COEF0_A3``
     - 0x000294D2

The C header ``sw/ag_regs.h`` carries the same offsets, field masks and shifts
and reset values, and a test reads every register against it.

Shadow registers and commit
---------------------------

Software writes the shadow registers (``MODE`` to ``COMP_STEP``) and then
writes 1 to ``COMMIT`` bit 0. The units keep working from the configuration of
the last commit until the commit is applied. The apply copies every shadow
register into the configuration in use at one clock edge, so the units never
see a mix of old and new values.

A request sets PENDING (``COMMIT`` bit 0 and ``STATUS.COMMIT_PENDING``) at the
edge that completes the ``COMMIT`` write. From then on, the commit is applied
at the first rising edge that ends a clock in which:

- ``CTRL.ENABLE`` is 1, ``wrap_i`` is high (the master carrier restarts) and no
  transient event is open (``event_open_i`` low), or
- ``CTRL.ENABLE`` is 0. The commit is then applied one clock after the write,
  at edge 1, and a read of ``COMMIT`` straight behind the write still returns 1.

At the apply edge PENDING clears, ``IRQ_STATUS.COMMIT`` is set and the new
configuration reaches the units. ``commit_o`` is high for the one clock that
follows the apply edge, which is the first clock with the new configuration.
With the carrier running, that is the clock after the ``wrap_i`` pulse. A wrap
inside a transient event is skipped, and the commit waits for the next wrap
with no event open.

``PEST_CTRL.RESET`` follows the same hold. A reset pulse that meets an open
event or the clock of an accepted trip beat waits, and reaches the estimator in
the first clock with neither, after the event's record. It needs no wrap.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Shadow write that completes before the apply edge, while a commit is
       pending
     - Taken by that apply, with no new ``COMMIT`` write.
   * - Shadow write that completes at the apply edge
     - The apply takes the shadow as it was before that edge. The write stays
       in the shadow and is committed by the next ``COMMIT``. PENDING is 0
       after the edge.
   * - ``COMMIT`` write while a commit is pending
     - Merges with it. One apply, one ``commit_o`` pulse.
   * - ``COMMIT`` write that completes at the apply edge
     - Served by that apply, because every shadow write before it is in the
       copy. PENDING is 0 after the edge and no second apply follows.
   * - ``CTRL.ENABLE`` written 0 while a commit is pending
     - The commit is applied one edge after the ``CTRL`` write.
   * - ``CTRL`` write at the apply edge
     - The value of ``CTRL.ENABLE`` before the edge decides the apply.
   * - Coefficient write to a bank in use while ``CTRL.ENABLE`` is 1
     - ``PSLVERR``, no effect.
   * - Coefficient write to the other bank in the clock of an apply that selects
       it
     - The write lands. The lock is judged on the banks in use in the access
       cycle, and the compensator reads the bank only from its next update.
   * - ``IRQ_STATUS`` write that clears a bit in the clock its event recurs
     - The event wins and the bit stays set. Other bits clear as written.
   * - ``FAULT_CLEAR`` and a new fault in the same clock
     - ``fault_clear_o`` is high in the clock after the write edge. A fault
       detected in that clock is recorded after the clear (Protection
       supervisor, Status), so it stays sticky, becomes the first fault and
       sets ``IRQ_STATUS.FAULT``.
   * - ``VREF_TARGET`` write during a ramp or a soft start
     - ``vref_go_o`` pulses and the reference sequencer retargets from where
       the reference stands (Reference sequencer, Ramps).
   * - A read of a register that changes at the edge ending the setup cycle
     - The read returns the value before the change.
   * - A read of ``EVT_INFO`` to ``EVT_TAKEOVER`` straight behind an
       ``EVT_INDEX`` write (setup cycle in the latch clock)
     - Returns the new snapshot, as for any back-to-back read.
   * - ``CAP_CMD`` written with ``ARM`` and ``TRIGGER`` together
     - The capture is armed and the software trigger is ignored, since a
       trigger counts only in a clock after the arm.
   * - ``CAP_CMD.ARM`` written while the next transfer is a ``CAP_DATA_LO``
       read
     - The read's setup cycle is the arm clock, in which the capture is not yet
       armed, so the read is served with its wait state and returns the word
       from before the arm. No entry of the new capture is written before the
       clock after that RAM read.

Coefficient banks
-----------------

The coefficient registers are not shadowed. A write changes the bank at once,
and ``COMP_CFG.BANK`` (a shadow field) chooses the bank that the compensator
uses. While ``CTRL.ENABLE`` is 1, a bank is in use if it is the committed
``COMP_CFG.BANK`` or the bank of the compensator's last update
(``STATUS.BANK``). Both banks are in use between a commit that swaps the bank
and the compensator's first update on the new one. A write to a bank in use
answers ``PSLVERR`` and changes nothing. The bank that is not in use can always
be written, and both banks can be written while ``CTRL.ENABLE`` is 0. Reads are
never refused.

The usual swap is therefore: write the idle bank, set ``COMP_CFG.BANK`` to it,
commit, and wait until ``STATUS.BANK`` shows it before rewriting the old bank.

Commands
--------

- ``FAULT_CLEAR``: a write with bit 0 set and ``PSTRB[0]`` high gives a
  one-clock ``fault_clear_o`` pulse in the clock after the write edge.
- ``PEST_CTRL``, ``CAP_CMD``: likewise a one-clock pulse per bit written 1 with
  its byte strobe, in the clock after the write edge. The ``PEST_CTRL.RESET``
  pulse is held like a commit while an event is open or a trip beat is
  accepted, and is given in the first clock without either. ``EVT_INDEX``: a write
  with ``PSTRB[0]`` gives ``log_latch_o`` in the clock after the write edge,
  with the new ``AGE``.
- ``VREF_TARGET``: the value is kept in every case. A write while
  ``STATUS.RUN`` or ``STATUS.SOFT_START`` is 1 that sets ``PSTRB[0]`` or
  ``PSTRB[1]`` (a byte of the field) also gives a one-clock ``vref_go_o`` pulse
  in the clock after the write edge, together with the new ``vref_target_o``.
  A write at any other time only stores the target, which the next soft start
  reads.
- ``VREF_SLEW`` and ``CTRL.ENABLE`` act directly. The outputs change at the
  write edge.

Interrupts
----------

``IRQ_STATUS`` bits are set by events whatever ``IRQ_ENABLE`` holds, at the
edge that ends the clock of the event:

- FAULT on every ``fault_new_i`` pulse from the protection supervisor,
- PGOOD when power good rises,
- COMMIT at every apply,
- RAMP on every ``ramp_done_i`` pulse from the reference sequencer,
- EVENT on every entry written to the event log,
- CAPTURE when a capture completes (``CAP_STATUS.DONE`` rises).

Writing 1 clears a bit, and a set in the same clock wins. ``irq_o`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, with no delay
of its own.

Register file signals
---------------------

The register file drives the units inside the block. Every output comes
straight from a flop, except ``irq_o``, which is gated from the ``IRQ_STATUS``
and ``IRQ_ENABLE`` flops.

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
   * - ``enable_o``
     - ``CTRL.ENABLE``, from the write edge.
   * - ``cfg_*_o``, committed records
     - Change only at an apply edge, all together.
   * - ``commit_o``
     - One clock, the first clock with the new records.
   * - ``coef_o``
     - Both banks, from the write edge.
   * - ``vref_target_o``, ``vref_slew_o``
     - ``VREF_TARGET`` and ``VREF_SLEW``, from the write edge.
   * - ``vref_go_o``, ``fault_clear_o``
     - One clock, the clock after the write edge.
   * - ``wrap_i``, ``event_open_i``
     - Sampled at every edge for the apply.
   * - ``cfg_cap_o``
     - ``CAP_CTRL`` and ``CAP_COUNT``, from the write edge. They are not
       shadowed.
   * - ``log_latch_o``, ``log_age_o``
     - ``log_latch_o`` is high for one clock, the clock after an
       ``EVT_INDEX`` write with ``PSTRB[0]``. ``log_age_o`` is ``EVT_INDEX.AGE``
       from the write edge.
   * - ``pest_reset_o``, ``cap_arm_o``, ``cap_sw_trigger_o``
     - One clock, the clock after the write edge.
   * - ``cap_rd_req_o``, ``cap_rd_addr_o``
     - High for the first access cycle of a ``CAP_DATA_LO`` read that is not
       refused, with ``CAP_STATUS.START + CAP_INDEX`` (modulo 1024) as it stood in
       the setup cycle. The data is taken from ``cap_rd_data_i`` in the clock
       after the request.
   * - Status inputs
     - Read through ``STATUS``, ``FAULT_*``, ``VREF_NOW`` and ``TELEM_DUTY``
       as they stand. ``TELEM_V`` keeps the last sample with ``ok`` high, and
       ``TELEM_I`` keeps the last summed-current beat with its ``ok`` bit.
       ``EVT_*`` show ``log_entry_i`` and ``log_status_i``, ``PEST_*`` show
       ``pest_status_i`` and ``CAP_STATUS`` shows ``cap_status_i``, as they
       stand.

Reset
-----

The block has one reset. ``rst_ni`` low puts every register, the shadow and
committed configuration, PENDING, ``IRQ_STATUS`` and the command pulses to
their reset values at once, whatever the bus is doing. The internal reset ends
at the second rising edge after ``rst_ni`` rises, and ``PREADY`` is low until
then.

- A transfer in progress when ``rst_ni`` falls is not completed in reset. If
  the requester drops ``PSEL``, nothing was written. If it holds the transfer,
  the transfer completes in the first clock after the internal reset ends,
  against the reset state: a write then takes effect and a read returns reset
  values.
- An access whose setup cycle is the clock in which ``rst_ni`` rises waits one
  clock with ``PREADY`` low in its access phase and then completes normally. An
  access that starts one clock later has no wait.
- After reset the block is disabled and PENDING is 0, and the configuration in
  use equals the shadow reset values, so no commit is needed before the first
  enable.

Event log
---------

The event log holds the records of the last 16 events, fallbacks included. The
event sequencer hands each record over when the event closes (Transient path,
Record). The log unit adds two figures that it measures itself from the valid
voltage samples between the trip beat and the close, both included:

- ``dv_peak``: ``v - vref`` of the sample with the largest magnitude, the
  earliest one on a tie,
- ``settle``: clocks from ``trip_ts`` to the strobe of the last sample with
  ``|v - vref| > CBS_SETTLE.BAND``, and 0 when no sample left the band. It
  saturates at 2^24 - 1.

At the gate pins an accepted trip in TOB or TOB_ADAPTIVE shows as a provisional
override three clocks after the trip beat, about 24 clocks after ``TRIP_TS``:
every active phase goes to its high side after a step up, or to its low side
after a release, and the first result then sets where that interval ends
(Transient path, Provisional override). The gate rules still hold. A phase
inside its minimum on-time stays high until it has run, and a phase inside its
minimum off-time rises only once that time and the low-to-high dead time have
passed. ``TAKEOVER`` is then about 24 in both directions, and ``T_ON`` or
``T_OFF`` include the provisional's clocks. A trip that takes a false trip's
event over logs the same in either direction, because its entry counts the
override from the second clock after its trip beat, when its own provisional
has replaced the false trip's removal. A fallback after the provisional
started (plausibility, OC cut or a negative radicand) shows at the pins as one
more interval on the other side, the low sides after a step up or the high
sides after a release, before the linear loop takes over. Its clocks count in
``T_OFF`` or ``T_ON`` of the same entry. A kill during the provisional turns
every gate off at once, and the entry is logged with ``FallbackProtection``.

The log unit delays every voltage beat of the sense front end by three clocks,
so that each sample lines up with the detector's beat on it. The measurement
starts with the sample of a trip beat that meets no open event
(``event_open_i`` low), which is the trip that opens an event, or that meets
the record's ``valid`` of the open event, which is a trip that takes a false
trip's event over. It takes every later sample up to the one whose delayed
beat falls in the clock of the record's ``valid``. Any other trip while an
event is open does not restart it. ``vref``
is the reference code in the clock of the sample's beat. Clocks are counted
from the strobe timestamps of the samples, so a settling time beyond the 16-bit
timestamp range is still measured.

The entry is written in the clock after the record's ``valid``, with the next
sequence number (1 for the first event after reset, wrapping after 65535 to 0),
and ``IRQ_STATUS.EVENT`` is set at the same edge. When 16 entries are held, the
new one replaces the oldest and ``EVT_COUNT.LOST`` counts one more, up to 65535.
``EVT_COUNT.TOTAL`` is the sequence number of the newest entry. The record's
``second`` and ``interrupted`` bits are not logged.

Software reads an entry by writing its age to ``EVT_INDEX`` and then reading
``EVT_INFO`` to ``EVT_TAKEOVER``. The write latches a copy of the whole entry in
the clock after the write edge, so the reads that follow are consistent with
each other whatever the log does meanwhile. In that latch clock the registers
already show the entry being latched, so a back-to-back read returns it. An age
at or beyond the number of entries held gives ``VALID`` 0 and all fields 0. The
snapshot after reset is all zero.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A new entry is written in the clock in which the snapshot is latched
     - The snapshot is taken from the log before the new entry, so age 0 is the
       entry that was newest until then. ``SEQ`` shows which entry was read, and
       a second read at the same age afterwards returns the new one.
   * - Reads of the snapshot registers while new events are logged
     - They keep returning the latched copy until the next ``EVT_INDEX`` write.

Capture
-------

The capture buffer holds up to 1024 entries of 64 bits, one per voltage beat of
the sense front end, valid or suspect, written in the clock after the beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - voltage code
   * - [12]
     - voltage sample valid
   * - [27:13]
     - aligned summed current, signed current LSB
   * - [28]
     - summed current valid
   * - [36:29]
     - high-side gates of phases 7 to 0 in the clock of the beat
   * - [37]
     - event open
   * - [38]
     - override running
   * - [39]
     - kill
   * - [47:40]
     - compensator duty, bits 15:8
   * - [63:48]
     - strobe timestamp of the sample

Every field is taken in the clock of the beat. The summed current is valid when
its beat came in the same clock with ``ok`` high.

A one written to ``CAP_CMD.ARM`` starts a capture from empty. In the clock after
the write edge (the arm clock) the command reaches the capture unit, and at the
edge that ends it ``ARMED`` rises, ``TRIGGERED`` and ``DONE`` clear, ``COUNT``
is 0 and the RAM address restarts at 0. Every beat from the next clock on is
recorded. The trigger is the source chosen by ``CAP_CTRL.TRIGGER`` (a detector
trip, a new fault, or a one written to ``CAP_CMD.TRIGGER``) in any clock after
the arm clock. Other sources, and a trigger while not armed, are ignored.
``CAP_CTRL.TRIGGER`` is read in every clock, so a change while armed takes
effect at once.

At the trigger ``TRIGGERED`` rises and the last ``min(PRE, recorded)`` entries
are kept as the pre-trigger part, where a beat in the trigger clock counts as
recorded. The first beat after the trigger clock is the first post-trigger
entry. Once ``POST`` post-trigger entries are written, ``ARMED`` drops,
``DONE`` rises and ``IRQ_STATUS.CAPTURE`` is set, all at the edge that ends the
clock in which the last entry is written (one clock after its beat). With
``POST`` 0 this happens at the edge that ends the clock after the trigger.
``PRE`` and ``POST`` are taken at the arm. A ``PRE`` above 1024 acts as 1024,
and when ``PRE + POST`` is above 1024 the post-trigger part is ``1024 - PRE``.
A new arm while armed restarts the capture, and a beat in its arm clock is not
recorded.

While armed, ``COUNT`` and ``START`` describe the entries kept so far: before
the trigger the latest ``min(recorded, 1024)`` beats, and after it the
pre-trigger part and the post-trigger beats recorded so far. A beat is counted
at the edge that ends its clock, one clock before its entry is written. When
the capture is
done, ``COUNT`` entries are held, from the oldest at RAM address ``START`` on.
``CAP_DATA_LO`` returns the low word of entry ``CAP_INDEX`` (counted from the
oldest, at RAM address ``START + CAP_INDEX`` modulo 1024) and keeps the high
word for ``CAP_DATA_HI``, whose read advances ``CAP_INDEX``. ``CAP_DATA_HI``
reads 0 until the first ``CAP_DATA_LO`` read after reset. A read of
``CAP_DATA_LO`` has one wait state, because the RAM is read in its access
cycle. While a capture is armed and not done the RAM port is kept for writes,
so a read of ``CAP_DATA_LO`` answers ``PSLVERR`` with zero data and no wait, and
``CAP_DATA_HI`` keeps its word. Reads of the other capture registers are never
refused. A ``CAP_INDEX`` at or beyond ``COUNT`` reads as zero in both words, so
after a reset, when ``COUNT`` is 0, the RAM's content (which reset does not
clear) is never returned.

The RAM is written at most once per beat and so at most once every 8 clocks, and
it is read only while no capture is armed, so a read and a write never meet.

A reset ends a capture at once. ``CAP_STATUS`` returns to zero, ``CAP_CTRL``,
``CAP_COUNT`` and ``CAP_INDEX`` to their reset values.

Register file tests
-------------------

The register tests run on the whole top with idle sample ports
(``dv/tests/apb``). The testbench takes the offsets, field masks and reset
values from ``sw/ag_regs.h`` through a small C file, so the header is checked
against the RTL in every run. Where a test needs another unit's output at a
chosen clock (a wrap, an open event, a status field), it forces the register
file's own input and leaves the unit alone. Expected values come from the
header and from this section, never from the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``apb_reset_values``
     - Every register against its header reset value except the capture RAM
       words, and the committed records with ``cfg_cap_o``
   * - ``apb_rw_masks``
     - Walking ones, all ones and zeros, and all 16 strobe patterns on every
       read-write register
   * - ``apb_ro_writes``
     - ``PSLVERR`` and no effect for writes to read-only registers and the
       capture RAM words, zero reads of ``FAULT_CLEAR``, ``PEST_CTRL`` and
       ``CAP_CMD``
   * - ``apb_unmapped``
     - Every unmapped word, read and write, and the ignored ``PADDR[1:0]``
   * - ``apb_back_to_back``
     - 3000 random transfers with and without idle cycles against a model
   * - ``apb_commit_disabled``
     - Apply at edge 1, the read of ``COMMIT`` straight behind the request,
       strobes of a request
   * - ``apb_commit_forced``
     - Apply at a forced wrap, a wrap inside an event, merged requests, shadow
       writes while pending, a shadow write and a request at the apply edge,
       ``CTRL.ENABLE`` cleared while pending
   * - ``apb_commit_wrap``
     - Apply at a wrap of the running carrier
   * - ``apb_coef_lock``
     - The bank lock through a bank swap, sign extension of coefficients
   * - ``apb_commands``
     - ``fault_clear_o``, ``vref_go_o``, ``pest_reset_o``, ``cap_arm_o``,
       ``cap_sw_trigger_o`` and ``log_latch_o`` timing and strobes, direct
       registers
   * - ``apb_status_fields``
     - Field positions of every read-only register, with the event log,
       estimator and capture inputs forced, telemetry capture
   * - ``apb_irq``
     - Every source, W1C with strobes, enables, an event against its own clear,
       for the six bits
   * - ``apb_reset_mid``
     - Reset in a setup cycle and in an access cycle, transfers held through
       the reset
   * - ``apb_first_access``
     - An access whose setup is the clock in which ``rst_ni`` rises, and one a
       clock later
   * - ``apb_cap_wait``
     - The one wait state and the RAM address of ``CAP_DATA_LO`` reads with the
       RAM and ``cap_status_i`` forced, ``CAP_DATA_HI`` and the advance of
       ``CAP_INDEX`` with its wrap, ``PSLVERR`` without a wait or a RAM request
       while a capture is armed and not done
