Crest factor reduction
======================

The crest factor reduction unit (CFR) sits between ``s_axis_tx`` and the
actuator. It contains an input register, two cancellation stages (A and B)
and a hard clip, in that order. Each stage interpolates its input by two,
forms the squared magnitude of the eight interpolated samples of a cycle and
compares it with the stage threshold. The hard clip limits the magnitude of
every sample to a programmed level and keeps its phase. The unit never
stalls and has the same latency in every mode and setting.

Peak cancellation is not implemented in this release. Each stage output is
its input delayed by the stage latency, whatever the stage settings are,
and the peak allocation, pulse generators and pulse tables are reserved.

Pipeline and latency
--------------------

Every section is a fixed number of register stages. A beat is sampled by the
input register at rising edge t and is loaded into the first register of
each section at the edge given in the table below. The clip output register
drives the actuator input, so the actuator samples the beat at edge t + 72.

===============  ======  ==================================
Section          Cycles  Beat loaded into first register at
===============  ======  ==================================
Input register   1       t
Stage A          33      t + 1
Stage B          33      t + 34
Hard clip        5       t + 67
Total            72
===============  ======  ==================================

The input register takes a beat only when ``s_axis_tx_tvalid`` and
``s_axis_tx_tready`` are both high. Any other cycle enters the pipeline as a
beat that is not valid and carries four zero samples. The output valid is
the input valid delayed by 72 cycles, and the output data are zero whenever
the output valid is low. ``s_axis_tx_tready`` is low during reset and in the
first cycle after reset, as Section "Reset" of the ports gives. Reset clears
every sample held in the pipeline, so the first beats after reset see zero
history.

Each section takes its settings from the active configuration at the edge at
which the beat is loaded into the section's first register, and keeps them
with the beat through the section. A configuration apply therefore changes a
section's arithmetic between two beats, never inside one.

Half-band interpolator
----------------------

Let x(n) be the input samples of a stage in stream order, where sample l of
the beat loaded at edge e has index n = 4 e + l (up to a constant offset).
Every cycle enters the stream, so beats that are not valid contribute four
zero samples, and samples from before a reset count as zero. The interpolated
sequence z has twice the rate. Its even samples are the input samples and
its odd samples are formed by an 8-tap symmetric filter, the odd phase of a
15-tap half-band filter:

.. math::

   z(2n) = x(n)

   z(2n+1) = \left\lfloor \frac{\sum_{k=0}^{3} h_k
             \left( x(n-k) + x(n+1+k) \right) + 2^{14}}{2^{15}} \right\rfloor

The sum is formed separately for I and Q, exactly as integers, and rounded
half up. The coefficients are given in the table below. They sum to 2^14, so
the gain at DC is exactly one.

=====  =======
k      h_k
=====  =======
0      19989
1      -4676
2      1294
3      -223
=====  =======

The result is a signed 17-bit integer of weight 2^-15 and needs no
saturation, because the sum of the magnitudes of the eight taps is below
1.6. The eight interpolated samples of beat e are z(2n) and z(2n+1) for its
four input samples, so the odd samples of lane 3 use samples 0 to 3 of the
next beat, and lanes 0 to 2 use samples of the previous beat.

Squared magnitude and threshold count
-------------------------------------

The squared magnitude of every interpolated sample is
p = z_I^2 + z_Q^2, an exact unsigned integer of weight 2^-30. The stage
threshold T (``threshold`` in the stage configuration) is an unsigned 16-bit
magnitude of weight 2^-15. An interpolated sample exceeds the threshold
when p > T^2.

Each stage has a 32-bit over-threshold counter. For every valid beat for
which the stage is enabled, the counter adds the number of its eight
interpolated samples that exceed the threshold (0 to 8). The counter
saturates at 2^32 - 1. The count of the beat sampled by the input register
at edge t is added at the edge given in the table below.

=========  ===========
Counter    Added at
=========  ===========
Stage A    t + 10
Stage B    t + 43
Clip       t + 69
=========  ===========

Hard clip
---------

The clip takes the samples x = (I, Q) leaving stage B. The clip level
L is ``clip_level``, an unsigned magnitude of weight 2^-15, limited to
32767 (a larger value acts as 32767). When ``clip_enable`` is set and the
sample's squared magnitude s = I^2 + Q^2 is greater than L^2, the sample is
clipped. Otherwise it passes unchanged.

A clipped sample is scaled by L / \|x\|, with the reciprocal square root of s
taken from the table in Section "Reciprocal square root". The table gives a
root value W and a shift e. For each of I and Q the clip forms
P = (I L) 2^e exactly and the output

.. math::

   y = \left\lfloor \frac{P W + 2^{31}}{2^{32}} \right\rfloor

which is saturated to the signed 16-bit range. The magnitude of a clipped
sample is at most L + 2 in units of 2^-15. A clipped sample of a valid beat
adds one to the clip counter, which saturates at 2^32 - 1. When
``clip_enable`` is clear the clip passes samples unchanged with the same
latency and counts nothing.

Reciprocal square root
----------------------

The reciprocal square root takes an unsigned input s of width B bits
(B = 32 in the clip), with s greater than zero, and returns W and e such
that W 2^e / 2^(B/2 + 16) approximates 1 / sqrt(s). It is defined exactly as
follows.

1. Let b be the bit index of the most significant one of s,
   e = (B - 1 - b) >> 1 and N = s << 2e, so N lies in [2^(B-2), 2^B).
2. The table index is j = N >> (B - A), and the interpolation fraction is
   r = (N >> (B - A - R)) mod 2^R.
3. The table holds, for j from 2^(A-2) to 2^A,
   V[j] = round(2^F sqrt(2^A / j)), rounded half up.
4. W = V[j] + floor((V[j+1] - V[j]) r / 2^R).

The table parameters are A = 9, R = 8 and F = 16, so W is an unsigned
18-bit number of weight 2^-16 between 1 and 2. The table is generated by
``rtl/common/gen_rsqrt_table.py``. Its relative error against
1 / sqrt(s) lies between -2.2e-5 and +2.3e-5.

Drain handshake
---------------

The unit reports that it is drained whenever no pulse generator is active.
With peak cancellation not implemented it reports drained at all times, so
an apply is never held back by the CFR.

Register window
---------------

The CFR window is at APB base 0x20000. Its words are listed in the table
below, by offset from the base. A write to a counter clears it, whatever
the data and byte strobes, and a read returns it. A read request seen in a
given cycle returns the counts added at earlier edges. A write clears the
counts added at earlier edges and keeps those added at the same edge, so no
sample is lost to a clear. Words that are not listed, and the reserved
pulse-table ranges, complete with ``pslverr`` high, read as zero and ignore
writes.

=================  ================  ======  ==================================
Offset             Name              Access  Function
=================  ================  ======  ==================================
0x0000             CFR_CLIP_COUNT    RC      Clipped samples
0x0004             CFR_A_OVER_COUNT  RC      Stage A samples over threshold
0x0008             CFR_B_OVER_COUNT  RC      Stage B samples over threshold
0x1000 to 0x13FC   CFR_A_PULSE       \-      Stage A pulse table, reserved
0x2000 to 0x23FC   CFR_B_PULSE       \-      Stage B pulse table, reserved
=================  ================  ======  ==================================

The unit also drives event lines to the register file. An event is high for
one cycle, in the cycle that follows the edge at which its counter counted
one or more samples, and it is raised even when the counter is saturated.
The events are listed in the table below. Events 3 to 7 are zero.

=====  ===========================================
Event  Meaning
=====  ===========================================
0      At least one sample was clipped
1      Stage A counted a sample over its threshold
2      Stage B counted a sample over its threshold
=====  ===========================================
