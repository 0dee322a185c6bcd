Supervisor
==========

The supervisor runs capture cycles in the adaptation mode that firmware
selects, judges every new coefficient set by the NMSE that it measures, and
keeps a verified set on air through every fault. It holds no storage beyond
its state registers. It commands the capture, the alignment, both engines,
the coefficient banks, the output gain and the trip flag through the
interfaces of the Ports section.

Modes
-----

``SUP_MODE`` is sampled when a capture cycle starts. The three modes are
listed below.

=====  ======================  ==========================================================
Value  Mode                    Cycle
=====  ======================  ==========================================================
0      Frozen                  Arm, capture, align and evaluate. The NMSE is reported
1      Characterize only       As frozen, followed by a PA characterization pass
2      Learn                   Characterize-only cycles until the PA model is ready, then
                               learn cycles
=====  ======================  ==========================================================

The PA model is ready when the last PA characterization pass ended without
saturation and its PA NMSE was below ``SUP_PA_NMSE_LIMIT``. A cold start, a
rollback after a divergence and every configuration apply make the model
not ready, so the PA is characterized again before learning resumes.

Capture cycle
-------------

A capture cycle starts from the idle state and takes the steps below in
order. A step that waits on another unit has a bound, given in the Timeouts
section.

1. The capture is armed as soon as the capture unit is not busy. The arm
   pulse reaches the unit one cycle after the supervisor decides it, and the
   supervisor enters the capture state at the edge at which the unit takes
   it. An arm that meets a busy unit is ignored, and the supervisor then
   arms again once the unit is idle, so it never waits on a capture that it
   did not arm.
2. When the capture ends, its result is checked. A reason other than
   ``CAP_OK``, an overrange count above zero or a low observation power
   makes the capture unusable. The observation power is low when the
   capture's observation energy E_obs is below ``SUP_OBS_POWER_FLOOR``
   times the number J of observation samples written, that is when the
   mean power per written sample is below the floor. J is L when the
   capture's ``decimation`` r is 0 and L / 2^r + 4 otherwise, with L the
   capture length of ``CAP_LENGTH_K``, which every capture that passes the
   abort check has written (Capture section, "Decimated observation"). The check is
   made at every decimation, so a silent observation freezes with the
   low-power reason and never reaches the alignment. The check is decided
   in the cycle of ``done``, so it adds no cycle to the capture cycle.
3. An evaluate pass is started with the capture length. A pass that ends
   with ``fail`` makes the capture unusable.
4. The system NMSE is formed from ``err_energy`` and ``ref_energy`` of the
   evaluate pass, which sum over the observed tuples of the block.
5. The usable capture is judged, as the Verification section describes.
6. The engine pass of the mode follows, unless the set was rolled back or
   held for a recheck, an apply is pending or the mode is frozen.

In a characterize-only cycle, and in a learn-mode cycle while the PA model is
not ready, the engine pass is a ``PASS_CHAR`` stream to the PA
characterization engine, which is started in the same cycle as the pass.
The PA NMSE is formed from the engine's ``err_energy`` and ``ref_energy``
when both have reported ``done``.

A learn cycle first copies the active bank into the shadow, so that slots
that the learning engine does not write hold the active set. It then starts
a ``PASS_LEARN`` stream together with both engines, which run in lockstep on
one aligned pass. When the stream and both engines have reported ``done``,
the PA NMSE is formed, and the learned set is committed by a bank commit
unless either engine reported ``saturated`` or an apply is pending. A
saturation leaves the active bank and raises the saturation event. Its
half-written shadow is overwritten by the copy of the next learn cycle.

The mode, the stream passes and the bank operations of each step are given
in the table below.

==================  ================  ================  ==================  ==============
Cycle               Stream pass       Engines started   Bank operations     Next
==================  ================  ================  ==================  ==============
Frozen              none              none              confirm, baseline   idle
Characterize        ``PASS_CHAR``     PA                confirm, baseline   idle
Learn               ``PASS_LEARN``    PA and learning   copy, commit        idle
==================  ================  ================  ==================  ==============

Verification and baseline
-------------------------

Every usable capture measures the active set. When the active set is not the
last good bank (``verified`` low), the capture verifies it against two
references, the best accepted NMSE since the last baseline (N_best) and the
verdict level (N_level), which follows the accepted NMSEs. The set is
accepted when its NMSE is at most N_level plus ``SUP_DIVERGENCE_MARGIN`` and
at most N_best plus twice the margin, and also whenever its NMSE is at most
``SUP_ACCEPT_LEVEL``, whatever the references. An accepted set is confirmed
with its NMSE, N_best becomes the lower of the two, N_level moves a quarter
of the way toward the new NMSE, and the count of consecutive rollbacks
clears. A set that fails is rolled back, the PA model is made not ready, and
the cycle ends, unless it is held for a recheck.

A set that fails by a small amount is judged again on a second capture
before it is rolled back. The set is doubtful when it fails the acceptance,
``SUP_RECHECK_MARGIN`` is not zero, its NMSE is at most N_level plus
``SUP_RECHECK_MARGIN``, no apply is pending, and the recheck flag is low. A
doubtful set is held for a recheck. It stays active and unverified, the
recheck flag is set, ``SUP_RECHECKS`` counts one, and the cycle ends in the
idle state with no engine pass, no rollback and no event. The next usable
capture verifies the set again with the same references. With the recheck
flag high it is either accepted or rolled back, so no set is held twice. The
recheck flag clears when the set is accepted or rolled back, by any path,
and it is low in every cycle in which the active set is the last good bank
(``verified`` high), for example after a bank wait that expired on the way
to the stopped state and a later firmware swap. A set whose NMSE exceeds
N_level plus ``SUP_RECHECK_MARGIN`` is rolled back at its first verifying
capture, and so is a doubtful set while an apply is pending. An unusable
capture rolls back a held set as it does any unverified set. A stop or a
trip that halts the supervisor in the cycle of a verdict takes precedence:
no verdict is taken in that cycle (no acceptance, hold or rollback by the
verdict, and no change of a counter, event, reference or the recheck flag),
and the halt path rolls the unverified set back.

Near the best NMSE of the loop one capture can read several dB worse than
its set, for example when the alignment is one fractional step off, and a
false rollback costs a verifying capture, a characterization pass and a
learning pass. The acceptance level and the recheck keep such captures from
rolling back good sets. ``SUP_ACCEPT_LEVEL`` should lie above the NMSE that
a converged set reads in nearly every capture and below the NMSE that a real
divergence or a PA change causes. It should be left at its reset value,
which accepts by this rule only an NMSE saturated at -128 dB, when no such
level is known. ``SUP_RECHECK_MARGIN`` should exceed the error that a
one-step alignment error causes and stay well below the change that a real
divergence causes. With a 1 dB margin, a 6 dB recheck margin, the acceptance
level at its reset value, N_level at -55.0 dB and N_best at -56.0 dB, a set
measured at -54.5 dB is accepted, one at -51.0 dB is held for a recheck, and
one at -48.0 dB is rolled back at once. With the acceptance level at -48.0
dB, the sets at -51.0 and -48.0 dB are accepted as well.

The NMSE of one capture scatters around the NMSE of the set, because the
error energy depends on the signal peaks of the block. The least of many
accepted measurements is therefore lower than the set that gave it, and a
margin counted from N_best alone rejects sets that are as good as the last
one. N_level averages over about four accepted sets, so the margin can be
set from the scatter of one capture. ``SUP_DIVERGENCE_MARGIN`` should be at
least three times the standard deviation of the system NMSE of a fixed set
from capture to capture. The bound on N_best still stops a slow divergence
from being accepted one small step at a time. With a 1 dB margin, sets at
-30.0, -29.2 and -28.4 dB accept the second and reject the third.

A usable capture of a verified set while a baseline is pending is a baseline
capture. It issues a bank baseline with the measured NMSE and clears the
pending baseline. A baseline becomes pending at a cold start, at every
rollback, at every configuration apply, and at a start while no best
accepted NMSE is held (after reset or a firmware swap). After a cold start,
an apply or a start the measured NMSE becomes both N_best and N_level. After
a rollback both are set to the measured value only when the measurement
exceeds N_best by more than the margin, which shows that the PA has changed.
Otherwise both are kept.

Every supervisor rollback adds one to the count of consecutive rollbacks.
When a rollback decided by a verification or an unusable capture brings the
count to ``SUP_ROLLBACK_LIMIT``, learning stops. The rollback is completed,
the supervisor enters the stopped state with freeze reason
``FREEZE_ROLLBACKS``, and the learning-stopped event is raised. A limit of
zero disables the check.

Unusable captures and freeze
----------------------------

An unusable capture freezes adaptation with the reason of the first failed
check, in the order capture abort, overrange, low observation power and
alignment failure. When the active set is unverified, the supervisor first
rolls back to the last good bank and only then enters the frozen idle state.
A stream pass that fails during an engine pass freezes with
``FREEZE_ALIGN`` after the engines are stopped, as for a fault.

While frozen, the supervisor waits ``SUP_RETRY_INTERVAL`` cycles in the idle
state and then starts the next cycle. The first usable capture clears the
freeze and its reason. The freeze reasons are listed below.

=====  =====================  ===============================================
Code   Reason                 Cause
=====  =====================  ===============================================
0      ``FREEZE_NONE``        Not frozen
1      ``FREEZE_OVERRANGE``   Observation overrange count above zero
2      ``FREEZE_LOW_POWER``   Observation power below the floor
3      ``FREEZE_ALIGN``       Alignment failed
4      ``FREEZE_ABORT``       Capture aborted, or a wait timed out
5      ``FREEZE_TRIP``        Output-power trip
6      ``FREEZE_ROLLBACKS``   Rollback limit reached, learning stopped
=====  =====================  ===============================================

Reason code 7 (``FREEZE_SATURATE``) is not used as a freeze reason, because a
saturation only discards the pass.

Idle state and safe point
-------------------------

Between cycles the supervisor waits in the idle state. It starts the next
cycle when every condition below holds:

* the retry interval has run out (it is zero when not frozen),
* no apply is pending while the supervisor is at the safe point, and no
  apply takes effect in the cycle,
* no trip is active, and the output gain is at unity,
* no bank operation is held and no firmware swap waits.

The supervisor reports the safe point on ``ctl.safe`` while it is stopped or
idle, the active bank is the last good bank, no bank operation is held and
no firmware swap waits. While an apply is pending at the safe point the
supervisor stays idle, so ``ctl.safe`` stays high until the apply has taken
effect and the CFR has drained. A stop or trip that arrives in the idle state
at the safe point is handled without leaving it.

With an apply pending, the current cycle verifies or rolls back the active
set, skips the engine pass and the commit, and returns to the idle state.
An apply that becomes pending during an engine pass suppresses the commit of
that pass. The apply therefore always reaches the safe point within one
cycle.

Commands
--------

The commands from the register file are one-cycle pulses and act as the
table below gives.

================  ==========================================================================
Command           Effect
================  ==========================================================================
Start             From the stopped state, starts adaptation in the configured mode and
                  clears the freeze. From then until the supervisor is stopped again it
                  owns the capture unit (Capture section, "Arming"). Refused while running
Cold start        As start, and also pulses ``reset_model`` to both engines, makes the PA
                  model not ready, clears N_best, N_level and the consecutive count,
                  and makes the next usable capture a baseline
Stop              Ends the running cycle. The units in use are stopped, an unverified set is
                  rolled back, and the supervisor enters the stopped state
Swap              Firmware swap, passed to the bank unit as soon as it is not busy. Taken
                  only while stopped and refused while running
Clear trip        Ends an active trip. Pulses ``trip.clear`` and ``gain.ramp_up``
================  ==========================================================================

A refused command sets its sticky bit in ``SUP_STATUS`` and raises the
refused event, and has no other effect. ``ctl.running`` is high in every
state except the stopped state.

Output-power trip
-----------------

A rising edge of ``trip.trip`` while no trip is active starts a trip. The
supervisor pulses ``gain.ramp_down``, raises the trip event and marks the
trip active. While running, it then stops the units in use, rolls back an
unverified set and enters the frozen idle state with ``FREEZE_TRIP``. No
capture is armed while the trip is active or while the gain is not at unity.
The clear trip command pulses ``trip.clear`` and ``gain.ramp_up``, and the
next cycle starts once ``gain.at_unity`` is high. A trip while stopped only
ramps the gain down and marks the trip.

Timeouts and the safe state
---------------------------

Every wait on another unit is bounded as the table below gives. T_cap is
``CAP_TIMEOUT``. A wait counts from the cycle in which it begins, and the
capture bound includes the wait for a busy capture unit before the arm.

====================================  ==================================  ==============
Wait                                  Bound in cycles                     Unit code
====================================  ==================================  ==============
Capture, arm to ``done``              T_cap + 32,768, or 2^24 + 32,768    1
                                      when T_cap is 0
Evaluate pass, start to ``done``      131,072                             2
PA engine in a stream pass            ``SUP_PASS_TIMEOUT``                3
Learning engine in a learn pass       ``SUP_PASS_TIMEOUT``                4
Stream pass of an engine pass         ``SUP_PASS_TIMEOUT``                2
Bank operation held (busy)            1,024                               5
====================================  ==================================  ==============

An engine pass has one bound for its three waits. When it expires, the
code is 4 if the learning engine has not finished a learn pass, else 3 if
the PA engine has not finished, else 2.

``SUP_PASS_TIMEOUT`` must exceed the longest engine pass of the applied
configuration, which follows from the block length B and the sample periods
of the Estimation engines section. Both engines take every tuple of a
learning pass in the same cycle, so that pass is at least as long as the
slower engine would take alone. The reset value covers a full-size learning
pass at the largest block.

When a wait of the table expires, other than the bank waits of step 3 below
and the bank wait that follows a commit, the supervisor freezes with
``FREEZE_ABORT``, records the unit code in ``SUP_STATUS.TIMEOUT``, raises
the timeout event and takes the recovery path below. A stop, a trip and a
failed stream pass take the same path.

1. Every unit that is busy receives a one-cycle stop pulse (``capctl.stop``,
   ``alignctl.stop``, ``stop`` of either engine), all in the same cycle.
2. The supervisor waits until none of them is busy, for at most 256 cycles.
3. If the active set is unverified or a bank operation is held, the
   supervisor waits for ``busy`` of the bank unit to be low, for at most
   1,024 cycles. A held commit can take effect during this wait. If the
   active set is then unverified, it is rolled back, and the supervisor waits
   for ``busy`` to be low again, for at most 1,024 cycles.
4. The supervisor enters the stopped state (stop, rollback limit) or the
   frozen idle state.

A bank wait of step 3, or the bank wait that follows a commit, that expires
records unit code 5 and raises the timeout event, but does not freeze. The
path then goes on to step 4, and the wait that follows a commit ends in the
idle state. This is the only case in which the supervisor can leave the path
with an unverified set or a held bank operation.

A trip on the way to the idle state never waits for the bank unit. When it
arrives during a bank wait of the path, or during the bank wait after a
commit, the wait ends at once and the path starts again at step 1 with
``FREEZE_TRIP``. When the bank wait expires in the same cycle, unit code 5
is recorded as well. A trip on the way to the stopped state and a stop that
arrives during a bank wait are taken when the wait ends.

The safe state (verified set active, engines idle, no bank operation held)
is reached within 2,312 cycles of the latest fault, provided that every unit
is idle within 256 cycles of its stop pulse. The longest case is a trip that
arrives in the cycle before the halt of an earlier fault, while a bank
operation is held. The bound adds the longest time of each of its steps,
which are listed below. They are counted from the cycle in which
``trip.trip`` rises up to the first cycle in the idle state, which is not
counted.

=================================================  ======
Step                                               Cycles
=================================================  ======
Cycle of the trip, and the halt of the earlier     2
fault
Unit wait of the earlier fault                     257
Rollback state, left for the trip                  1
Halt and unit wait with every unit idle            2
Wait for the held operation                        1,025
Bank wait after the rollback                       1,025
Total                                              2,312
=================================================  ======

Reset
-----

Reset ends a cycle in progress without stop pulses and enters the stopped
state. The PA model is not ready, no best accepted NMSE is held, a baseline
is pending, the recheck flag is low, every counter is zero, and every NMSE
register reads 0x7FFF, as does N_level.

NMSE arithmetic
---------------

NMSE values are in dB with 8 fraction bits as signed 16-bit integers, the
format of ``SUP_PA_NMSE_LIMIT`` and ``SUP_DIVERGENCE_MARGIN``. An NMSE is
formed from two unsigned 48-bit sums E_err and E_ref with no divider, by the
steps below. All values are integers, and >> is a shift toward minus
infinity.

For a sum E > 0 let p be the index of its leading one (0 to 47) and
m = E << (47 - p), truncated to 48 bits, so bit 47 of m is set. The table
index is i = m[46:39] and the interpolation fraction is f = m[38:31]. The
constant table holds, for i = 0 to 256,

.. math::

   T(i) = \lfloor 2^{16} \log_2(1 + i / 256) + 1/2 \rfloor

so T(0) = 0 and T(256) = 65,536, and the log is

.. math::

   \Lambda(E) = 2^{16} p + T(i) + ((T(i + 1) - T(i))\, f) >> 8

which is log2 E with 16 fraction bits (22 bits). With
D = Lambda(E_err) - Lambda(E_ref) the NMSE is

.. math::

   N = (197283\, D + 2^{23}) >> 24

saturated to -32,768 to 32,767. 197,283 is round(2^16 * 10 log10 2). When
E_ref is 0 the NMSE is 32,767, and otherwise when E_err is 0 it is -32,768.
The result is within 0.003 dB of 10 log10(E_err / E_ref) inside the
saturation range. The unit is pipelined and gives its result eight cycles
after its inputs.

NMSE comparisons are signed. With M = ``SUP_DIVERGENCE_MARGIN`` and A =
``SUP_ACCEPT_LEVEL`` a set is accepted when N <= A or
N <= min(N_level + M, N_best + 2M), formed in 19 bits, and always when no
best accepted NMSE is held. An acceptance sets
N_level to N_level + ((N - N_level) >> 2), the difference formed in 17 bits,
or to N when no best accepted NMSE is held. With R =
``SUP_RECHECK_MARGIN``, a set that is not accepted is held for a recheck
when R is not zero, N <= N_level + R, formed in 19 bits, the recheck flag is
low and no apply is pending. Otherwise it is rolled back. A baseline raises
the references when N > N_best + M. The PA model is ready when
N_pa < ``SUP_PA_NMSE_LIMIT``. The observation power is low when
E_obs < ``SUP_OBS_POWER_FLOOR`` times J, both unsigned, the product formed
exactly in 48 bits, so no division is made.

Registers
---------

The supervisor window is at APB base 0x70000. Its registers are listed in
the table below. An access to an unlisted offset and a write to a read-only
register complete with ``pslverr`` high. NMSE registers read sign-extended.

======  =====================  ======  ============  ===============================================
Offset  Name                   Access  Reset         Function
======  =====================  ======  ============  ===============================================
0x00    ``SUP_STATUS``         RO/W1C  0x00002200    State, reasons and sticky flags
0x04    ``SUP_PASS_TIMEOUT``   RW      0x00100000    Bound of an engine pass in cycles
0x08    ``SUP_CYCLES``         RO      0             Capture cycles started (arms taken)
0x0C    ``SUP_ACCEPTED``       RO      0             Sets confirmed
0x10    ``SUP_COMMITS``        RO      0             Learned sets committed
0x14    ``SUP_ROLLBACKS``      RO      0             Rollbacks issued
0x18    ``SUP_FREEZES``        RO      0             Freezes of every reason
0x1C    ``SUP_TIMEOUTS``       RO      0             Expired waits
0x20    ``SUP_SYSTEM_NMSE``    RO      0x00007FFF    NMSE of the last usable capture
0x24    ``SUP_PA_NMSE``        RO      0x00007FFF    PA NMSE of the last engine pass
0x28    ``SUP_BEST_NMSE``      RO      0x00007FFF    Best accepted NMSE since the last baseline
0x2C    ``SUP_CONSECUTIVE``    RO      0             Consecutive rollbacks
0x30    ``SUP_RECHECKS``       RO      0             Sets held for a recheck
======  =====================  ======  ============  ===============================================

Counters are 32 bits wide, wrap, and clear only at reset. ``SUP_PASS_TIMEOUT``
honours ``pstrb``. A value of 0 expires every engine pass at once. The fields
of ``SUP_STATUS`` are listed below. Writing one to a sticky bit, with
``pstrb[0]`` set, clears it, and a flag set in the clearing cycle stays set.

=======  =====================  ======================================================
Bits     Name                   Function
=======  =====================  ======================================================
0        ``START_REFUSED``      Sticky. A start or cold start was refused
1        ``SWAP_REFUSED``       Sticky. A swap command was refused
2        ``SATURATED``          Sticky. An engine pass saturated and was discarded
8        ``RUNNING``            Adaptation is running (``ctl.running``)
9        ``SAFE``               At the safe point (``ctl.safe``)
10       ``FROZEN``             Adaptation is frozen or stopped by the rollback limit
11       ``TRIPPED``            An output-power trip is active
12       ``PA_READY``           The PA model is ready for learning
13       ``BASELINE``           The next usable capture is a baseline
14       ``VERIFY_PENDING``     The active set awaits verification
15       ``BEST_KNOWN``         ``SUP_BEST_NMSE`` holds a measurement
20:16    ``STATE``              Sequencer state, see below
21       ``RECHECK``            The active set is held for a recheck (recheck flag)
26:24    ``FREEZE_REASON``      Freeze reason code
30:28    ``TIMEOUT``            Unit code of the last expired wait, 0 when none
=======  =====================  ======================================================

``FREEZE_REASON`` and ``TIMEOUT`` clear at the next usable capture and at a
start. The state codes are given below for diagnosis.

=====  ================  =====  ================  =====  ================
Code   State             Code   State             Code   State
=====  ================  =====  ================  =====  ================
0      Stopped           7      Verdict           14     PA evaluate
1      Idle              8      Start char pass   15     Commit
2      Arm               9      Char pass         16     Rollback
3      Capture           10     Copy              17     Bank wait
4      Start evaluate    11     Copy wait         18     Halt
5      Evaluate pass     12     Start learn pass  19     Halt wait
6      NMSE              13     Learn pass
=====  ================  =====  ================  =====  ================

Events
------

The window has the eight events below. Each sets its bit in byte 3 of
``IRQ_STATUS1``.

=====  ======================  ==============================================
Event  Name                    Pulses when
=====  ======================  ==============================================
0      ``REFUSED``             A start, cold start or swap was refused
1      ``FROZEN``              Adaptation froze
2      ``ROLLED_BACK``         The supervisor issued a rollback
3      ``ACCEPTED``            A set was confirmed
4      ``LEARNING_STOPPED``    The rollback limit stopped learning
5      ``TRIP``                An output-power trip started
6      ``TIMEOUT``             A wait on another unit expired
7      ``SATURATED``           An engine pass ended with saturation
=====  ======================  ==============================================

Interfaces to the engines
-------------------------

The supervisor relies on the engine control handshake below. ``start`` is
sent only while ``busy`` is low. ``done`` is a one-cycle pulse at the end of
every started pass, and ``saturated``, ``err_energy`` and ``ref_energy`` are
valid with it. A ``stop`` is sent only while ``busy`` is high and is expected
to end the pass, with ``busy`` low within 256 cycles. The learning engine is
expected to have closed or aborted its write-back before its ``done``.
