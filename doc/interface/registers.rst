Registers
=========

Address map
-----------

The APB address space is divided into 64 KiB windows, one per unit, as the
table below gives. Every register is 32 bits wide and word aligned. An
access to an unmapped window or to an unmapped word of a window completes
with ``pslverr`` high, reads return zero and writes have no effect.
``pstrb`` applies to configuration registers. Windows onto tables and banks
write whole words and ignore ``pstrb``. ``pprot`` is ignored.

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
===========  ===========================================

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
identity set into the shadow bank and swaps it in on the apply cycle. The
new active bank becomes the last good bank, and the next usable capture is a
baseline. A structure change therefore never transmits a truncated set or
stale slots from an earlier structure.
