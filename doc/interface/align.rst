Alignment
=========

The alignment unit finds the delay of the captured observation against the
captured actuator input u, to 1/64 sample, and checks that the delay is
unambiguous. It then streams the captured block as (u, y_c, z) tuples, in
which y_c is the captured actuator output and z is the observation shifted
by the measured delay with an 8-tap Farrow interpolator and multiplied by a
complex normalization factor. The same block can be streamed several times,
once for the evaluate sums and then to the engines. With a decimated
observation the observation is not interpolated. The unit moves u and y_c
to the observation instants instead, and z is zero between them (Section
"Decimated observation" below).

Notation
--------

The capture of length L (1024 to 16384 samples) holds u(n), y(n) and the
observation o(n) for n = 0 to L - 1. The observation is written from the
coarse loop delay minus 260 samples, so o(n + 260 + l) lines up with u(n)
when the residual delay is l samples. A positive lag means that the
observation arrives later than the coarse delay predicts. All arithmetic
below is on integers. floor() rounds toward minus infinity, sat_N() clamps
to the signed N-bit range, and a complex product is formed exactly as
(a + jb)(c + jd) = (ac - bd) + j(ad + bc). Samples are the 16-bit integers of
the port format.

At decimation R > 1 (Capture section, "Decimated observation") the
observation buffer holds J ADC samples, and sample j stands at the
full-rate index n_0 + jR. The unit then works on the full-rate sequence
that holds ADC sample j at index n_0 + jR and zero at every other index,
and o(i) denotes that sequence in every formula of this section. An index
of the form n_0 + jR with j from 0 to J - 1 is an observed position. At
R = 1 every index is observed. R and n_0 are the capture unit's
``decimation`` and ``obs_first``, taken at the start of every correlation
and kept for the stream passes of its block.

The unit derives three lengths from L and the programmed window
(``ALIGN_WINDOW``) at the start of a correlation.

==========  ===========================================================
Symbol      Value
==========  ===========================================================
B           L - 528, the block length
W           min(max(4 floor(window / 4), 64), 4096, B), the window
==========  ===========================================================

A correlation started with L below 1024, above 16384 or not a multiple of 4
reads nothing and ends at once with ``ALIGN_QUALITY``.

Correlation
-----------

For each lag l from -257 to +257 the unit forms

.. math::

   c(l) = \sum_{n=0}^{W-1} o(n + 260 + l)\, u^*(n)

exactly (each component is below 2^44 in magnitude), and reduces it to

.. math::

   C(l) = \mathrm{sat}_{24}(\lfloor c(l) / 2^{18} \rfloor), \qquad
   P(l) = C_{re}(l)^2 + C_{im}(l)^2

per component, so P is an unsigned 48-bit number. For the phase
measurement below, C(l) is taken as zero for lags beyond plus or minus 257.
The unit also forms the two window energies

.. math::

   E_u = \sum_{n \in U} |u(n)|^2, \qquad
   E_o = \sum_{n=0}^{W-1} |o(n + 3 + 32 p_{pk})|^2

where p_pk = floor((l_pk + 257) / 32) is the pass that holds the peak lag
l_pk, and U holds the n from 0 to W - 1 with (n - rho) mod R = 0, where
rho = (n_0 - 260 - l_pk) mod R. E_o is the observation energy at the first
lag of that pass, which is within 31 samples of the peak, and is used only
for the quality figure. At R = 1, rho is 0 and E_u sums every u
sample of the window. At R > 1, E_u sums only the u samples that meet an
observed position at the peak lag, the same samples whose products form
c(l_pk), and E_o has about W / R nonzero terms. The quality figure q below
is therefore close to 1.0 for a noiseless observation at every R. At R > 1
each c(l) sums about W / R products.

The lags are computed by 32 complex lag lanes in 17 passes. Pass p
(0 to 16) computes lags -257 + 32p + j for lanes j = 0 to 31, and in its
last pass only lanes 0 to 2 (lags 255 to 257) are used. A pass consumes one
u sample per cycle and needs four u samples and four observation samples
per two port reads, so it uses half of the read port's bandwidth.

Peak search
-----------

The values P(l) are scanned in order of increasing lag, from -257 to +257.
The peak lag l_pk is the first lag at which P reaches its maximum P_pk.
The scan also divides the lags into lobes. A lobe begins at -257, and a new
lobe begins at lag l when P(l) is greater than P(l - 1) and some earlier
lag l' of the current lobe had P(l') less than P(l' - 1). In other words, a
lobe rises, falls, and ends at the first rise after a fall. The side peak
P_side is the second largest of the lobe maxima, counting each lobe once.
It equals P_pk when two lobes share the largest value, and it is zero when
there is only one lobe.

Checks and fraction
-------------------

The following figures are computed from the scan.

==========  =================================================================
Figure      Definition
==========  =================================================================
D           floor(E_u / 2^18) floor(E_o / 2^18)
q           0 if D = 0, else min(65535, floor(2^16 P_pk / D))
K           2 P_pk - P(l_pk - 1) - P(l_pk + 1), never negative
kappa       0 if P_pk = 0, else min(65535, floor(2^16 K / P_pk))
Delta       P(l_pk + 1) - P(l_pk - 1)
f           0 if K = 0, else sign(Delta) floor((64 \|Delta\| + K) / (2K))
==========  =================================================================

q is the normalized peak in units of 2^-16 (1.0 for a noiseless, perfectly
correlated observation, at every R). kappa is the curvature of the peak in
units of 2^-16 of the peak. f is the parabola fraction in 1/64 sample (-32
to +32), from the vertex of the parabola through the peak and its two
neighbours. It is the starting point of the refinement below.

The checks are made in the order below against the limits ``ALIGN_QUALITY``,
``ALIGN_UNIQUE_RATIO`` and ``ALIGN_MIN_CURVATURE`` of the configuration
(Registers section), and the first that fails gives the reason. A failed
alignment reports the reason with ``fail`` and does not stream.

========  ===================  ==================================================
Order     Reason               Fails when
========  ===================  ==================================================
1         ``ALIGN_QUALITY``    q is below the limit ``ALIGN_QUALITY``
2         ``ALIGN_EDGE``       l_pk is -257 or +257
3         ``ALIGN_UNIQUE``     16 P_pk <= ``ALIGN_UNIQUE_RATIO`` P_side
4         ``ALIGN_CURVATURE``  kappa < ``ALIGN_MIN_CURVATURE``
========  ===================  ==================================================

The reason is coded on ``reason`` and in ``STATUS[6:4]`` as the table below
gives.

======  ===================
Code    Reason
======  ===================
0       ``ALIGN_OK``
1       ``ALIGN_QUALITY``
2       ``ALIGN_UNIQUE``
3       ``ALIGN_CURVATURE``
4       ``ALIGN_EDGE``
5       ``ALIGN_STOPPED``
======  ===================

``ALIGN_UNIQUE_RATIO`` is an unsigned 4.4 fixed-point power ratio. A tone or
other periodic input gives several lobes of nearly equal height and fails
the uniqueness check, and a flat correlation fails the curvature check. A
dead observation fails the quality check, but the supervisor stops a
capture with a silent observation by its power before it starts the
alignment. For signals narrower than about
50 MHz the main lobe at 1474.56 Msps is so flat that noise can split it,
and such signals may fail the uniqueness or curvature check.

Every division is made by a sequential restoring divider, so q, kappa and
f are exact to the definitions above.

Delay refinement
----------------

The parabola misses the delay of a wideband signal by up to a few 1/64
sample, because the correlation peak is not a parabola. After successful
checks the unit refines the estimate by balancing the interpolated
correlation one sample either side of it. The correlation of u with the
observation interpolated to a delay of d / 64 samples is the same
interpolation of the correlation sequence, so no capture word is read again.

Delays d are in 1/64 sample. For any d, with l = floor(d / 64) and
m = d - 64 l, the taps h_m(k) are those of the Farrow interpolator below at
the fraction m, and

.. math::

   A(d) = \mathrm{sat}_{24}\Big(\Big\lfloor \sum_{k=-3}^{4} h_m(k)\, C(l + k)
          \,/\, 2^{16} \Big\rfloor\Big), \qquad
   Q(d) = A_{re}(d)^2 + A_{im}(d)^2

per component, with C(l) zero beyond plus or minus 257. The balance at d is
the signed integer

.. math::

   e(d) = Q(d + 64) - Q(d - 64)

which is positive when the observation arrives later than d / 64 samples.
The refinement starts at d_0 = 64 l_pk + f and runs as follows.

1. When l_pk is below -252 or above +252 the refined delay is d_r = d_0 and
   no balance is evaluated, because the balance would read lags beyond the
   correlated range.
2. Otherwise the direction is s = sign(e(d_0)). When s is 0 the refined
   delay is d_r = d_0 and no step is made.
3. For n = 1 to 16 the unit evaluates e(d_n) at d_n = d_0 + n s, and stops at
   the first n at which s e(d_n) is 0 or less. It then takes d_r = d_n when
   s (e(d_(n-1)) + e(d_n)) is greater than 0, and d_r = d_(n-1) otherwise,
   so the delay whose balance has the smaller magnitude wins, and a tie
   keeps d_(n-1).
4. When s e(d_n) stays positive up to n = 16, d_r = d_16.

The refined fraction r = d_r - 64 l_pk lies between -48 and +48, and the
measured delay is l_pk + r / 64 samples. The refinement never fails an
alignment. It reads C(l) for l_pk - 5 to l_pk + 5 only, and at most 17
balances are evaluated.

Delay hold
----------

The stream does not use the refined delay d_r of each correlation
directly. It uses the applied delay d_a, which is held across captures and
moves toward new estimates by a programmed fraction. A predistorter that is
learning can take on part of the loop delay, and a delay measured afresh on
every capture would measure that part away, so the delay the learning sees
would drift from capture to capture.

The delay hold is released by reset, by every configuration apply, by a
correlation that fails for any reason, ``ALIGN_STOPPED`` included, and by a
correlation refused for its length, exactly as the phase hold below. A successful
correlation updates d_a from its d_r as the table below gives, with
s = ``ALIGN_DELAY_SHIFT`` (0 to 15) and D = d_r - d_a.

====================================  ======================================
Condition                             New d_a
====================================  ======================================
Hold released                         d_r, and the hold is set
Hold set, \|D\| greater than 64       d_r, and the phase hold is released
Hold set, \|D\| 64 or less, s = 0     d_r
Hold set, \|D\| 64 or less, s > 0     d_a + floor((D + 2^(s-1)) / 2^s)
====================================  ======================================

The new d_a is then clamped to -16448 to +16447, so the stream lag stays
within -257 to +256. A jump of more than one sample is taken as a new loop
delay. It sets d_a to the new estimate at once and releases the phase hold,
so the phase and the factor N of the same correlation are measured afresh
(below). After every update d_a is within 64 of d_r. With s = 0 the stream
follows every correlation, which suits adaptation. A held delay keeps the
alignment of the first capture after a release, and the apparent delay of a
PA changes as the predistorter linearizes it. With s of 8 or more a step
rounds to zero, so d_a keeps the first estimate until a jump or the next
release. The field is applied with the rest of the configuration, so a new
value always meets a released hold.

Two events can meet the update of d_a in one cycle. A ``stop`` pulse in the
cycle in which the checks of a correlation end wins, so the correlation
counts as stopped, d_a is not updated and both holds are released. A
configuration apply in the cycle of the update also wins, so both holds are
released after it and the next correlation acquires afresh. The same holds
for an apply at any earlier cycle of a running correlation (a manual pass
can meet one, the supervisor applies only between capture cycles). The
correlation makes its update with the holds as they were when it read them,
and both holds are released when it ends, so d_a and N keep that update and
the next correlation acquires afresh.

Farrow interpolator
-------------------

The interpolator of the stream works with the integer lag l_i = floor(d_a /
64) and the fraction m = d_a - 64 l_i (0 to 63) of the applied delay, so l_i
is between l_pk - 2 and l_pk + 1, and between -257 and +256. Its eight real
taps h(k), k = -3 to +4, are evaluated from the cubic coefficient table
A_d(k) as

.. math::

   T(k) = ((A_3(k)\, m + 64 A_2(k))\, m + 4096 A_1(k))\, m + 262144 A_0(k),
   \qquad h(k) = \lfloor (T(k) + 2^{17}) / 2^{18} \rfloor

so h is a signed integer with 16 fraction bits. The coefficients are given
in the table below.

=======  =======  =======  =======  =======  =======  =======  =======  =======
d        k = -3   k = -2   k = -1   k = 0    k = 1    k = 2    k = 3    k = 4
=======  =======  =======  =======  =======  =======  =======  =======  =======
0        12       -76      166      65408    -39      117      -62      10
1        -1418    10508    -47070   -10169   66045    -24000   7188     -1096
2        1736     -13786   69990    -109959  54083    1080     -3911    778
3        -319     3292     -22970   54681    -54681   22970    -3292    319
=======  =======  =======  =======  =======  =======  =======  =======  =======

The table is a least-squares fit, cubic in m / 64, to interpolators that are
optimal over the band below 0.2 of the sample rate. Its error is below
-57 dB across that band for every m.

Aligned stream
--------------

For n = 0 to B - 1 the stream delivers the tuple (u(n), y(n), z(n)) with

.. math::

   x(n) = \sum_{k=-3}^{4} h(k)\, o(n + 260 + l_i + k), \qquad
   w(n) = \mathrm{sat}_{18}(\lfloor (x(n) + 2^{15}) / 2^{16} \rfloor)

.. math::

   z(n) = \mathrm{sat}_{16}(\lfloor (w(n)\, N + 2^{14}) / 2^{15} \rfloor)

per component, where N is the applied complex normalization factor (18-bit
components, 15 fraction bits) described below. With l_i between -257 and
+256 the interpolator reads observation indices 0 to L - 9 only, so stale
observation data from an earlier capture is never read. Every tuple has
its ``observed`` flag high at R = 1.

The stream runs at up to one tuple per cycle through ``tdpd_aligned_if``.
``first`` marks the first tuple of the block and ``last`` the last. A tuple
is held with ``valid`` high until it is taken, and it is taken in the cycle
in which
every engine named by ``take_pachar`` and ``take_learn`` has its ready high.
The take flags depend on the pass, as the table below gives.

=================  ===============  ==============  ========================
Pass               ``take_pachar``  ``take_learn``  Sums
=================  ===============  ==============  ========================
``PASS_EVALUATE``  0                0               Updated
``PASS_CHAR``      1                0               Not updated
``PASS_LEARN``     1                1               Not updated
=================  ===============  ==============  ========================

In the evaluate pass no engine is named, so the block streams at one tuple
per cycle whenever the read port keeps up.

Decimated observation
---------------------

At R > 1 the observation samples alias, so they cannot be interpolated.
The correlation, the checks, the refinement, the delay hold and the phase
measurement run as above on the sequence o with its zeros, and the applied
delay d_a is used the other way round. The observation samples are kept at
their instants, and u and y are moved to those instants by two reference
interpolators with the taps of the Farrow interpolator above.

The reference interpolators work at the integer lag l_r and the fraction
m_r of the delay -m / 64, where l_i and m are those of the applied delay as
above. For m = 0, l_r and m_r are both 0. Otherwise l_r = -1 and
m_r = 64 - m. The taps h_r(k), k = -3 to +4, are evaluated at m_r with the
table and the rounding of the Farrow interpolator.

For t = 0 to B - 1 the stream delivers the tuple of the full-rate index
n = t + 4, so the block starts at index 4 and ends at index B + 3 =
L - 525. The tuple holds u and y moved by the reference interpolators,

.. math::

   x_u(n) = \sum_{k=-3}^{4} h_r(k)\, u(n + l_r + k), \qquad
   \hat u(n) = \mathrm{sat}_{16}(\lfloor (x_u(n) + 2^{15}) / 2^{16} \rfloor)

per component, and \hat y(n) formed from y in the same way. \hat u(n) is u
at the instant n - m / 64, which is the instant of the observation index
i = n + 260 + l_i. When i is an observed position n_0 + jR, the tuple's
``observed`` flag is high and

.. math::

   z(n) = \mathrm{sat}_{16}(\lfloor (o_j\, N + 2^{14}) / 2^{15} \rfloor)

per component, where o_j is the 16-bit ADC sample j. Otherwise the flag is
low and z(n) is zero. B is a multiple of 16 at every capture length, so
exactly B / R tuples of a block are observed.

The interpolators read u and y at indices 0 to L - 521 and the stream reads
the observation at the full-rate indices 7 to L - 9. Both ranges lie inside
the data written in the capture, which covers the full-rate indices from
n_0 (0 or less) to at least L - R + 1, so no tap and no observation of an
earlier capture is read. The correlation reads the full-rate indices 3 to
W + 516, which lie inside the same range.

Because o is zero between its observed positions, the interpolated
correlation A(d) of the refinement is the correlation of the observation
samples with u moved by the reference interpolator to the delay d / 64, so
the refinement balances the same quantity as at R = 1.

Evaluate sums
-------------

The evaluate pass forms the sums below over the tuples of the block whose
``observed`` flag is high, exactly and unsigned. In them u(n) is the u of
the tuple, which is \hat u(n) at R > 1. At R = 1 the sums run over every
tuple, n = 0 to B - 1.

================  ======  ===================================
Port              Width   Sum
================  ======  ===================================
``err_energy``    48      sum of \|u(n) - z(n)\|^2
``ref_energy``    48      sum of \|u(n)\|^2
``obs_energy``    48      sum of \|z(n)\|^2
================  ======  ===================================

It also forms the cross sum S = sum of z(n) u*(n) over the same tuples,
exactly and signed, and the residual complex gain g = S / ``ref_energy`` as
two signed 16-bit components with 14 fraction bits. Each component is
sign(S) min(32767, floor(2^14 \|S\| / ``ref_energy``)), and it is zero when
``ref_energy`` is zero. The system NMSE is ``err_energy`` / ``ref_energy``,
and the supervisor forms it.

Normalization and phase
-----------------------

The programmed factor norm (``ALIGN_NORM_RE`` and ``ALIGN_NORM_IM``) maps
the target linear gain, as seen through the observation path, to unity. Its
magnitude is used as programmed. Its phase is replaced on chip by the
conjugate of the measured phase of the observation against u, so that a
wrong programmed phase cannot rotate the learning target and fade the
transmitter.

At every successful correlation the unit measures the residual phase phi of
the observation, after the programmed factor, against u, at the refined
delay of that correlation. It forms the interpolated correlation and its
product with the programmed factor,

.. math::

   c_s = A(d_r), \qquad
   v = c_s \cdot \mathrm{norm}

and phi = arg(v) by the vectoring CORDIC below. The applied factor N is
recomputed from phi only when the phase hold is released. The hold is
released by reset, by every configuration apply, by a
correlation that fails for any reason, ``ALIGN_STOPPED`` included, by a
correlation refused for its length and by a delay jump of the delay hold. An apply that meets a running correlation
takes effect when the correlation ends, as the section "Delay hold" gives.
A successful correlation with the hold released computes

.. math::

   s = \lfloor (\mathrm{norm} \cdot 79594 + 2^{16}) / 2^{17} \rfloor

per component, rotates (16 s_re, 16 s_im) by -phi with the rotating CORDIC
to (X, Y), sets N = (sat_18(floor((X + 8) / 16)), sat_18(floor((Y + 8) /
16))), and sets the hold. Later correlations keep N while the hold is set,
and they still report their own phi. The stream passes of a capture always
use the N of its correlation. N is zero after reset.

Both CORDIC modes run 18 iterations, i = 0 to 17, with the arctangent table
T_i = round(2^20 atan(2^-i) / (2 pi)):

  131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81,
  41, 20, 10, 5, 3, 1

Angles are in units of 2^-20 turn. Shifts (>>) are arithmetic, and no
intermediate value is truncated.

In vectoring mode the input is (x, y) = (v_re, v_im) and the angle a
starts at 0. If x is negative, (x, y) becomes (-x, -y) and a becomes 2^19.
In each iteration, if y is 0 or more, (x, y, a) becomes
(x + (y >> i), y - (x >> i), a + T_i), and otherwise
(x - (y >> i), y + (x >> i), a - T_i). phi is a mod 2^20.

In rotating mode the input is (x, y) = (16 s_re, 16 s_im) and the angle r
is (-phi) mod 2^20 taken as a signed value in -2^19 to 2^19 - 1. If r is
above 2^18, (x, y) becomes (-x, -y) and r becomes r - 2^19. If r is below
-2^18, (x, y) becomes (-x, -y) and r becomes r + 2^19. In each iteration,
if r is 0 or more, (x, y, r) becomes (x - (y >> i), y + (x >> i), r - T_i),
and otherwise (x + (y >> i), y - (x >> i), r + T_i). The result is
(X, Y) = (x, y).

The constant 79594 is round(2^17 / K) for the CORDIC gain
K = 1.6467602581.

Control interface
-----------------

The supervisor drives the unit through ``tdpd_alignctl_if``. A ``start``
pulse is accepted only while ``busy`` is low. ``busy`` rises in the next
cycle and stays high until the cycle of ``done``. ``done`` is a one-cycle
pulse, once per accepted start, and ``fail`` and ``reason`` are valid with
it and held until the next start.

==================  ===========================================================
Pass at ``start``   Action
==================  ===========================================================
``PASS_EVALUATE``   Correlation over the capture of length ``cap_length``,
                    with the capture unit's ``decimation`` and
                    ``obs_first``, checks, then on success the evaluate
                    stream
``PASS_CHAR``       Stream of the block of the last successful correlation
``PASS_LEARN``      Stream of the block of the last successful correlation
==================  ===========================================================

For an evaluate pass ``done`` follows the last tuple and the final sums, or
follows the checks when they fail. ``err_energy``, ``ref_energy``,
``obs_energy`` and ``block_length`` (B) are valid with ``done`` of a
successful evaluate pass and are held until the next evaluate pass ends. A
stream pass started when the last correlation failed, or before any
correlation, ends at once with ``fail`` and the reason of that correlation
(``ALIGN_QUALITY`` when there was none). A ``stop`` pulse while ``busy`` is
high ends the pass within 64 cycles with ``fail`` and ``ALIGN_STOPPED``. A
stopped stream ends without ``last``, and the engines discard it. A tuple
held in the cycle of the stop pulse stays on the stream, unchanged, in the
next cycle, in which the stopped engines take nothing, and ``valid`` falls
in the cycle after that. The tuple is withdrawn without being taken. A
capture read request of the stopped pass that the capture unit has not yet
taken is withdrawn in the same way, and its word is never read.

A manual pass can also be started through the register window while
``busy`` is low. It runs as an evaluate pass over the capture of the length
held in ``LENGTH``, with the capture unit's ``decimation`` and
``obs_first``. It updates the results and the status register, and it
leaves ``done`` on ``tdpd_alignctl_if`` low. Firmware should start it only
while adaptation is stopped.

A start bit of ``CONTROL`` is taken on the first edge after the edge that
samples the setup phase of its write. It is ignored when ``busy`` is high at
that edge, or when the supervisor's ``start`` is accepted on the same edge.
An ignored start completes without ``pslverr`` and changes no result, status
bit or event, and the running pass goes on. Software therefore reads
``busy`` low in ``STATUS`` before a manual start, and bit 16 of ``STATUS``
tells it whether the pass that runs is its own. A write with both bits of
``CONTROL`` set starts a pass when ``busy`` is low and stops the running
pass when it is high.

Capture reads
-------------

The unit reads the capture through ``tdpd_caprd_if``. Every request is one
128-bit word of four consecutive samples (sample 4w + i in lane i of word
w) of one buffer. Up to 24 requests are outstanding, and responses return
in request order. The requests of each buffer are issued in increasing word
order, and the three buffers are interleaved in round-robin order among
those whose receive queue has space. No request addresses a word at or
beyond L / 4. The words read at R = 1 are listed in the table below.

==============  ========  ===========================================================
Phase           Buffer    Words
==============  ========  ===========================================================
Pass p          u         0 to W/4 - 1
Pass p          o         floor((3 + 32p) / 4) to floor(min(W + 33 + 32p, W + 516) / 4)
Stream          u, y      0 to B/4 - 1
Stream          o         floor((257 + l_i) / 4) to floor((B + 263 + l_i) / 4)
==============  ========  ===========================================================

At R > 1 the u words of a pass are the same. The stream reads the u and y
words 0 to B/4 + 1. For the observation, a range a to b of full-rate
indices is read as the words floor(j_a / 4) to floor(j_b / 4), with
j_a = ceil((a - n_0) / R) and j_b = floor((b - n_0) / R), the first and
last ADC sample in the range. The ranges are 3 + 32p to
min(W + 33 + 32p, W + 516) for pass p and 264 + l_i to B + 263 + l_i for
the stream. No observation request addresses a word at or beyond
L / (4R) + 1.

With W = 4096 and a read port that accepts every request, a correlation with
its checks, the refinement, the phase measurement and the tap evaluation
ends within 80,000 cycles of ``start``, and a stream of B tuples takes B
plus about 40 cycles. The correlation needs one accepted read every two
cycles, so APB reads of the capture buffers share the port with it. An APB
read that wins a buffer when a correlation pass issues its first requests
delays that pass by one cycle, so APB reads can delay each of the 17 passes
by one cycle and a correlation by at most 17 cycles, and the bound of 80,000
cycles holds with them.

Registers
---------

The alignment window is at APB base 0x60000. Its registers are listed in the
table below. Writes to read-only registers are ignored, and an access to an
unlisted offset completes with ``pslverr``. Writes ignore ``pstrb``. LENGTH
reads 16384 after reset and every other register reads zero, because reset
clears every result, the holds and N. LAG, FRACTION, PEAK, SIDE, QUALITY,
CURVATURE, PHASE, WINDOW, CYCLES and PARABOLA are updated when the checks of
an evaluate pass end, whether they pass or fail. DELAY changes only with
d_a, so it keeps the last applied delay after a failure. STATUS[15:14]
is updated with LAG and shows the r of that correlation. BLOCK and the evaluate sums are
updated when its stream ends, and GAIN after them. NORM_RE and NORM_IM show
the applied factor N. All results hold until they are next
updated, so a stopped pass, a stream pass or a correlation refused for its
length changes none of them. After failed checks the figures that were not
formed read zero. These are kappa after an ``ALIGN_QUALITY``, ``ALIGN_EDGE``
or ``ALIGN_UNIQUE`` failure, and f, r and phi after every failure. Signed
values are sign-extended to 32 bits.

=======  ============  ======  =====================================================
Offset   Name          Access  Content
=======  ============  ======  =====================================================
0x000    CONTROL       WO      [0] start a manual pass, [1] stop the running pass
0x004    LENGTH        RW      [14:0] capture length L of a manual pass, reset 16384
0x008    STATUS        RO      [0] busy, [1] done since the last start, [2] fail,
                               [6:4] reason, [8] phase hold set, [9] block valid,
                               [10] delay hold set, [13:12] pass,
                               [15:14] r of the last correlation,
                               [16] last pass was manual
0x00C    LAG           RO      l_pk, signed
0x010    FRACTION      RO      r, signed
0x014    PEAK_LO       RO      P_pk [31:0]
0x018    PEAK_HI       RO      P_pk [47:32]
0x01C    SIDE_LO       RO      P_side [31:0]
0x020    SIDE_HI       RO      P_side [47:32]
0x024    QUALITY       RO      q
0x028    CURVATURE     RO      kappa
0x02C    GAIN          RO      [15:0] g_re, [31:16] g_im
0x030    PHASE         RO      [19:0] phi of the last correlation
0x034    NORM_RE       RO      N_re, signed
0x038    NORM_IM       RO      N_im, signed
0x03C    BLOCK         RO      B
0x040    WINDOW        RO      W
0x044    ERR_LO        RO      ``err_energy`` [31:0]
0x048    ERR_HI        RO      ``err_energy`` [47:32]
0x04C    REF_LO        RO      ``ref_energy`` [31:0]
0x050    REF_HI        RO      ``ref_energy`` [47:32]
0x054    OBS_LO        RO      ``obs_energy`` [31:0]
0x058    OBS_HI        RO      ``obs_energy`` [47:32]
0x05C    CYCLES        RO      Cycles from start to the end of the phase measurement
0x060    PARABOLA      RO      f, signed
0x064    DELAY         RO      d_a in 1/64 sample, signed
=======  ============  ======  =====================================================

The window raises two events for the interrupt logic: bit 0 pulses when any
pass ends and bit 1 pulses when a pass ends with ``fail``.
