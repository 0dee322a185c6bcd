Registers
=========

Address map
-----------

The APB address space is divided into 64 KiB windows, one per unit, as the
table below gives. Every register is 32 bits wide and word aligned. An
access to an unmapped window or to an unmapped word of a window completes
with ``pslverr`` high, reads return zero and writes have no effect.
``pstrb`` applies to the global registers and to the CFR pulse tables. Each
unit section states how the other registers of its window use it. ``pprot``
is ignored.

===========  ===========================================
Base         Window
===========  ===========================================
0x00000      Global control, configuration and interrupt
0x10000      Actuator
0x20000      CFR and pulse tables
0x30000      Coefficient banks
0x40000      PA characterization
0x50000      Predistorter learning
0x60000      Alignment
0x70000      Supervisor
0x80000      Statistics
0x90000      Capture buffer u
0xA0000      Capture buffer y
0xB0000      Capture buffer observation
0xC0000      Capture control and status
0xD0000      Envelope shaping tables
===========  ===========================================

The window index w is paddr[19:16]. Windows 0xE and 0xF are unmapped. An
access whose paddr[1:0] is not zero completes with ``pslverr`` high in every
window and has no effect.

Access timing
-------------

The slave decodes a transfer in its setup phase. A transfer to the global
window completes with no wait state, so ``pready`` is high in the first
cycle of the access phase. A write to a global register takes effect on the
rising edge that ends the setup phase, one edge before the transfer
completes. A read of ``STATUS`` is the exception to the zero-wait rule,
because its bank fields are read from the coefficient bank unit. It is
forwarded like a unit window access and completes when that unit answers. A
transfer to any other window is passed to the unit that owns the window, and
``pready`` stays low until the unit has answered, which adds at least two
wait states. Only one transfer is in progress at a time. As the Reset
section says, a transfer whose setup phase falls in the first cycle after
reset is decoded in its first access cycle instead, so it completes one
cycle later than usual.

A write to a read-only register, or of a value that a field does not accept,
completes with ``pslverr`` high and has no effect. The actuator and alignment
windows are the exception, because they ignore a write to a read-only
register and complete it without an error. A read of a write-only
register returns zero with ``pslverr`` low. Bits that a register does not
define read as zero and ignore what is written. In the global window a write
changes only the bytes whose ``pstrb`` bit is set, and a command or
write-one-to-clear bit acts only when its byte is strobed.

Global registers
----------------

The global window holds the identification, command, status and interrupt
registers listed in the table below.

======  ===============  ======  ==========  =====================================
Offset  Name             Access  Reset       Function
======  ===============  ======  ==========  =====================================
0x000   ``ID``           RO      0x54445044  Block identifier, "TDPD" in ASCII
0x004   ``VERSION``      RO      0x00010002  Major version [31:16], minor [15:0]
0x008   ``LATENCY``      RO      94          Transmit latency in cycles
0x00C   ``COMMAND``      WO      0           Command pulses
0x010   ``STATUS``       RO      see below   Apply, adaptation and bank status
0x020   ``IRQ_STATUS0``  W1C     0           Events of windows 0 to 3
0x024   ``IRQ_STATUS1``  W1C     0           Events of windows 4 to 7
0x028   ``IRQ_STATUS2``  W1C     0           Events of windows 8 to 11
0x02C   ``IRQ_STATUS3``  W1C     0           Events of window 12
0x030   ``IRQ_ENABLE0``  RW      0           Enables of ``IRQ_STATUS0``
0x034   ``IRQ_ENABLE1``  RW      0           Enables of ``IRQ_STATUS1``
0x038   ``IRQ_ENABLE2``  RW      0           Enables of ``IRQ_STATUS2``
0x03C   ``IRQ_ENABLE3``  RW      0           Enables of ``IRQ_STATUS3``, bits [7:0] only (the byte of window 12)
0x040   ``IRQ_PENDING``  RO      0           Windows with an enabled event pending
0x100   shadow           RW      see below   Shadow configuration, 0x100 to 0x1E0
0x300   active           RO      see below   Active configuration, 0x300 to 0x3E0
0x400   shadow           RW      see below   Shadow envelope configuration, 0x400 to 0x43C
0x600   active           RO      see below   Active envelope configuration, 0x600 to 0x63C
======  ===============  ======  ==========  =====================================

Command register
----------------

Writing one to a bit of ``COMMAND`` issues the command once. Several bits may
be set in one write. Writing zero has no effect, and the register reads as
zero. The start, stop, cold start, swap and clear trip commands are passed to
the supervisor as one-cycle pulses in the cycle in which ``pready`` completes
the write. The Supervisor section defines what each does.

=====  ==============  ===================================================
Bit    Name            Function
=====  ==============  ===================================================
0      ``START``       Start adaptation in the configured mode
1      ``STOP``        Stop adaptation
2      ``COLD_START``  Start adaptation with a fresh PA model and baseline
3      ``SWAP``        Firmware swap of the coefficient banks
4      ``CLEAR_TRIP``  Clear an output-power trip
5      ``APPLY``       Request a configuration apply
=====  ==============  ===================================================

All commands of one write reach the supervisor in the same cycle, and each
is judged on the state before the write, as if it had been written alone.
Adaptation counts as running in every state but the stopped state
(``SUP_STATUS.RUNNING``). Each refused command sets its own sticky bit in
``SUP_STATUS``, and the refused event pulses once for the write. The
outcomes of the combinations are given in the table below.

=================================  ================================  ===========================
Bits set together                  While stopped                     While running
=================================  ================================  ===========================
``START`` or ``COLD_START``, and   Adaptation starts. ``STOP`` has   Adaptation stops. The
``STOP``                           no effect                         start is refused
``START`` and ``COLD_START``       A cold start                      Both are refused
``SWAP`` and ``STOP``              The banks are swapped. ``STOP``   Adaptation stops. ``SWAP``
                                   has no effect                     is refused
``SWAP`` and ``COLD_START``        A cold start, and the swap on     Both are refused
                                   the next edge. The next usable
                                   capture is a baseline of the
                                   swapped-in set
``SWAP`` and ``START``             A start, and the swap on the      Both are refused
                                   next edge. The next usable
                                   capture is a baseline of the
                                   swapped-in set
``CLEAR_TRIP`` and any other       Each acts alone                   Each acts alone
=================================  ================================  ===========================

A swap that issues while adaptation runs clears the best accepted NMSE and
makes the next usable capture a baseline, so ``SWAP`` with ``START`` in one
write ends in the same state as ``SWAP`` and ``START`` in two writes.

``APPLY`` together with other bits sets ``APPLY_PENDING`` on the edge at
which the other commands take effect, and the apply then takes the steps of
the Configuration apply section. A start in the same write leaves the
supervisor in the idle state until the apply has taken effect, so the first
capture cycle uses the applied configuration and is a baseline. A swap in
the same write takes effect first, because the supervisor is not at the safe
point while a swap waits. An apply that changes the structure then puts the
identity set on air and leaves the swapped-in set in the shadow. A stop in
the same write lets the apply take effect once the supervisor has reached
the stopped state.

Status register
---------------

``STATUS`` is read-only. Its bank fields are read from the coefficient bank
unit at the time of the read and equal bits [5:0] of ``BANK_STATUS`` in the
Coefficient banks section. The fields are listed below with their values
after reset.

=======  ====================  =====  ====================================================
Bits     Name                  Reset  Function
=======  ====================  =====  ====================================================
0        ``APPLY_PENDING``     0      An apply was requested and has not taken effect
1        ``DRAINING``          0      The apply waits for the CFR generators to drain
2        ``SAFE``              1      The supervisor is at the safe point
3        ``RUNNING``           0      Adaptation is running
8        ``ACTIVE_BANK``       0      Index of the active bank
9        ``LAST_GOOD_BANK``    0      Index of the last good bank
10       ``VERIFIED``          1      The active bank is the last good bank
11       ``LEARNED_ACTIVE``    0      The active bank holds a set written by learning
12       ``BANK_BUSY``         0      A bank command waits for a write-back to close
13       ``NMSE_KNOWN``        0      ``BANK_STATUS.LAST_GOOD_NMSE`` holds a measurement
=======  ====================  =====  ====================================================

Interrupts
----------

Every unit window has eight event lines. An event sets its status bit, and
the bit stays set until software writes one to it. An event in the same cycle
as the clearing write leaves the bit set. Event e of window w sets bit
(8 w + e) mod 32 of ``IRQ_STATUS`` word w / 4 (integer division), so byte
w mod 4 of the word belongs to window w. The global window (window 0) has its
own events in byte 0 of ``IRQ_STATUS0``. The unit sections define their own
event bits, and the event bits that a unit does not define never set.

The table below lists the events of the global window.

=====  ==================  ===============================================
Bit    Name                Set when
=====  ==================  ===============================================
0      ``APPLY_DONE``      The active configuration was updated by an apply
1      ``ACCESS_ERROR``    An APB transfer completed with ``pslverr`` high
=====  ==================  ===============================================

``irq`` is high when any status bit is set together with its enable bit. It
is registered, so it rises in the cycle after the status bit and the enable
are both set and falls in the cycle after the last such pair clears. ``irq``
is low during reset. Bit w of ``IRQ_PENDING`` (w = 0 to 12) is set when
window w has an enabled status bit set, and bit 31 repeats ``irq``.

Configuration registers
-----------------------

Every field of the configuration has one shadow register in the range 0x100
to 0x1E0 or 0x400 to 0x43C and a read-only copy of its active value at the
shadow offset plus 0x200. A field sits in the low bits of its register. Values are unsigned
unless the table says otherwise, and a signed field reads sign-extended to
32 bits. A field given a range refuses a write of a value outside it with
``pslverr``, and the shadow keeps its previous value. A
partial write is checked on the value that the strobed bytes would produce.
The table below lists every shadow register with its width and its value
after reset, which is also the active value after reset.

======  ===========================  =====  ===========  ============================================
Offset  Name                         Width  Reset        Meaning and range
======  ===========================  =====  ===========  ============================================
0x100   ``ACT_ORDER``                4      1            Order P, 1 to 13
0x104   ``ACT_MEMORY``               3      0            Memory M, 0 to 7
0x108   ``ACT_LAG``                  3      0            Lagging cross-term depth, 0 to 4
0x10C   ``ACT_LEAD``                 3      0            Leading cross-term depth, 0 to 4
0x110   ``ACT_CROSS_ORDER``          3      1            Cross-term order K_x, 1 to 7
0x114   ``ACT_GAIN_FLOOR``           17     0x04000      Ramp-down floor, 0.25 (1.0 = 0x10000)
0x118   ``ACT_GAIN_STEP``            16     0x0010       Ramp step per cycle (1.0 = 0x10000)
0x120   ``CFR_A_ENABLE``             1      0            CFR stage A enable
0x124   ``CFR_A_THRESHOLD``          16     0x7FFF       CFR stage A threshold, full scale
0x128   ``CFR_A_GENERATORS``         4      8            CFR stage A generators, 1 to 8
0x12C   ``CFR_B_ENABLE``             1      0            CFR stage B enable
0x130   ``CFR_B_THRESHOLD``          16     0x7FFF       CFR stage B threshold, full scale
0x134   ``CFR_B_GENERATORS``         4      8            CFR stage B generators, 1 to 8
0x138   ``CLIP_ENABLE``              1      0            Hard clip enable
0x13C   ``CLIP_LEVEL``               16     0x7FFF       Hard clip level, full scale
0x140   ``CAP_LENGTH_K``             5      16           Capture length in units of 1024 samples, 1 to 16
0x144   ``CAP_POWER_WINDOW_LOG2``    4      10           Trigger power window, log2 of samples
0x148   ``CAP_POWER_LOW``            32     0            Trigger power lower bound
0x14C   ``CAP_POWER_HIGH``           32     0xFFFFFFFF   Trigger power upper bound
0x150   ``CAP_LOOP_DELAY``           14     260          Coarse loop delay in samples
0x154   ``CAP_OVERRANGE``            16     0x7FFF       Observation overrange threshold
0x158   ``CAP_TIMEOUT``              32     0x00100000   Trigger timeout in cycles
0x15C   ``OBS_DECIMATION``           3      0            Observation decimation log2 R, 0 to 3
0x160   ``ALIGN_WINDOW``             13     4096         Correlation window in samples
0x164   ``ALIGN_QUALITY``            16     0x2000       Minimum correlation quality
0x168   ``ALIGN_UNIQUE_RATIO``       8      0x40         Minimum peak uniqueness ratio
0x16C   ``ALIGN_MIN_CURVATURE``      16     0x0100       Minimum parabola curvature
0x170   ``ALIGN_NORM_RE``            18     32768        Observation gain normalization, re, signed
0x174   ``ALIGN_NORM_IM``            18     0            Observation gain normalization, im, signed
0x178   ``ALIGN_DELAY_SHIFT``        4      0            Delay hold smoothing (alignment, "Delay hold")
0x180   ``ENG_PA_ORDER``             4      5            PA model order, 1 to 13
0x184   ``ENG_PA_MEMORY``            3      2            PA model memory, 0 to 7
0x1A0   ``SUP_MODE``                 2      0            Adaptation mode, 0 to 2
0x1A4   ``SUP_PA_NMSE_LIMIT``        16     0xE700       PA model NMSE threshold, -25 dB, signed
0x1A8   ``SUP_DIVERGENCE_MARGIN``    16     0x0100       Divergence margin, 1 dB
0x1AC   ``SUP_OBS_POWER_FLOOR``      32     0x00100000   Minimum mean observation power per sample
0x1B0   ``SUP_RETRY_INTERVAL``       32     0x00400000   Retry interval in cycles
0x1B4   ``SUP_ROLLBACK_LIMIT``       8      4            Consecutive rollbacks before learning stops
0x1B8   ``SUP_RECHECK_MARGIN``       16     0x0600       Recheck margin, 6 dB, 0 for no recheck
0x1BC   ``SUP_ACCEPT_LEVEL``         16     0x8000       Acceptance level, -128 dB, signed
0x1C0   ``STAT_POWER_WINDOW_LOG2``   4      10           Power meter window, log2 of samples
0x1C4   ``STAT_TRIP_LEVEL``          32     0xFFFFFFFF   Output power trip level
0x1C8   ``STAT_FFT_TAP``             2      0            Spectrum tap, 0 to 3
0x1CC   ``STAT_HIST_TAP``            2      0            Histogram tap, 0 to 3
0x1D0   ``STAT_CARRIERS``            3      0            Number of carriers, 0 to 4
0x1D4   ``STAT_CARRIER_BIN0``        16     0            Carrier 0 bins, first 7:0, last 15:8
0x1D8   ``STAT_CARRIER_BIN1``        16     0            Carrier 1 bins, first 7:0, last 15:8
0x1DC   ``STAT_CARRIER_BIN2``        16     0            Carrier 2 bins, first 7:0, last 15:8
0x1E0   ``STAT_CARRIER_BIN3``        16     0            Carrier 3 bins, first 7:0, last 15:8
0x400   ``ENV_ENABLE``               1      0            Envelope tracking enable
0x404   ``ENV_CONST_CODE``           16     0xFFFF       Supply code with ET disabled
0x408   ``ENV_BANK``                 1      0            Shaping table bank
0x40C   ``ENV_DELAY``                13     0            Supply delay in 1/64 sample, -1024 to 3072, signed
0x410   ``ENV_FLOOR``                16     0            Lowest supply code
0x414   ``ENV_CEILING``              16     0xFFFF       Highest supply code
0x420   ``ENV_FIR0``                 18     0x10000      Filter centre coefficient, signed
0x424   ``ENV_FIR1``                 18     0            Filter coefficient 1, signed
0x428   ``ENV_FIR2``                 18     0            Filter coefficient 2, signed
0x42C   ``ENV_FIR3``                 18     0            Filter coefficient 3, signed
0x430   ``ENV_FIR4``                 18     0            Filter coefficient 4, signed
0x434   ``ENV_FIR5``                 18     0            Filter coefficient 5, signed
0x438   ``ENV_FIR6``                 18     0            Filter coefficient 6, signed
0x43C   ``ENV_FIR7``                 18     0            Filter coefficient 7, signed
======  ===========================  =====  ===========  ============================================

Word offsets inside 0x100 to 0x1E0 and 0x400 to 0x43C that the table does
not list are unmapped.
The unit sections define the meaning of their fields. ``SUP_MODE`` takes 0
for frozen, 1 for characterize only and 2 for learn. NMSE thresholds and
margins are in dB with 8 fraction bits, the limit and the acceptance level
signed and both margins unsigned. The register file does not relate
``ACT_CROSS_ORDER`` to ``ACT_ORDER``, and a cross order above P - 1 acts as
P - 1 (Actuator section). ``OBS_DECIMATION`` refuses a write of 4 to 7 with
``pslverr``, and the shadow keeps its value. ``SUP_OBS_POWER_FLOOR`` is
compared with the mean of I^2 + Q^2 over the written observation samples,
in units of the 16-bit components (Supervisor section, "Capture cycle").

Configuration apply
-------------------

Mode fields are written into shadow registers and take effect together at
one apply. Writing the apply command sets the apply-pending status bit. The
apply then waits for the safe point, at which the supervisor is idle between
capture cycles and no committed set awaits verification. Only at that point
do both CFR stages stop allocating new peaks. The supervisor stays idle while
the CFR pulse generators drain (at most 32 cycles), and the shadow values are
then copied to the active registers in one cycle, at a group boundary of the
transmit path. The pending bit then clears and the apply-done interrupt
status bit is set.

When an apply changes the actuator structure (order, memory, lagging or
leading cross terms, or cross order), the coefficient bank unit writes the
identity set into the shadow bank and swaps it in on the next edge. The
new active bank becomes the last good bank, and the next usable capture is a
baseline. A structure change therefore never transmits a truncated set or
stale slots from an earlier structure.

The apply proceeds in the steps below. Each step is taken on a rising edge
and is seen by software in the following cycle. Edge X is the edge at which
the APB transfer that writes the apply command completes.

1. The apply command sets ``STATUS.APPLY_PENDING`` at edge X. An apply
   command while the bit is already set has no further effect.
2. The drain request to the CFR stages (``STATUS.DRAINING``) is raised at
   every edge from X + 1 on at which ``APPLY_PENDING`` is set, the
   supervisor reports the safe point and no apply is taken. It is high from
   the cycle after that edge.
3. If the supervisor leaves the safe point before the drain completes, the
   drain request is withdrawn, ``APPLY_PENDING`` stays set and the apply goes
   back to step 2.
4. The apply edge D is the first edge at which the drain request is high,
   the CFR stages report that they have drained, the supervisor reports
   the safe point and at least 20 edges have passed since the previous
   apply edge (D at or after the previous D + 20), so that the envelope
   path has taken the previous settings into every stage. At edge D every shadow value is copied to its active
   register, ``APPLY_PENDING`` and ``DRAINING`` clear and ``APPLY_DONE`` is
   set in ``IRQ_STATUS0``.

A unit that takes a setting from the active configuration at edge j sees the
value that the active register holds just before edge j. That is the old
value up to and including edge D and the applied value from edge D + 1 on.
When the supervisor reports the safe point at edges X + 1 and X + 2 and the
CFR stages report drained at edge X + 2, as they do when neither stage has a
peak to drain, the apply edge is D = X + 2 and the applied values are first
used at edge X + 3. A drain delays edge D by at most 32 edges (CFR section,
"Configuration changes and drain"), an apply edge less than 20 edges
earlier delays it until 20 edges have passed, and a supervisor away from the
safe point delays it until the safe point is reached.

A shadow write that completes before the apply command is always part of the
apply. A shadow write that completes after the apply command and before
``APPLY_DONE`` may or may not be part of it, and software that needs a known
result waits for ``APPLY_PENDING`` to clear. Shadow writes never change the
active values by themselves, and an apply with no shadow change still takes
the steps above and sets ``APPLY_DONE``. Only a change of ``ACT_ORDER``,
``ACT_MEMORY``, ``ACT_LAG``, ``ACT_LEAD`` or ``ACT_CROSS_ORDER`` between the
old active value and the applied shadow value counts as a structure change.

Supervisor window
-----------------

The supervisor window at 0x70000 holds the supervisor status, the engine
pass bound, the adaptation counters and the last NMSE values, which the
Supervisor section defines. The start and cold start commands are taken in
the stopped state and refused while adaptation runs, and the swap command is
taken only while adaptation is stopped. A refused command sets its sticky
bit in ``SUP_STATUS`` and pulses event 0 of the window, which sets bit 24 of
``IRQ_STATUS1``. The supervisor events 0 to 7 set bits 24 to 31 of
``IRQ_STATUS1``. The stop command ends adaptation after an unverified set has
been rolled back, and the clear trip command ends an output-power trip.
Every word of the window that the Supervisor section does not list completes
with ``pslverr`` high.

Statistics window
-----------------

The statistics window at 0x80000 holds the power meter, trip, spectrum,
histogram and counter registers that the Statistics section defines. Its
events 0 to 3 set bits 0 to 3 of ``IRQ_STATUS2``. Every word of the window
that the Statistics section does not list completes with ``pslverr`` high.
