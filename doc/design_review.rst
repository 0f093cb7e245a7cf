Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it with the default plant and reported only
faults they could show. A second reading of the plan added five cases (R2),
and a review of the finished main-path RTL added four more (CR). The table
keeps each failing case, its severity, the fix or the reason for none, and the
test or run that covers it.

The transient detector, the solver, the estimator and the event and capture
unit are not built yet. Their rules are fixed in the transient path note, and
a case that needs them is marked "not yet covered".

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A 200 A release drives each phase to about -29 A. With a -16 A sense
       floor the samples saturate, the sum goes invalid and the event falls
       back or trips a sensor fault.
     - serious
     - Phase current range of -40 A to +56 A (code minus 427, 93.75 mA per
       LSB). The solver keeps the phase currents inside a programmed window.
     - Range: ``sense_saturated``. The window and the full-load releases need
       the solver: not yet covered.
   * - DR-02
     - A cut t_off followed by the solved t_on leaves about 195 A flowing into
       a 0 A load.
     - serious
     - The solver re-solves at the end of a cut interval. Tick fields hold
       8,191.
     - Not yet covered (solver not built).
   * - DR-03
     - C dv/dt over 6 to 8 samples sees the override's own ramp, so the
       plausibility check ends ordinary overrides.
     - serious
     - The slope is fitted to v minus ESR i_L minus the integral of i_L over C.
     - Not yet covered (detector not built).
   * - DR-04
     - An output short in soft start saturates the current sensor. Suspect
       samples are invisible to OC and the loop drives full duty.
     - serious
     - OC is judged on raw samples with the top code counting as over.
       Suspect samples are withheld from the solver only.
     - ``short_soft_start`` (peak 56.8 A a phase), ``sense_saturated``,
       ``fault_oc``
   * - DR-05
     - LINEAR_SHED at 10 A on one phase, step to 100 A: adds one per dwell
       and UV trips first.
     - serious
     - OC in an active phase, or a detector trip, adds every enabled phase at
       its next carrier start.
     - ``pm_shed_add`` (unit), ``dpwm_late_add``, ``dpwm_join``. The
       closed-loop steps ``shed_step_100`` and ``shed_step_150`` fail: UV
       trips before an added phase starts, and only the detector trip (not
       built) adds every phase in time. Listed as a known issue.
   * - DR-06
     - A cold start reads code 0, which was suspect, so soft start waits and
       the sensor fault loops to a latch.
     - serious
     - The voltage zero code is in range and the stuck check runs only while
       the phases switch.
     - ``cold_start``, ``sense_cold``, ``sense_cold_noise``, ``seq_cold``
   * - DR-07
     - A release override holds low sides that are already on, so the latency
       end point was undefined for releases.
     - serious
     - The end point of a release is the first forced high-side fall, or the
       logged takeover time.
     - Not yet covered (override source not built).
   * - DR-08
     - Two outliers in a row confirm each other, and the observer reads a
       50 LSB outlier as an 83 A step.
     - serious
     - Sample n+1 confirms n only within a programmed tolerance, and detection
       needs two valid deviating samples.
     - ``sense_pairs``, ``sense_outliers``. The million-sample runs need the
       detector: not yet covered.
   * - DR-09
     - Projecting the state only over the solver's latency leaves a 200 A step
       about 11 mV short.
     - serious
     - Samples carry strobe timestamps, and the state is projected to the
       planned takeover.
     - Timestamps: ``sense_align``. Projection: not yet covered.
   * - DR-10
     - A rotation or a commit from 8 to 6 phases at 150 A gates off a phase
       carrying 25 A, a 25 A internal step.
     - serious
     - A shed is a handover. The incoming phase is added first and the leaving
       phase is gated off near zero current.
     - ``pm_rotate``, ``pm_handover_dead``, ``pm_handover_timeout`` (unit),
       ``commit_shed_load`` (8 to 6 at 150 A, within -4.9 / +2.6 mV),
       ``rotate_load``, ``shed_ramp``. ``rotate_500k`` fails the 1% band at
       0.5 MHz and is a known issue.
   * - DR-11
     - Unaligned current strobes leave the sum 7.7 A behind during t_on.
     - serious
     - Each phase's latest valid sample is advanced to the voltage sample's
       instant by its age times its present slope.
     - ``sense_align``, ``sense_unaligned``
   * - DR-12
     - Reading the event log by age while an event is logged returns one
       entry twice.
     - minor
     - Each entry carries a sequence number.
     - Not yet covered (event log not built).
   * - DR-13
     - The false-trigger target needs about 24 million clocks.
     - risk
     - A make target of its own if it cannot fit in CI.
     - Not yet covered (detector not built).
   * - R2-1
     - A 200 A release with m2 taken at the reference ends 0.25 V low, because
       the output rises during t_off and the current falls faster.
     - serious
     - During the first interval the solver re-solves from every valid
       voltage sample. The ideal solution integrates the actual voltage.
     - Not yet covered (solver not built).
   * - R2-2
     - An event that never settles holds every commit and ramp pending until
       reset.
     - serious
     - The settle phase has a programmed timeout, logged as not settled, and
       a protection kill closes the event.
     - Not yet covered (event sequencer not built).
   * - R2-3
     - One rejected phase-current sample clears the sum's valid bit and ends a
       running override.
     - serious
     - The last valid sample keeps being advanced, and the sum is invalid only
       once it is older than ``SENSE_ISUM_AGE``.
     - ``isum_single_reject``, ``sense_outliers``
   * - R2-4
     - A re-solve during t_off asks for a 1-tick high pulse, which the guard
       stretches to the minimum on-time on every phase.
     - serious
     - The solver keeps the running sequence or rounds t_on to zero or the
       minimum and recomputes t_off.
     - Not yet covered (solver not built).
   * - R2-5
     - OC on single raw samples: outliers end pulses and add phases every
       0.2 ms, and in TOB they abort events.
     - serious
     - OC needs two consecutive over-limit samples, the top code counting as
       over. The bound grows by one sample period.
     - ``oc_outliers``, ``sense_saturated``, ``prot_oc_cut``
   * - CR-1
     - A phase idle for more than about 49 us is judged stuck, and the sensor
       fault kills the converter when the phase rejoins.
     - serious
     - A current channel's stuck run and persistence count run only while its
       phase is carried.
     - ``sense_idle``
   * - CR-2
     - A fast add in the last 4 clocks of a master cycle starts the new phases
       in phase with phase 0 for one cycle.
     - minor
     - A phase gets carrier starts only once a slot capture has seen it active.
     - ``dpwm_late_add``
   * - CR-3
     - Blanking was judged 2 clocks after the sample, so a sample taken inside
       blanking could start a cut.
     - minor
     - Protection judges blanking as it stood at the strobe.
     - ``prot_blank_strobe``, formal job prot
   * - CR-4
     - A latched fault re-enabled in a clock with a hiccup-class fault showed
       latched and hiccup together.
     - minor
     - The new fault joins the latch.
     - ``props_relatch``, ``prot_relatch``, formal job prot
