Coefficient banks
=================

Banks and their roles
---------------------

The coefficient unit holds bank 0 and bank 1, each with the 160 slots of the
Actuator section. One bank is active and feeds the actuator. The other is the
shadow. The unit also records which bank is the last good bank, the NMSE of
the last good bank, and for each bank whether it holds a set written by the
learning engine.

Only the shadow is ever written. It is written by the learning write-back, by
APB while adaptation is stopped, by a one-cycle copy of the active bank, and
with the identity set at a structure change. The shadow cannot be written
while it is the last good bank, so a set that has not been verified never
overwrites the only verified set.

After reset both banks hold the identity set (slot 0 is (32768, 0) and every
other slot is zero), bank 0 is active and is the last good bank, its NMSE is
unknown and neither bank is marked as learned.

Bank operations
---------------

The supervisor drives the bank operations in the table below. The active
bank changes only on a swap, a commit, a rollback or a structure change, and
the bank index and the whole set change on the same edge, so every output
group is formed from one set.

============  =============================================================================
Operation     Effect
============  =============================================================================
Swap          Firmware swap. The shadow becomes active and becomes the last good bank.
              The last good NMSE becomes unknown.
Commit        Learned swap. The shadow becomes active. The last good bank and its NMSE do
              not change, so the new active set is unverified and the old one is protected.
Confirm       The active bank becomes the last good bank with the NMSE given by the
              supervisor. The shadow is released for writing.
Baseline      The NMSE given by the supervisor becomes the last good NMSE. The last good
              bank does not change.
Rollback      The last good bank becomes active. No effect when it already is.
Copy          Every slot of the active bank is copied into the shadow in one cycle.
============  =============================================================================

Every operation is a one-cycle pulse and takes effect on the rising edge
at which it is sampled, except that swap, commit, rollback and copy never
take effect while a learning write-back is open. One of these four that
arrives while the write-back port is open is held and the bank unit reports
busy. The held operation takes effect at the end of the first cycle in which
the write-back port is no longer open, and busy falls on the same edge.
Confirm and baseline never wait for a write-back. While the bank unit is
busy, every further operation is ignored, so the supervisor issues an
operation only while busy is low. When several operations arrive in one cycle, only the
first in the order rollback, commit, swap, copy, confirm, baseline is taken
and the others are ignored. A copy into a shadow that is the last good bank
is refused and flagged like a refused write.

When a configuration apply changes the actuator structure, the identity set
is written into the shadow and the shadow becomes active on the edge after
the apply edge, the first edge at which the bank unit sees the apply. The
actuator takes the new structure one edge ahead of the set, so both reach
the same output group (Actuator section). It becomes the last good bank and
the last good NMSE becomes unknown. The apply happens only at the safe point,
where the active bank is the last good bank and no write-back is in
progress, so the bank written with the identity is never the last good bank.

An operation held at the edge of the identity load, or arriving in the cycle
that this edge ends, is not lost. It is held over that edge, with busy high
for one cycle, and takes effect on the next edge on the bank roles that the
structure change left. For example, when the ``COMMAND`` write of a firmware
swap completes at the apply edge D, the identity set goes on air at edge
D + 1 and the swap takes effect at edge D + 2. It puts the old active bank
back on air as the last good bank with its NMSE unknown, as a swap that
completes at edge D + 1 does.

A bank is marked as learned when an open write-back to it closes with none
of its slot writes refused. A close without an open write-back, or into a
shadow that is the last good bank, marks nothing. Every other write to a
bank clears its mark, and a write-back that aborts leaves the bank unmarked
if it wrote any slot.

Learning write-back
-------------------

The learning engine writes the shadow through its write-back port, one slot
per beat, between the opening of the write-back and its close or abort. A
beat is refused when the shadow is the last good bank, when it names a slot
above 159, or when it comes while no write-back is open. A refused beat
writes nothing, pulses ``refused`` on the write-back port in the cycle after
the beat, sets ``WRITEBACK_REFUSED`` in ``BANK_FLAGS`` and pulses event 0 of
the window.

Bank window
-----------

The coefficient bank window at 0x30000 contains both banks and three
control and status registers, as the table below lists. Offsets are relative
to the window base.

===============  ===================  ======  ============================================
Offset           Name                 Access  Function
===============  ===================  ======  ============================================
0x0000 + 8 s     ``BANK0_RE`` (s)     RW      Real part of slot s of bank 0, s = 0 to 159
0x0004 + 8 s     ``BANK0_IM`` (s)     RW      Imaginary part of slot s of bank 0
0x1000 + 8 s     ``BANK1_RE`` (s)     RW      Real part of slot s of bank 1, s = 0 to 159
0x1004 + 8 s     ``BANK1_IM`` (s)     RW      Imaginary part of slot s of bank 1
0x8000           ``BANK_CONTROL``     WO      Bank commands
0x8004           ``BANK_STATUS``      RO      Bank state
0x8008           ``BANK_FLAGS``       W1C     Sticky refusal flags
===============  ===================  ======  ============================================

Every other word of the window, including slot numbers 160 and above,
completes with ``pslverr`` high. A slot word holds an 18-bit signed
component. A read returns it sign-extended to 32 bits. A write takes bits
[17:0] of ``pwdata`` and ignores bits [31:18] and ``pstrb``. Writes of
``BANK_CONTROL`` and ``BANK_FLAGS`` ignore ``pstrb`` as well.

Bank access rules
-----------------

A read of either bank is always allowed and returns the value held at the
time of the read. A write to a slot word, or a copy command from
``BANK_CONTROL``, has the outcome given by the first row of the table below
whose condition holds. A refused write completes with ``pslverr`` high, has
no effect, sets its flag in ``BANK_FLAGS`` and pulses event 0 of the window.

=====================================================  ===================  ==========
Condition                                              Flag set             Outcome
=====================================================  ===================  ==========
Adaptation runs, a write-back is open or a bank
operation is held                                      ``RUNNING``          Refused
The write addresses the active bank                    ``ACTIVE``           Refused
The shadow is the last good bank                       ``PROTECTED``        Refused
None of the above                                      none                 Written
=====================================================  ===================  ==========

The active-bank row does not apply to a copy command, whose target is always
the shadow. A written slot word clears the learned mark of its bank.

Bank access timing
------------------

The bank unit takes a transfer of its window on the second rising edge after
the edge that samples the setup phase, and the transfer completes two edges
later, with three wait states. A write or a copy takes effect on the edge at
which it is taken, so it has taken effect when its transfer completes, and a
read returns the values held just before that edge. A transfer is never
taken on an edge at which a bank operation of the supervisor is executed or
the identity load of a structure change takes effect. It is taken instead on
the next edge at which neither does, and it completes one cycle later for
each edge of delay. The access rules above are applied to the bank roles
that hold when the transfer is taken, so a write or a copy never meets a
change of the active bank on its own edge. A transfer that meets the
identity load of a structure change therefore sees the identity set in the
new active bank and the old active bank as the shadow.

A firmware swap takes effect on the first edge after the edge that completes
its ``COMMAND`` write, unless a bank operation is held or a write-back is
open (Supervisor section, "Commands"), or the write completes at the apply
edge of a structure change, which delays it by one edge. A bank window transfer that starts
after that write has completed is taken on the swapped roles. While the swap
waits, every slot write and copy is refused with the ``RUNNING`` flag, so
none is taken on the roles before the swap.

Bank registers
--------------

``BANK_CONTROL`` is write-only and reads as zero. Its fields are listed
below.

=====  ============  ==================================================
Bit    Name          Function
=====  ============  ==================================================
0      ``COPY``      Write one to copy the active bank into the shadow
=====  ============  ==================================================

``BANK_STATUS`` is read-only. Its fields and their values after reset are
listed below.

========  ==================  =======  ===============================================
Bits      Name                Reset    Function
========  ==================  =======  ===============================================
0         ``ACTIVE``          0        Index of the active bank
1         ``LAST_GOOD``       0        Index of the last good bank
2         ``VERIFIED``        1        The active bank is the last good bank
3         ``LEARNED_ACTIVE``  0        The active bank is marked as learned
4         ``BUSY``            0        A bank operation is held
5         ``NMSE_KNOWN``      0        ``LAST_GOOD_NMSE`` holds a measurement
6         ``LEARNED_SHADOW``  0        The shadow is marked as learned
31:16     ``LAST_GOOD_NMSE``  0x7FFF   NMSE of the last good bank
========  ==================  =======  ===============================================

``LAST_GOOD_NMSE`` holds the value that the supervisor gave with the last
confirm or baseline, in its own NMSE format. It reads 0x7FFF, and
``NMSE_KNOWN`` is low, after reset, after a swap and after a structure change.

``BANK_FLAGS`` holds the sticky refusal flags below. A flag stays set until
software writes one to it. A refusal in the same cycle as the clearing write
leaves the flag set.

=====  ======================  ==========================================================
Bit    Name                    Set when
=====  ======================  ==========================================================
0      ``ACTIVE``              An APB write addressed the active bank
1      ``PROTECTED``           An APB write or a copy met a shadow that is the last good
                               bank
2      ``RUNNING``             An APB write or copy came while adaptation ran, a
                               write-back was open or an operation was held
3      ``WRITEBACK_REFUSED``   A write-back beat was refused
=====  ======================  ==========================================================

Bank events
-----------

The window has the four events below. Each is a one-cycle pulse that sets
its bit in byte 3 of ``IRQ_STATUS0``.

=====  ==================  ==================================================
Event  Name                Pulses when
=====  ==================  ==================================================
0      ``REFUSED``         A write, copy or write-back beat was refused
1      ``BANK_CHANGED``    The active bank changed
2      ``ROLLED_BACK``     A rollback changed the active bank
3      ``CONFIRMED``       A confirm made the active bank the last good bank
=====  ==================  ==================================================
