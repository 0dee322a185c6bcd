Supervisor
==========

The supervisor runs capture cycles in the adaptation mode that firmware
selects. This section states the rules that the supervisor follows. In this
release only its stopped state is built (Section "Stopped state" below), and
the start command is refused.

Capture cycle
-------------

One cycle is arm, capture, align, evaluate, engine pass and commit. The
evaluate pass gives the system NMSE (the sum of |u - z|^2 over the sum of
|u|^2 across the aligned block) and the observation power. NMSE is compared
in a log domain against thresholds given in dB.

A capture is unusable when its observation overranges, when its observation
power is below the floor, when its alignment fails or when it aborts. On an
unusable capture while the active set is unverified, the supervisor first
rolls back to the last good bank. Adaptation then freezes with a status
reason and is retried at the programmed interval.

In learn mode after a cold start, characterize-only cycles run until the PA
model NMSE is below its limit. Learn cycles then run both engines in lockstep
and commit by a swap. The next usable capture verifies the new set.

Verification and baseline
-------------------------

A new set is accepted when its NMSE is within the divergence margin of the
best accepted NMSE since the last baseline. Comparing with the best accepted
value, and not with the previous set, stops a slow divergence from being
accepted one small step at a time. A set that fails the comparison is rolled
back, the PA is characterized again, and learning resumes from the restored
set.

The first usable capture after a cold start, a rollback or an apply is a
baseline. It measures the active set and records its NMSE with no verdict.
After a rollback the baseline raises the reference only when the restored
set itself measures beyond the margin, which shows that the PA has changed. A
programmable limit on consecutive rollbacks without an accepted set stops
learning with a status reason and an interrupt.

Applies and stop
----------------

While an apply is pending, the supervisor completes the current cycle by
verifying or rolling back the active set, skips the engine pass and the
commit, and goes idle, so that an apply always reaches the safe point. The
stop command resolves an unverified set by a rollback before adaptation
stops.

Output-power trip
-----------------

An output-power trip from the statistics unit ramps the output gain down to
its floor, freezes adaptation and raises the interrupt. After firmware clears
the trip, the gain ramps back to unity. Captures are taken only while the
gain is unity.

Stopped state
-------------

In this release the supervisor stays stopped. It reports the safe point at
all times, so an apply waits only for the CFR generators to drain. The swap
command makes the shadow bank active as a firmware swap. The start command
sets the sticky "adaptation not available" status bit of the supervisor
window and has no other effect.
