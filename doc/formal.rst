==========================
Tamarisk-DPD formal proofs
==========================

.. sectnum::

The coefficient bank unit (``tdpd_coef``) and the supervisor (``tdpd_sup``)
carry formal proofs of the invariants that keep a verified set on air. Each
proof runs SymbiYosys on a harness in ``formal/`` that instantiates the
unit with its interfaces, drives every input freely and constrains the
inputs only by the interface rules listed with the proof. Neither unit has
size parameters, so both are proved at full size. Every trace starts in
reset, and the properties are immediate assertions that the harness reads
through hierarchical references into the unit.

Running the proofs
==================

``make formal`` runs the proofs from the repository root, each task with
the command ``sby -f -d build/formal/RUN formal/FILE TASK`` in a run folder
of its own, as the table below lists. A run passes only when SymbiYosys ends
with ``PASS``. A run that is undecided, that times out or that cannot start
is a failure. The run times are those of ``make formal`` on the shared 8-core
build machine.

=====================  =============================  =====  ===============================  =====
Proof                  FILE                           TASK   RUN                              Time
=====================  =============================  =====  ===============================  =====
Bank exclusivity       ``tdpd_coef_exclusivity.sby``  prove  ``tdpd_coef_exclusivity_prove``  55 s
Swap atomicity         ``tdpd_coef_swap.sby``         prove  ``tdpd_coef_swap_prove``         56 s
Bank reachability      ``tdpd_coef_swap.sby``         cover  ``tdpd_coef_swap_cover``         36 s
Supervisor recovery    ``tdpd_sup_recovery.sby``      prove  ``tdpd_sup_recovery_prove``      3 s
Supervisor bounded     ``tdpd_sup_recovery.sby``      bmc    ``tdpd_sup_recovery_bmc``        24 s
Recovery reachability  ``tdpd_sup_recovery.sby``      cover  ``tdpd_sup_recovery_cover``      428 s
=====================  =============================  =====  ===============================  =====

The ``prove`` tasks are unbounded proofs by k-induction with smtbmc and
yices. The ``cover`` tasks show that the assumptions leave the interesting
behaviour reachable. The ``bmc`` task checks the recovery properties to
depth 24 and is a debugging aid only.

Coefficient banks
=================

Harness
-------

``formal/tdpd_coef_prop.sv`` drives the bank operations, the learning
write-back, the register window and the apply inputs freely. The one
interface rule assumed is that an apply with a structure change comes only
while the active bank is the last good bank and no write-back is open. The
bank contents are checked through one symbolic slot, which is sampled from
a free input in the reset cycle and then held, so a property proved for that
slot holds for all 160 slots. The bank memory is mapped to registers before
the proof. The define ``PROVE_EXCLUSIVITY`` or ``PROVE_SWAP`` selects the
property group.

Bank exclusivity
----------------

The properties below are proved by induction of depth 1.

============================  ==================================================================
Property                      Meaning
============================  ==================================================================
a_active_never_written        No write of any source (write-back, copy, APB or identity load)
                              reaches the active bank in any cycle
a_last_good_never_written     No write reaches the last good bank
a_active_set_stable           While the tag holds, every slot of the output set holds
a_last_good_set_stable        While the last good index holds, every slot of that bank holds
============================  ==================================================================

The actuator therefore never reads a bank that is being written, and a set
that has not been verified never overwrites the only verified set.

Swap atomicity
--------------

The harness keeps its own reference of the bank roles. It holds the active
index, the last good index and the held operation, and updates them from the
operation pulses, the write-back ``open`` and the structure change by the
rules of the bank operations in the interface specification (Coefficient
banks, "Bank operations"). It reads no register of the unit to do so. The
properties below are proved by induction of depth 1.

============================  ==================================================================
Property                      Meaning
============================  ==================================================================
a_tag_is_active               The output tag is the active index of the reference
a_output_is_active_bank       Every output slot is the same slot of the bank that the reference
                              names active
a_verified_is_last_good       ``verified`` is high exactly when the reference's active and last
                              good indices agree
a_busy_is_held                ``busy`` is high exactly when the reference holds an operation
a_no_write_at_swap            No bank is written on an edge that changes the active bank,
                              except the identity load of a structure change
a_swap_takes_whole_shadow     When the tag changes, every output slot equals that slot of the
                              shadow in the cycle before, or of the identity set after a
                              structure change
a_swap_not_in_writeback       The tag never changes on an edge at which the write-back was open
a_busy_ends_with_writeback    A held operation is released on the first edge with the
                              write-back closed, or one edge later when a structure change
                              meets that edge
a_busy_needs_writeback        Busy rises only while the write-back is open or at a structure
                              change, which holds an operation of its cycle
============================  ==================================================================

The invariant a_inv_held_op, that the unit's held operation register holds
the reference's held operation, is proved with them and makes the induction
close. The set and its tag change on one edge with no write in flight, so no
output group mixes two sets. The cover task reaches a learned commit, a held
operation that is released with a swap, a structure change, and an
operation held over a structure change that changes the active bank one
edge later, within three cycles of reset.

What is left out
----------------

The bank proofs do not check the NMSE registers, the learned marks, the
refusal flags, the events or the read data of the window. They do not assume
the one-request rule of the window or that the supervisor issues operations
only while busy is low, so they also hold for a supervisor that breaks
those rules.

Supervisor recovery
===================

Harness
-------

``formal/tdpd_sup_prop.sv`` connects the supervisor to the real bank unit
and drives the capture, the alignment, both engines, the gain, the trip,
the commands, the configuration and both register windows freely. The
interface rules assumed are listed below.

* A unit is busy only from the cycle after its start pulse, and is idle
  after reset. A firmware capture that is still busy when adaptation
  starts, the only one that the supervisor can meet, is therefore not
  modelled.
* A unit pulses ``done`` only as a started pass ends, in the cycle in which
  ``busy`` falls.
* A unit is idle at most 256 cycles after a stop pulse.
* The learning write-back is open only while the learning engine is busy.
* An apply comes only at the safe point and while no write-back is open.

The NMSE result, its valid strobe and the observation power floor product
are cut, so they take any value in any cycle. This widens the behaviour and
is sound, because no property depends on an NMSE value or on its latency.

A fault path starts when the supervisor enters the halt or a rollback, and
runs through the halt, the unit wait, the rollback and the bank wait until
it reaches the idle or the stopped state. A trip or a stop on the path is a
new fault and restarts the count of cycles. The bank wait after a commit is
no fault path, because the committed set is meant to be unverified.

Properties
----------

The properties below are proved by induction of depth 2.

==========================  ====================================================================
Property                    Meaning
==========================  ====================================================================
a_halt_wait_timer           The unit wait runs on a timer of at most 256
a_bank_wait_timer           The rollback and the bank wait run on a timer of at most 1,024
a_wait_ends_on_expiry       Every wait of the path is left when its timer has run out
a_halt_next                 The halt lasts one cycle and is followed by the unit wait
a_halt_wait_next            The unit wait is followed by the rollback or the bank wait
a_halt_wait_units           The unit wait ends only with every unit idle or on its timer
a_rollback_next             The rollback is followed by the bank wait, the halt or the end
a_bank_wait_next            The bank wait ends, or goes to the halt for a trip or to a
                            rollback for a stop
a_recovery_exit_idle        A fault path ends only in the idle or the stopped state
a_recovery_exit_safe        A fault path ends with the last good bank active and no bank
                            operation held, or with ``TIMEOUT`` = 5
a_recovery_exit_units_idle  A fault path ends with every unit idle
a_recovery_no_start         No capture, stream pass, engine start, copy or commit is issued
                            on the path
a_recovery_bounded          A fault path ends within 2,312 cycles
a_recheck_hold_once         A set is never held for a recheck while the recheck flag is set
a_recheck_unverified        While the recheck flag is set, the active set is not the last good
                            bank
a_recheck_no_pass           While the recheck flag is set, no copy, commit or engine start is
                            issued
==========================  ====================================================================

The proof needs the strengthening invariants below, which are proved with
the properties.

* Each unit is busy, or is being started, only in the states of its own
  pass, in the halt and in the unit wait. The capture is also started from
  the arm state, whose pulse reaches an idle unit.
* A unit whose ``done`` has been recorded in the current pass is idle.
* A unit that is busy in the unit wait was stopped no later than the wait
  began, so its stop age plus the wait timer is at least 256.
* The bank unit never holds an operation, because the write-back is closed
  whenever the supervisor issues one. A firmware swap waits only in the
  stopped or the idle state.
* On a fault path the bank wait has the last good bank active.
* While the recheck flag is set, the supervisor is neither stopped nor in a
  state of an engine pass or a commit.
* The count of cycles on the path is at most 263 in the halt, 520 in the
  unit wait and 522 in the rollback and the bank wait.

Under the interface rules the safe state is therefore reached within 523
cycles of the latest fault, well inside the 2,312 cycles of the
specification, and the exit with ``TIMEOUT`` = 5 never occurs. The cover
task reaches, from reset, the end of a fault path in the frozen idle state
(7 cycles), a ready PA model (19), a learned commit (38), an unverified set
in the idle state (40), a rollback on a fault path (40), the stopped state
after that rollback (42) and a learned set held for a recheck (50).

What is left out
----------------

The proof says nothing about a unit or a learning engine that breaks the
rules above, so the 2,312-cycle figure, which counts bank waits that run
out, is not proved for that case. The NMSE arithmetic, the verdict's
comparisons, the baseline logic, the counters and the window registers are
outside the proof. Of the verdict only the rules of the recheck flag are
proved.
