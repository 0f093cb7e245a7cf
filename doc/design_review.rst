Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it with the default plant and reported only
faults they could show. A second reading of the plan added five cases (R2),
a review of the finished main-path RTL added the CR cases, and a review of the
transient path's specification, by a reviewer who read only the requirements
and that specification, added eight more (R3). A later review of the
transient path's changes (the provisional override, the per-phase current
bounds and the start of the ideal response) added DR-14 to DR-19, a review
of the handback and wrong-sample changes (dead-time compensation, the error
step limit and the false-trip check) added DR-20 to DR-26, and the defects
found while closing the targets are kept as the F cases. The table
keeps each failing case, its severity, the fix or the reason for none, and the
test or run that covers it.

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
     - Range: ``sense_saturated``. Window: ``cbs_solve_limited`` (unit).
       Full-load releases: ``tob_dr01_release_1v0`` and
       ``tob_dr01_release_0v5`` (F-2), 0 to 100% at 5 V:
       ``tob_dr01_step_5v`` (a known issue, DR-16).
   * - DR-02
     - A cut t_off followed by the solved t_on leaves about 195 A flowing into
       a 0 A load.
     - serious
     - The solver re-solves at the end of a cut interval. Tick fields hold
       8,191.
     - ``cbs_solve_saturate`` (unit), ``tob_dr02_cut`` (logged as saturated,
       no OV)
   * - DR-03
     - C dv/dt over 6 to 8 samples sees the override's own ramp, so the
       plausibility check ends ordinary overrides.
     - serious
     - The slope is fitted to v minus ESR i_L minus the integral of i_L over C.
     - ``tdet_steps``, ``tdet_plaus_small`` (unit), ``tdet_tob_plaus_far``,
       the ``tob_perf_*`` shards (plausibility fallbacks printed), and
       ``tob_fb_plausibility`` (a known issue)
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
     - ``pm_shed_add`` (unit), ``dpwm_late_add``, ``dpwm_join``,
       ``shed_step_100``, ``shed_step_150``, ``tdet_shed``, ``tdet_linear``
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
     - ``tob_latency`` and every ``tob_perf_*`` shard measure releases too;
       the release override now starts provisionally at the trip (R3-3).
   * - DR-08
     - Two outliers in a row confirm each other, and the observer reads a
       50 LSB outlier as an 83 A step.
     - serious
     - Sample n+1 confirms n only within a programmed tolerance, and detection
       needs two valid deviating samples.
     - ``sense_pairs``, ``sense_outliers``, ``tdet_outliers`` (unit),
       ``false_trig_short`` and ``make false-triggers`` (outliers single and
       in pairs)
   * - DR-09
     - Projecting the state only over the solver's latency leaves a 200 A step
       about 11 mV short.
     - serious
     - Samples carry strobe timestamps, and the state is projected to the
       planned takeover.
     - Timestamps: ``sense_align``. Projection: ``cbs_solve_projection``
       (unit). Settling of 150 to 200 A steps: ``tob_perf_*``.
   * - DR-10
     - A rotation or a commit from 8 to 6 phases at 150 A gates off a phase
       carrying 25 A, a 25 A internal step.
     - serious
     - A shed is a handover. The incoming phase is added first and the leaving
       phase is gated off near zero current.
     - ``pm_rotate``, ``pm_handover_dead``, ``pm_handover_timeout`` (unit),
       ``commit_shed_load`` (8 to 6 at 150 A, within -4.9 / +2.6 mV),
       ``rotate_load``, ``shed_ramp``, ``rotate_500k``.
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
     - ``evcap_log`` (unit), ``evcap_log_latch``, and the formal proofs
       ``LogLost`` and ``SnapshotHolds`` (``make formal``)
   * - DR-13
     - The false-trigger target needs about 24 million clocks.
     - risk
     - A make target of its own if it cannot fit in CI.
     - ``make false-triggers`` (eight shards of 500,000 samples), which runs
       outside CI because it no longer fits, and ``false_trig_short`` in CI
   * - DR-14
     - The first solve, projected to its own takeover, did not see the
       provisional high sides that had been on since the trip. A 20% step
       peaked at 31.6 mV against the ideal's 15.0 mV.
     - serious
     - A trip starts a provisional override on every active phase in both
       directions. The first solve is made for the provisional's own takeover
       and sets only where the first interval ends. An early result of the
       unlimited instants, 24 clocks after the request, sets that end before
       the full result comes.
     - ``tob_latency`` (steps up now reach the gates 24 clocks after the first
       strobe), ``tob_perf_0`` to ``tob_perf_7``, ``props_transient``
   * - DR-15
     - A per-phase trim of the last interval needed up to 306 ticks on a
       112-tick interval and left 0.9 to 5.8 A of total current error.
     - serious
     - No per-phase trim. The total ripple at the end instant enters the end
       condition, and the last interval moves by that ripple over its slope.
     - ``tob_handback_1ph`` and ``tob_handback_8ph`` (the second is a known
       issue), ``cbs_solve_random``
   * - DR-16
     - A window on the average current let a phase reach 57.7 A in the hold at
       5 V in, 1.5 V out, 0.5 MHz.
     - serious
     - The window bounds each phase's own peak: on the ramps from its offset at
       the solve's origin, in the hold from its carrier edge as well. The C
       ideal applies the same bounds.
     - ``cbs_solve_limited`` (unit, a known issue on two results in 5,695),
       ``tob_dr01_step_5v`` and ``tob_limited_12v_1v5`` (both known issues)
   * - DR-17
     - An ideal that starts at the design's own takeover moves with the design
       and takes an expected value from it.
     - serious
     - The ideal takes over at the trip of the C detector model on the same
       converter codes, with the true plant state and the per-phase bounds.
       A step the model does not trip on is scored against an ideal that takes
       over at the latest instant the latency target allows.
     - ``tob_perf_0`` to ``tob_perf_7`` print the design's and the ideal's
       figures and the trip delay of every step
   * - DR-18
     - A false trip with the provisional override on leaves about 18 A of
       added current to the linear loop.
     - minor
     - A fallback after the provisional started first removes the added
       current, then hands back.
     - ``tob_fb_false_trip``
   * - DR-19
     - Steps of about 25.5 to 26.5 A stay inside the 1% band in the ideal but
       leave it in the design.
     - risk
     - None. They count among the misses of the performance run.
     - ``tob_perf_0`` to ``tob_perf_7``
   * - DR-20
     - A level clamp of the compensator's error at a few tens of LSB caps the
       linear loop's own recovery: a 100 A LINEAR step rings into an OV or UV
       kill and a 10 mV/us ramp lags 73 mV.
     - serious
     - The compensator limits the step of its input from one valid sample to
       the next (``COMP_STEP``), not its level.
     - ``load_step_linear``, ``vref_ramp``, ``ramp_steps``, ``cold_start``,
       ``comp_freq`` unchanged; ``comp_step`` (unit); ``outlier_pair_linear``,
       ``outlier_pair_tob``
   * - DR-21
     - A conduction slope learned without dead-time compensation absorbs the
       dead-time step at the valley's sign change, so presets on either side
       of it miss by 1.2% of duty (37 mV).
     - serious
     - The DPWM compensates the dead time per phase and per edge, and the
       slope is learned with the compensation in place.
     - ``first_step_up_10a``, ``first_step_up_50a``, ``first_step_down_10a``,
       ``first_step_down_50a``; ``tob_perf_0`` to ``tob_perf_7``
   * - DR-22
     - A false trip freezes the observer's reading of the pair as the working
       load, and a preset moved to it removes 1.2% of duty on an unchanged
       load.
     - serious
     - A false trip sets the working load to the trip's base load, so the
       preset is the pre-trip duty.
     - ``false_trip_10a``, ``false_trip_50a``
   * - DR-23
     - Both edges flip only at negative currents, as in a release's hold,
       whose duty then drifts the phase currents by about 2.4 A/us.
     - minor
     - The override's hold duty goes through the same compensation.
     - ``tob_limited_12v_1v5`` (a known issue), ``tob_dr01_release_1v0``
   * - DR-24
     - A preset from one load ignores each phase's offset at the handback, so
       phases with negative valleys gain dead time until they cross zero.
     - minor
     - The compensation uses each phase's own current, and its latest sample
       while an override runs (F-13).
     - ``tob_handback_8ph``; the settling of ``tob_perf_0`` to ``tob_perf_7``
   * - DR-25
     - After a false trip the detector re-arms only after its release count,
       so a real step inside that count is left to the linear loop.
     - minor
     - A false trip re-arms the detector at once against its pre-trip
       baselines. A step of either direction that comes while its event is
       still open takes the event over, one against the false trip's
       direction once the observed load has moved by the second-step size.
     - ``false_trip_then_step``, ``false_trip_takeover_latency``,
       ``false_trip_opposite_latency``
   * - DR-26
     - The third valid sample after a trip, read literally, is strobed after
       the override's first edges, whose recovery pulls a real 10% step
       toward the band.
     - minor
     - The check uses the first valid sample after the two tripping samples.
     - ``false_trip_real_steps``; the detector's unit cases
   * - R2-1
     - A 200 A release with m2 taken at the reference ends 0.25 V low, because
       the output rises during t_off and the current falls faster.
     - serious
     - During the first interval the solver re-solves from every valid
       voltage sample. The ideal solution integrates the actual voltage.
     - ``tob_dr01_release_1v0``, ``tob_perf_*``, and the ideal model's own
       check in ``model_selftest``
   * - R2-2
     - An event that never settles holds every commit and ramp pending until
       reset.
     - serious
     - The settle phase has a programmed timeout, logged as not settled, and
       a protection kill closes the event.
     - ``tob_fb_not_settled``, ``tob_fb_protection``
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
     - ``cbs_solve_second_half`` (unit)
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
   * - CR-5
     - A rotation at 0.5 MHz (4 of 8 phases, 12 V to 1.5 V, 60 A) took the
       output to -16.5 / +24.7 mV. The incoming phase stepped to half its
       ripple current (about 11 A) on joining, and the two phases sharing a
       slot put a ripple at fsw into the duty that the other slots latched
       about 2,000 LSB apart.
     - serious
     - The window stays evenly spaced through a rotation. The leaving phase
       gives up half a ripple current over its next two pulses as the incoming
       phase joins, the two follow ramps that add up to the leaving phase's
       current, every carrier move corrects the moved phase's next pulse by D
       times the move, and the leaving phase drops out just ahead of a wrap.
     - ``rotate_500k`` (-8.4 to -10.4 / +12.2 to +13.3 mV over four seeds),
       ``rotate_500k_4ph_1v0``, ``rotate_load``, ``pm_rotate``.
       ``rotate_500k_1ph`` still leaves the band and is a known issue.
   * - CR-6
     - The coverage script merged, filtered and rewrote the coverage
       databases itself, with exclusions kept in a list away from the RTL.
     - minor
     - Merge, annotation and summary by ``verilator_coverage``, exclusions as
       coverage pragmas with their reasons in the RTL, and the testbench and
       the SRAM model left out by a Verilator configuration file.
     - ``make coverage``. The tool counts each instance of every bench on its
       own, which gives 69.1% of lines and 88.2% of branches, where the old
       merge by source line gave 98.6% and 98.0% on the same run, so the
       target is not met by the tool's figures.
   * - CR-7
     - The compensator design script found no design at 12 of its 54
       operating points.
     - risk
     - Four-phase and eight-phase points from 5 V at 0.5 MHz were held back by
       the script's own 50-degree target and 80 us window, and one-phase
       points by the ripple at fsw, which R = 16 does not average out. A
       second tier takes designs that meet only the limits of the closed-loop
       tests after 240 us. Ten points get a design, and one phase at 0.5 MHz
       from 12 V to 0.5 V and eight phases at 0.5 MHz from 5 V to 1.5 V have
       none.
     - ``steady_1ph_500k_*``, ``steady_1ph_5v_*``, ``steady_4ph_500k_*``,
       ``steady_8ph_500k_5v_1v0`` (F-1); the two points without a design are
       known issues
   * - R3-1
     - A second step after the last usable re-solve was never solved. A
       +100 A step 20 clocks after a 100 A event's override ended met the
       detector disarmed and the event open, and the second-step flag only
       updated the working current.
     - serious
     - A second step, or a re-solve trigger that finds the override ended,
       re-enters the run with a new solve as at a trip.
     - ``tob_second_step`` (a second step while the first event runs). The
       case of a second step after the override ended ran in a scratch bench
       only.
   * - R3-2
     - A second step inside the fit window made the two estimates disagree,
       and the plausibility fault aborted the event and dropped the pending
       re-solve.
     - serious
     - A second step drops a pending check, a fit that overlaps a second-step
       count raises no fault, and a second step wins a shared beat.
     - Not covered by a registered test. A scratch run of five cases passed.
   * - R3-3
     - A release's first forced high-side fall came up to the minimum on-time
       after the takeover, at 49 to 53 clocks for about 12% of releases.
     - serious
     - An accepted release trip loads a provisional low-side override at once,
       so the fall comes by clock 34.
     - ``tob_latency`` (worst 44 clocks), ``tob_perf_*``
   * - R3-4
     - The window bounds the average phase current and ignores the ripple. At
       1.5 V and 0.5 MHz a 200 A step reaches 48 A in one phase against the
       45 A OC limit, and after an override each phase keeps an offset from
       its carrier.
     - risk
     - The window now bounds each phase's own peak (DR-16). The offsets after
       the override are not trimmed (DR-15).
     - ``cbs_solve_limited`` (unit); ``tob_dr01_step_5v`` and
       ``tob_limited_12v_1v5`` are known issues
   * - R3-5
     - The held duty could already contain the compensator's answer to the
       trip pair, so the handback preset was not the pre-event duty.
     - risk
     - The handback presets the mean duty of the eight samples before the
       compensator took the trip pair's first sample.
     - No test judges the preset value itself. The compensator checker
       confirms every update after the preset in every ``tob_*`` test.
   * - R3-6
     - Sums on raw 16-bit timestamps break at the wrap, about 56 in 65,536
       events.
     - minor
     - Every sum is formed on timestamp differences modulo 2^16.
     - A scratch run of 42 steps with shifted timestamps gave no difference.
       The unit bench's model forms its sums the same way.
   * - R3-7
     - A commit in the trip-beat clock, or an estimator reset during an event,
       changed the plant terms under an override.
     - minor
     - Commits wait from the trip beat, and the estimator applies a reload
       only after the close.
     - ``tob_commit_in_event`` (a commit during an event), ``pest_reload``,
       ``pest_reset_race`` (a reset swept across the trip-beat clock, F-5) and
       the formal proof ``CommitOutsideEvent`` (``make formal``).
   * - R3-8
     - After reset ``CAP_DATA_LO`` returned whatever the RAM held.
     - minor
     - An index at or beyond the entries held reads as zero.
     - ``apb_cap_wait``
   * - F-1
     - With the slower second-tier designs the output lags the soft-start ramp
       by 150 to 300 mV. Power good armed UV below its threshold, so UV
       tripped at the end of the ramp (4 phases at 5 V, 1 phase at 0.5 V) or
       on the first load step (8 phases at 5 V, shown as a -20 V output once
       the gates were off).
     - serious
     - Power good waits until a 16-sample average of the output is within
       target / 32 + 4 mV of the target.
     - ``steady_8ph_500k_5v_1v0``, ``steady_4ph_500k_5v_1v0``,
       ``steady_1ph_500k_5v_0v5``, ``steady_1ph_500k_1v5``, ``seq_cold``,
       ``seq_prebias``
   * - F-2
     - After a full release at 0.5 V out, the loop asks for about 7.6 ticks of
       on-time. The guard stretches every pulse to the 10-tick minimum and the
       dead time adds 4 more, so the output settles near 0.504 V, outside the
       1% band.
     - serious
     - The modulator skips a pulse shorter than the minimum on-time and
       carries its ticks to the next short one, so every pulse that starts
       still meets the minimum.
     - ``tob_dr01_release_0v5``, ``dpwm_random`` against the bench's model
   * - F-3
     - The detector's window sums took up to 6 clocks to follow a new
       ``TDET_RELEASE.WINDOW``, and 1/ESR was taken from two clocks in the
       observer. The slope of the first window after a change, and the first
       load current after reset, depended on the simulator's event order.
     - serious
     - W is taken at each push and applies from the next valid sample. Both
       observer products use 1/ESR latched at the previous push, which is
       reset.
     - ``tdet_windows`` and ``tdet_thresholds`` in both simulators
   * - F-4
     - The capacitor estimate fitted samples on the load edge, and large steps
       tripped 4 to 5 samples late because their second sample fell outside
       the confirmation tolerance. Clean steps fell back on plausibility, and
       a 60 A release on the true plant fell back and then tripped OV.
     - serious
     - The fit starts two valid samples after the trip sample and is compared
       with the observer over its own first two samples. Confirmation reaches
       further by the first sample's own deviation in the step's direction,
       so a step with a finite edge confirms on its first two samples. A pair
       of outliers that grows in one direction by less than that reach now
       confirms like a step, and the pair test of the sense bench probes
       beyond it.
     - ``tdet_tob_plaus_true``, ``tdet_steps``, ``sense_pairs``; the ESR case
       (``tob_fb_plausibility``) is still a known issue
   * - F-5
     - A ``PEST_CTRL.RESET`` in the trip-beat clock reloaded L and C under the
       first solve.
     - minor
     - The reset is held like a commit while an event is open or a trip beat
       is accepted, and issued in the first clock after the hold.
     - ``pest_reset_race``
   * - F-6
     - A pair of equal outliers beyond the OV or UV code passed its first
       sample as valid, and OV and UV were judged on one valid sample, so the
       converter was killed (19 kills in 125,000 samples).
     - serious
     - OV and UV need two valid samples in a row past the code, and a suspect
       beat between them breaks the pair. The bound grows by one voltage
       sample spacing.
     - ``prot_ovuv_pairs``, ``fault_ov``, ``fault_uv``, ``kill_bound_ov``,
       ``kill_bound_uv``; ``false_trig_short`` is still a known issue for
       the false trips that follow outlier pairs
   * - F-7
     - A step up whose first interval the provisional override had already
       covered ended that interval after about 40 clocks. A ramp beat had to
       arrive inside it, which left one ramp sample, so the estimator ignored
       the event and L stayed short of the stage with a third of it given.
     - serious
     - A ramp sample is judged by its strobe inside the interval and may
       arrive up to 18 clocks after it, which still keeps every phase sample
       of the sum inside the interval.
     - ``pest_bounds``, ``pest_unit_*``
   * - F-8
     - With the plant's ESR three times the programmed value, the observer
       read an 80 A step as about 235 A and then fell away from it. The
       second-step count took that for a second step on the second sample of
       the fit, which ended the fit, so the plausibility check never ran.
     - serious
     - The second-step count rests until the fit holds its first two
       samples, and up to the check when the observer there is more than
       ``TDET_SECOND.STEP`` off the trip's own estimate. After a plausibility
       fault it rests until the next fit. The detector now faults at the
       check.
     - ``tob_fb_plausibility``, ``pest_ignored``
   * - F-9
     - After a forced false trip the observer drifted back to the load over
       the fit, and a second-step count that began on the last sample of the
       fit ended on the ``chk`` beat and dropped the fault.
     - serious
     - While a ``chk`` is due, only a count that already holds two samples of
       the fit goes on. A second step that lands inside the fit still ends it
       or holds back the fault (R3-2).
     - ``tob_fb_false_trip``, ``tob_second_step``, ``tob_suspect_second``
   * - F-10
     - A trip inside an open event, on a 7 mV rise after a re-solve had added
       about 23 A, started a fit of its own. The sequencer ignores such a
       trip, but its ``chk`` came with a fault by one LSB and ended a clean
       80 A event with FallbackPlausibility.
     - serious
     - A trip inside an open event starts no fit and leaves the running fit
       alone. A fit keeps the ``trip_ts`` and ``i_base`` of its own trip.
     - ``tob_suspect_sum``
   * - F-11
     - With C_eff five times the programmed value, a 60 A step up raises no
       plausibility fault (49.6 A against the observer's 44.6 A). By the fit's
       first sample the provisional override has brought the summed current
       close to the load, and both estimates then read the summed current
       plus the programmed-to-actual C_eff ratio times the small remaining
       capacitor current.
     - serious
     - None in the detector. Starting the fit one or two samples earlier, or
       fitting the ratio of the capacitances directly, did not separate the
       two plants on the recorded steps. The 60 A release now faults, with a
       capacitor estimate of -7.4 A that is 203 LSB past the margin under the
       present release override (-22.4 A against the observer's -35.3 A
       before).
     - ``tdet_tob_plaus_far`` (one of its two steps must fault),
       ``tdet_tob_plaus_far_up`` and ``tdet_tob_plaus_twice`` (each step must
       fault, both known issues), ``tdet_estimates``
   * - F-12
     - Steps up overran their first interval, because the trip estimate reads
       4 to 12% high (about 7% on average). The re-solves of the second part
       then corrected the overshoot with a dip and a minimum on-time pulse. The
       80 A step of the sequence test logged ``t_on`` 105 and ``t_off`` 595
       against the ideal's 69 and 256, and 41 of the 81 misses of the
       performance run were such steps.
     - serious
     - The sequencer takes the observer's bound ``dt / (ESR C_eff)`` off the
       trip estimate before the first solve. The record keeps ``di_cur``. In
       the second part it re-solves on triggers only, and on a ``chk`` or a
       refresh only when the load mean moved by more than 1/32.
     - ``tob_sequence``, ``pest_bounds``; ``tob_perf_0`` to ``tob_perf_7``
       (81 to 47 misses, still a known issue)
   * - F-13
     - The cycle average that the dead-time compensation reads after an
       override spans the override's ramps, or is the pre-event value, so the
       first cycles are compensated on the wrong side of zero (1.2% of duty,
       about 9.6 A at eight phases and 1 MHz).
     - serious
     - During an override each phase's latest sample is used, and the window
       the override ends in averages only the samples after it.
     - ``tob_handback_8ph``; the settling of ``tob_perf_0`` to ``tob_perf_7``
   * - F-14
     - A conduction slope learned from every steady sample takes in the
       volt-seconds of slow load ramps, and a 195 A to 10 A release was
       preset 0.78% of duty low.
     - serious
     - The slope is learned only between loads held for 1,024 samples, by
       sign-sign steps from zero.
     - ``first_step_up_10a`` to ``first_step_down_50a``; ``tob_perf_0`` to
       ``tob_perf_7``
   * - F-15
     - A re-solve during a hold put the hold's start before the takeover, the
       hold level went below the load, and the hold ran to its time maximum
       (``tob_limited_12v_1v5`` fell back Saturated). The solver and its
       reference also differed on a low-first state whose first ramp would
       end before the takeover (``t_on`` 101 against 77).
     - serious
     - The hold starts no earlier than the takeover. The reference takes the
       end ripple from unrounded instants, as specified.
     - ``cbs_solve_limited``, ``cbs_solve_second_half``,
       ``tob_limited_12v_1v5`` (a known issue for its handback)
   * - F-16
     - An 8-sample capacitor fit spreads about 6.4 A rms on 2 LSB of voltage
       noise, so clean steps of 34 A and 42 A fell back on plausibility.
     - serious
     - The fit takes 2 W samples from the first valid sample after the trip
       sample. The check comes about six samples later.
     - ``tob_perf_0`` to ``tob_perf_7``, ``tdet_estimates``
   * - F-17
     - In the second part the sequencer re-solved when the load mean moved by
       1/32 of the last request's load, but the trip estimate and the
       observed means differ by up to 5.7% on an unchanged load, so noise
       draws loaded a minimum on-time pulse late in the sequence.
     - serious
     - The bound is 1/8 of the working load.
     - ``tob_sequence``; ``tob_sequence_seed9`` (a known issue of another
       cause)
   * - F-18
     - A removal after a plausibility fault left the charge the override had
       added on the output (about 40 mV), and the compensator, restarting
       from a zero history, swung the output by 241 mV.
     - serious
     - With a capacitor fit that lies between the base load and the observed
       load, the override is re-solved to land on the fit's load. Otherwise
       the added current is removed against the observed load.
     - ``tob_fb_false_trip``, ``tob_fb_plausibility``;
       ``plausibility_landing_fit`` (a known weakness)
   * - F-19
     - A one-phase load creeping over the high threshold was taken for three
       false trips, since its next sample is near the pre-trip level.
     - serious
     - A false trip also needs both samples of the pair at least twice the
       band beyond the pre-trip level.
     - ``tob_handback_1ph``
   * - F-20
     - With the fit over 2 W samples, a 14-sample code offset ended inside the
       fit. The fit read the return as a load fall of 42 A and was rejected,
       so the removal handed back with the output 36 mV high, and the
       compensator's restart swung it by 279 mV.
     - serious
     - The detector marks a fit whose samples show the observer jumping back
       by the trip's own step, and a faulted check of such a fit gives
       ``di_cap`` of zero. The landing aims at the load mean of the pair's
       first sample and holds the observed mean there.
     - ``tob_fb_false_trip``; ``handback_dead_comp_stale`` and
       ``return_noise_small_trips`` (known weaknesses)
