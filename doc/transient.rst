Transient path rules
====================

The transient detector, the charge-balance solver, the event sequencer and the
parameter estimator are not built yet. In the present top no event is ever
open and no override is requested. This note fixes the rules that their
design must follow, so that the built units and their tests already match them.

Event life
----------

An event runs through detect, solve, override, handback, settle and log. We
close it in every case with exactly one log entry.

- The settle phase has a programmed timeout. When the output has not stayed
  inside plus or minus 1% by then, the event is logged as not settled
  (``FallbackNotSettled``) and closed. Otherwise a loop that never settles
  (a poor coefficient set, or an output held off target by a duty limit)
  would hold every commit and reference ramp pending until reset.
- A protection kill closes an open event at once, logged with
  ``FallbackProtection``.
- Commits, phase-count changes and reference ramps wait only while an event
  is open, so with the two rules above they always proceed.

Solver
------

- The discharge slope ``m2 = N Vo / L`` is taken at the reference, but during
  a large release the output rises well above it and the current falls
  faster than planned. During the first interval of a sequence the solver
  therefore re-solves from every valid voltage sample, so that the measured
  state sets the switching instant. The ideal solution in the C model
  integrates the actual output voltage, not the reference.
- A re-solve during the second interval must respect the minimum on-time.
  When the new solution asks for a high-side pulse shorter than the running
  one, the running sequence is kept. Otherwise a t_on below the minimum
  on-time is rounded to zero or to the minimum, and t_off is recomputed from
  the rounded value, because the gate guard would stretch a short pulse on
  every active phase and leave the inductors about 20 A off target.
- A suspect phase-current sample does not end an override. The sense front
  end keeps advancing that phase's last valid sample by its slope, and the
  summed current loses its valid bit only when that sample grows older than
  ``SENSE_ISUM_AGE`` (this part is built).

Protection interplay
--------------------

Overcurrent is judged on two consecutive raw samples over the limit (the top
code counts as over), so a single outlier neither ends a high-side pulse nor
counts as protection acting, and so never forces a running event to fall
back (this part is built, see the sense front end and protection notes).
