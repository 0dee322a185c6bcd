Crest factor reduction
======================

The crest factor reduction unit (CFR) sits between ``s_axis_tx`` and the
actuator. It contains an input register, two peak-cancellation stages (A and
B) and a hard clip, in that order. Each stage interpolates its input by two,
searches the squared magnitude of the interpolated stream for peaks above
the stage threshold, and subtracts a scaled copy of a programmable
cancellation pulse centred on each peak that it can serve. Each stage has
eight pulse generators, of which one to eight are in use. A peak that finds
no free generator is dropped and counted, and the next stage or the clip
takes it. The hard clip limits the magnitude of every sample to a programmed
level and keeps its phase. The unit never stalls and has the same latency in
every mode and setting.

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
first cycle after reset, as the Reset section of the ports gives. Reset clears
every sample held in the pipeline, so the first beats after reset see zero
history.

Each section takes its settings from the active configuration at the edge at
which the beat is loaded into the section's first register, and keeps them
with the beat through the section. A configuration apply therefore changes a
section's arithmetic between two beats, never inside one. The allocation of
peaks to generators is the one exception. It takes the stage enable and the
generator count at the allocation edge, as Section "Peak allocation" gives.

Within a stage, times are given relative to the load edge. The beat loaded
into the stage's first register at edge e is called beat e. Its samples are
x(n) for n = 4e + l, where l is the lane (sample 0 of the beat in bits
[31:0] is lane 0). Every cycle enters the stream. A beat that is not valid
enters stage A as four zero samples and stage B as stage A's output for it,
and samples from before a reset count as zero. The stage output sample y(n) of beat e leaves the stage's last
register into the next section at edge e + 33.

Half-band interpolator
----------------------

The interpolated sequence z has twice the rate. Its even samples are the
input samples and its odd samples are formed by an 8-tap symmetric filter,
the odd phase of a 15-tap half-band filter:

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
1.6. Beat e holds the eight interpolated samples z(m) for m = 8e + d, with
the position d = 2l for the even and d = 2l + 1 for the odd sample of lane
l. The odd samples of lane 3 use samples 0 to 3 of the next beat, and lanes
0 to 2 use samples of the previous beat.

Squared magnitude and threshold count
-------------------------------------

The squared magnitude of every interpolated sample is
p(m) = z_I(m)^2 + z_Q(m)^2, an exact unsigned 34-bit integer of weight
2^-30. The stage threshold T (``CFR_A_THRESHOLD`` or ``CFR_B_THRESHOLD``) is
an unsigned 16-bit magnitude of weight 2^-15. An interpolated sample exceeds
the threshold when p(m) > T^2, so a sample exactly at the threshold does not.

Each stage has a 32-bit over-threshold counter. For every valid beat for
which the stage is enabled, the counter adds the number of its eight
interpolated samples that exceed the threshold (0 to 8). The threshold and
the enable are those that travel with the beat.

Peak search
-----------

The stage searches every beat e that is valid and for which the stage is
enabled (the settings that travel with the beat). The interpolated sample at
m = 8e + d is a peak when all three conditions below hold, with T the
threshold of beat e:

1. p(m) > T^2,
2. p(m) > p(m - 1),
3. p(m) >= p(m + 1).

The neighbours m - 1 and m + 1 are taken from the interpolated stream
whatever beat they fall in, so the search runs across beat edges (the
neighbour of position 0 is position 7 of beat e - 1, and that of position 7
is position 0 of beat e + 1). The neighbours' beats need not be valid. On a
plateau of equal values the first sample is the peak, so ties go to the
earlier sample. Two adjacent samples are never both peaks, and a beat has at
most four peaks. Each peak adds one to the stage's peaks-found counter.

Peak allocation
---------------

At most one peak of each beat is allocated to a generator. It is the peak
with the largest p(m), and among equal values the one with the smallest
position d. The other peaks of the beat are dropped. The largest peak of
beat e is allocated at edge e + 11 (the allocation edge) when all of the
conditions below hold, and is dropped otherwise:

1. the stage is enabled in the active configuration at the allocation edge,
2. the drain request of Section "Configuration changes and drain" is low at
   the allocation edge,
3. one of generators 0 to G - 1 is free at the allocation edge, where G is
   the stage's ``CFR_A_GENERATORS`` or ``CFR_B_GENERATORS`` value in the
   active configuration at that edge.

The peak goes to the lowest-numbered free generator of 0 to G - 1. A
generator allocated at edge A is busy at edges A + 1 to A + 32, and is free
again for an allocation at edge A + 33. Every dropped peak adds one to the
stage's peaks-dropped counter and every allocated peak adds one to its
peaks-cancelled counter, so each peak is counted in exactly one of the two.
The register file accepts only generator counts of 1 to 8.

Cancellation weight
-------------------

An allocated peak with interpolated sample z = z(m), squared magnitude s =
p(m) and beat threshold T is cancelled with the complex weight

.. math::

   \alpha = z \left( 1 - \frac{T}{|z|} \right)

formed exactly as below. The reciprocal square root of Section "Reciprocal
square root" with B = 34 gives the root W and the shift e (s is at least 1
because s > T^2). Then

.. math::

   k = T \cdot W

   r = \left\lfloor \frac{k \cdot 2^{e} + 2^{15}}{2^{16}} \right\rfloor

   c = \max(0,\ 2^{17} - r)

   \alpha_I = \left\lfloor \frac{z_I \cdot c + 2^{16}}{2^{17}} \right\rfloor,
   \quad
   \alpha_Q = \left\lfloor \frac{z_Q \cdot c + 2^{16}}{2^{17}} \right\rfloor

r approximates 2^17 T / \|z\|, and c, an unsigned 18-bit value of at most
2^17, is the fraction of the peak that is removed. The weight components
are signed 17-bit integers of weight 2^-15. A table error can make r reach
2^17 for a peak just above the threshold, and the weight is then zero, but
the peak still counts as cancelled and its generator still plays.

Pulse table
-----------

Each stage has one cancellation pulse h(t) of 256 complex taps, t = 0 to
255, at the interpolated rate. The centre of the pulse is tap 128. A tap is
one 32-bit word with I in bits [15:0] and Q in bits [31:16], each a signed
integer of weight 2^-15. The unit does not scale or check the pulse. A
band-limited pulse whose tap 128 is 0x00007FFF brings a lone peak down to
about the threshold. The table is written and read over APB as
Section "Pulse-table access" gives. A reset sets every tap of both tables
to zero, and a stage with a zero table subtracts nothing.

Pulse playback and subtraction
------------------------------

An allocated peak at m = 8e + d with weight alpha places the pulse on the
interpolated grid with tap 128 at m. The pulse reaches only the even
(input-rate) samples, so output sample n receives tap t = 2n - m + 128 when
0 <= t <= 255. The taps that a pulse places on output samples are therefore
those of one phase (the even taps for even d and the odd taps for odd d),
128 of them, on the samples n = 4e + (d + 1) / 2 - 64 (rounded down) and the
127 after it. They fall in beats e - 16 to e + 16 of the stage stream, so
the pre-cursor of the pulse lands on samples that leave the stage before
the peak.

For every output sample n the stage sums the products of all allocated
peaks that reach it:

.. math::

   S(n) = \sum_{\text{peaks } P} \alpha_P \, h(2n - m_P + 128)

The complex products and their sum are exact, with S_I and S_Q of weight
2^-30. The output sample is

.. math::

   y(n) = \mathrm{sat}_{16}\left( \left\lfloor
          \frac{2^{15} x(n) - S(n) + 2^{14}}{2^{15}} \right\rfloor \right)

formed separately for I and Q, where sat_16 limits to -32768 and 32767. A
sample that no pulse reaches passes unchanged. Subtraction applies to every
sample whether or not its beat is valid, and the hard clip sets the samples
of beats that are not valid to zero. A pulse uses the taps that the table
holds at its allocation edge. Peaks are detected on the stage input, so a
pulse never changes the detection or the weight of another peak of the same
stage.

Configuration changes and drain
-------------------------------

A change of a stage's enable, threshold or generator count never cuts a
pulse that is playing. The register file raises the drain request while an
apply is pending and the supervisor is at the safe point, as the Registers
section gives. While the drain request is high, neither stage allocates a
peak, and peaks whose allocation edge falls in that time are dropped and
counted. Every pulse that is playing runs to its end.

The unit reports drained in a cycle when no peak of either stage was
allocated at any of the 31 edges before it. The register file takes the
apply at the first edge at which the drain request is high, the unit reports
drained and the supervisor is still at the safe point. Because the drain
request stops allocation at the edge after it rises, an apply waits at most
32 cycles for the CFR, and allocation is never stopped for longer. Every
generator has read its last taps by the apply edge, but those taps can reach
the output after it, with the weight and taps that the pulse started with.

After the apply, the new stage enable and generator count govern the
allocation edges that follow, and the new threshold the beats loaded after
it. A peak of a beat loaded before an apply that disables the stage is
therefore dropped, and a beat loaded before an apply that enables the stage
has no peaks. A stage that an apply disables has no busy generator after the
apply edge, so its pulse table can be written at once.

Hard clip
---------

The clip takes the samples x = (I, Q) leaving stage B. The clip level
L is ``CLIP_LEVEL``, an unsigned magnitude of weight 2^-15, limited to
32767 (a larger value acts as 32767). When ``CLIP_ENABLE`` is set and the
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
``CLIP_ENABLE`` is clear the clip passes samples unchanged with the same
latency and counts nothing.

Reciprocal square root
----------------------

The reciprocal square root takes an unsigned input s of width B bits
(B = 32 in the clip and B = 34 in the cancellation weight), with s greater
than zero, and returns W and e such that W 2^e / 2^(B/2 + 16) approximates
1 / sqrt(s). It is defined exactly as follows.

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

Register window
---------------

The CFR window is at APB base 0x20000. Its words are listed in the table
below, by offset from the base. Words that are not listed complete with
``pslverr`` high, read as zero and ignore writes.

=================  =======================  ======  ==================================
Offset             Name                     Access  Function
=================  =======================  ======  ==================================
0x0000             ``CFR_CLIP_COUNT``       RC      Clipped samples
0x0004             ``CFR_A_OVER_COUNT``     RC      Stage A samples over threshold
0x0008             ``CFR_B_OVER_COUNT``     RC      Stage B samples over threshold
0x000C             ``CFR_A_PEAK_COUNT``     RC      Stage A peaks found
0x0010             ``CFR_A_CANCEL_COUNT``   RC      Stage A peaks cancelled
0x0014             ``CFR_A_DROP_COUNT``     RC      Stage A peaks dropped
0x0018             ``CFR_B_PEAK_COUNT``     RC      Stage B peaks found
0x001C             ``CFR_B_CANCEL_COUNT``   RC      Stage B peaks cancelled
0x0020             ``CFR_B_DROP_COUNT``     RC      Stage B peaks dropped
0x1000 to 0x13FC   ``CFR_A_PULSE``          RW      Stage A pulse table, tap t at 0x1000 + 4t
0x2000 to 0x23FC   ``CFR_B_PULSE``          RW      Stage B pulse table, tap t at 0x2000 + 4t
=================  =======================  ======  ==================================

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at 2^32 - 1. A write to a
counter clears it, whatever the data and byte strobes, and a read returns
it. A read request seen in a given cycle returns the counts added at earlier
edges. A write clears the counts added at earlier edges and keeps those
added at the same edge, so no count is lost to a clear. The counts of the
beat sampled by the input register at edge t are added at the edges given
in the table below. The cancelled and dropped counts of a stage are added
one edge after the allocation edge.

=============================  ========
Counter                        Added at
=============================  ========
Stage A peaks found            t + 7
Stage A over threshold         t + 10
Stage A cancelled and dropped  t + 13
Stage B peaks found            t + 40
Stage B over threshold         t + 43
Stage B cancelled and dropped  t + 46
Clipped samples                t + 69
=============================  ========

Pulse-table access
~~~~~~~~~~~~~~~~~~

A pulse table can be accessed only while its stage is idle. An access whose
request the unit samples at edge k is refused when the stage is enabled in
the active configuration at edge k or one of its generators is busy at edge
k. The second case cannot arise through the register file, because an apply
that disables a stage waits for the drain. A refused access completes with
``pslverr`` high one cycle after the request, reads as zero and changes no
tap.

An accepted write changes tap t of the stage's table. The byte lanes whose
``pstrb`` bit is set take the written data and the other bytes keep their
value, so a write with all strobes low changes nothing. Every copy of the
table that the stage's generators use is written at the same edge, before
the write completes. An accepted read returns the tap. An accepted access
is answered two cycles after the unit sees the request, with ``pslverr``
low, and a counter access or a refused access one cycle after it. Software
that changes a pulse disables the stage by an apply, writes the table, and
enables the stage by a second apply.

Events
~~~~~~

The unit drives event lines to the register file. An event is high for one
cycle, in the cycle that follows the edge at which its counter counted one
or more, and it is raised even when the counter is saturated. The events are
listed in the table below. Events 5 to 7 are zero.

=====  ===========================================
Event  Meaning
=====  ===========================================
0      At least one sample was clipped
1      Stage A counted a sample over its threshold
2      Stage B counted a sample over its threshold
3      Stage A dropped a peak
4      Stage B dropped a peak
=====  ===========================================

Reset
-----

A reset clears the pipeline samples, every counter, the peak search and
allocation state and every generator, so no pulse plays after reset and
``drained`` holds from the first cycle after reset. A reset also sets every
tap of both pulse tables to zero. A pulse-table write that has not
completed on APB when the reset starts has no effect.
Both stages are disabled by the reset values of the configuration, so a
pulse-table access in the first cycle after reset is accepted.
