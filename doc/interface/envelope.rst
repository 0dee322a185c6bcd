Envelope-tracking supply output
===============================

Function
--------

The envelope unit drives the supply of the PA through an envelope-tracking
(ET) modulator. It sends the modulator a stream of supply codes on
``m_axis_env``, one code per transmit sample. Each code follows the
magnitude of the actuator input u, shaped by a programmable table, limited
in bandwidth by a programmable filter, placed in time against the RF
output to 1/64 sample, and clamped to a programmable floor and ceiling.
The envelope is taken from u and not from the actuator output, so the
supply is a fixed function of u and the predistorter learns the PA as it
runs on that supply. The samples of the transmit path are not changed.

With ET disabled the stream carries a programmable constant code with the
same timing (average power tracking). An output-power trip ramps the RF
gain down and leaves the supply codes as they are, which keeps the PA
safe.

Stream
------

``m_axis_env`` is an AXI4-Stream master of 64 bits with no ``tready``. A
beat carries four unsigned 16-bit codes, lane l in bits [16 l + 15:16 l],
lane 0 being the earliest sample. Code 0 asks for the lowest supply and
0xFFFF for the highest. The modulator scales codes to volts and must accept
a beat in every cycle in which ``m_axis_env_tvalid`` is high.

``m_axis_env_tvalid`` is registered. It is low after the first rising edge
at which ``rst_n`` is low and stays low while ``rst_n`` is low, as AXI4-Stream
requires. It is high in every cycle after the first rising edge at which
``rst_n`` is high, through transmit gaps as well, because a supply must be
driven at all times. While ``m_axis_env_tvalid`` is low, ``m_axis_env_tdata``
is 0xFFFF in every lane. A modulator should hold its last code or go to its
highest supply while ``tvalid`` is low. Both choices are safe for RF samples
that are still in the DAC transport when the block is reset.

Time is counted in rising edges of ``clk``. Edge 0 is the first rising edge
at which ``rst_n`` is sampled high. The beats loaded into the output register
at edges 0 to 47 carry 0xFFFF in every lane while the path fills. From the
beat loaded at edge 48 on, every beat carries the codes defined below.

Timing
------

Beats of ``m_axis_tx`` and ``m_axis_env`` are numbered by the cycle in which
they leave, whether ``m_axis_tx_tvalid`` is high or not. Group k of
``m_axis_env`` leaves in the same cycle as group k of ``m_axis_tx``, and lane l
of it is the code c(4k + l) of the RF sample y(4k + l). Both streams
therefore have the transmit latency of 94 cycles, in every mode and setting
and across every apply.

The path takes the samples v entering the hard clip (CFR section, "Hard
clip"), which are the actuator input u before the clip. Group g of v enters
the clip at the clip's input edge e(g), and the same group leaves as group g
of ``m_axis_tx`` 27 cycles later. Because a code can depend on samples up to
25 samples later than its own, a code of group k depends on groups of v up to
k + 7, which enter at e(k) + 7. The path from the clip input to the output
register is therefore 20 register stages long. The table below lists the
designed stages.

=========================================================  ======
Stage                                                      Cycles
=========================================================  ======
Squares of v and of the clip level                         1
Squared magnitude and clip                                 1
Normalization for the square root                          1
Square-root table read                                     1
Interpolation product                                      1
Root sum, denormalization and limit                        1
Shaping table read                                         1
Shaping product                                            1
Shaping sum                                                1
Folded pre-add of the filter                               1
Filter products                                            1
Filter adder tree and saturation                           3
Integer delay selection                                    1
Fractional products                                        1
Fractional sums and rounding                               2
Clamp                                                      1
Output register                                            1
Total                                                      20
=========================================================  ======

The path takes the samples of a beat that is not valid as zero, as the
clip output does, although a cancellation pulse may still reach such a beat
at the clip input. Before the first valid beat after reset and in every
transmit gap the path therefore sees zeros exactly as the transmit path
does, and the code
is the shaped envelope of zero, the table's value at zero filtered and
clamped. The codes of the first beats of a burst rise ahead of the RF burst
by the programmed lead.

Path
----

All quantities below are integers. floor() rounds toward minus infinity,
and every shift of a signed value is arithmetic. For the RF sample n the
path computes the code c(n) in the steps below.

**Magnitude.** Let v(n) = (I, Q) and S(n) = I^2 + Q^2. When the hard clip is
enabled for the group of v(n), with level L as the clip uses it (CFR
section, "Hard clip", so L is at most 32767), S'(n) = min(S(n), L^2).
Otherwise S'(n) = S(n). The magnitude in units of 2^-18 is

  a(n) = min(R(S'(n)), 2^18)

where R is the square root below, with R(0) = 0. a = 2^18 stands for a
magnitude of one or more. It is reached only with the clip disabled or
with a level above the largest sample.

**Square root.** For S' > 0, let b be the bit index of the most significant
one of S' (0 to 31), e = (31 - b) >> 1 and N = S' << 2e, so N lies in
[2^30, 2^32). Let j = N >> 23 (128 to 511) and r = (N >> 11) mod 4096. The
table holds, for j from 128 to 512, Q[j] = round(2^20 sqrt(j / 512)),
rounded half up. Then

  W = Q[j] + floor((Q[j + 1] - Q[j]) r / 4096),  R(S') = W >> (1 + e).

R(S') is within two units of 8 sqrt(S'). The table is generated by
``rtl/env/gen_env_tables.py``.

**Shaping.** The applied bank B of the shaping table (see "Settings and
apply" for which bank a sample uses) holds 64 entries, each a value V_i
(unsigned 16 bits) and a slope D_i (signed 16 bits), where V_i is the code
at magnitude i / 64 and D_i the change of the code across the segment. For
a < 2^18 let i = a >> 12 and f = a mod 4096. For a = 2^18 let i = 63 and
f = 4096, which is the end of the last segment. The shaped envelope in units
of 1/16 code is

  h(n) = 16 V_i + floor(D_i f / 256).

**Filter.** The symmetric 15-tap filter has eight signed 18-bit coefficients
C_0 to C_7 with 16 fraction bits, C_0 at the centre. In units of 1/64 code,

  p(n) = C_0 h(n) + sum over t = 1 to 7 of C_t (h(n - t) + h(n + t)),
  F(n) = sat(floor(p(n) / 2^14)),

where sat() limits to the signed 24-bit range [-2^23, 2^23 - 1]. With
C_0 = 0x10000 and the other coefficients zero, the values after reset, the
filter passes h unchanged with the same timing. The filter's centre is part
of the fixed timing above and adds no delay.

**Delay.** The delay setting d (``ENV_DELAY``) is a signed number of 1/64
samples from -1024 to 3072. A positive d makes the supply follow the RF
output later, a negative d makes it lead by up to 16 samples. For the RF
sample n let P = 64 n - d, m = floor(P / 64) and phi = P mod 64. Then

  G(n) = sum over t = -1 to 2 of w_t(phi) F(m + t),

with the fractional weights w_t(phi), signed 18 bits with 16 fraction bits,
taken from a constant table. The table holds the cubic Lagrange weights
through the nodes -1, 0, 1 and 2 at mu = phi / 64,

  w\_-1 = -mu (mu - 1)(mu - 2) / 6,  w_0 = (mu + 1)(mu - 1)(mu - 2) / 2,
  w_1 = -(mu + 1) mu (mu - 2) / 2,  w_2 = (mu + 1) mu (mu - 1) / 6,

each scaled by 2^16 and rounded half up, after which w_0 is set to 2^16
minus the other three, so the four sum to 2^16 exactly. At phi = 0 the
weights are 0, 2^16, 0 and 0, and the delay is a whole number of samples.
The weights are looked up once, when the delay is applied. The table is
generated by ``rtl/env/gen_env_tables.py``.

**Output.** The rounded envelope in codes is

  x(n) = floor((G(n) + 2^21) / 2^22),

the only rounding of the path. With ET enabled (``ENV_ENABLE`` set) the
code is

  c(n) = min(max(x(n), FLOOR), CEILING),

so a ceiling below the floor wins. A code that differs from x(n) is clamped.
With ET disabled the code is ``ENV_CONST_CODE`` in every lane and nothing is
clamped.

For a table whose segments join (V_(i+1) = V_i + D_i) and whose slopes lie
within -4096 to 4096, the code stream stays within three codes of the same
path computed in exact arithmetic with the same table, filter coefficients
and fractional weights and with an exact square root. A steeper slope
multiplies the error of the square root, which is up to two units of a.

Settings and apply
------------------

``ENV_ENABLE``, ``ENV_CONST_CODE``, ``ENV_BANK``, ``ENV_DELAY``,
``ENV_FLOOR``, ``ENV_CEILING`` and ``ENV_FIR0`` to ``ENV_FIR7`` are mode
fields. They are written into shadow registers and take effect at the
configuration apply, like every other mode field (Registers section,
"Configuration apply"). A setting is taken for a group of v at its clip input
edge e(g), as the active value just before that edge.

* The shaped envelope h(n) uses the bank that ``ENV_BANK`` selects for the
  group of v(n).
* The filter coefficients, the delay and its weights, ``ENV_ENABLE``,
  ``ENV_CONST_CODE``, ``ENV_FLOOR`` and ``ENV_CEILING`` of output group k are
  those taken for group k + 7 of v. F(n) is formed once, with the filter
  coefficients of the output group that holds sample n, and G(n) takes each
  F(m + t) as it was formed.
* The clip enable and level are those that the clip uses for the same group.

At an apply, the groups of v that enter from the apply edge on are therefore
shaped with the new bank, and the output groups from 7 groups before them on
are filtered, delayed and clamped with the new settings. The filter and
delay histories keep what they held, so after a change of the table or the
filter the codes move from the old to the new setting over the filter's
length, and after a change of the delay they jump by the change. The
sample timing of both streams does not change.

The settings of a group travel with it through the path, so the configuration
apply keeps at least 20 edges between two apply edges (Registers section,
"Configuration apply").

Shaping table window
--------------------

The shaping table is held in flops, two banks of 64 words. The envelope
window at APB base 0xD0000 holds them, with the word of bank b and entry i
at offset 0x100 b + 4 i, as the table below gives.

=============  ====================  ======  ==============================
Offset         Name                  Access  Function
=============  ====================  ======  ==============================
0x000 + 4 i    ``ENV_TABLE0[i]``     RW      Bank 0, entry i (0 to 63)
0x100 + 4 i    ``ENV_TABLE1[i]``     RW      Bank 1, entry i (0 to 63)
=============  ====================  ======  ==============================

Every word holds V_i in bits [15:0] and D_i in bits [31:16]. After reset both
banks hold the linear shape V_i = 1024 i and D_i = 1024, which maps the
magnitude 1 to code 65536 and so gives the ceiling. A write changes only the
bytes whose ``pstrb`` bit is set. A read returns the word at any time.
Every other word of the window completes with ``pslverr`` high, and the
window defines no events.

A bank is writable only while it is neither the applied bank (active
``ENV_BANK``), nor the bank selected in the shadow ``ENV_BANK``, nor a bank
that an apply edge D replaced, at edges D to D + 20. Reset ends that
protection. A write to a bank that
is not writable completes with ``pslverr`` high and changes nothing. The
unit takes a transfer of its window at the edge that ends the first cycle of
its access phase (one edge later for a transfer whose setup phase falls in
the first cycle after reset, as the Registers section gives), and the
transfer completes with two wait states. A write takes effect at that edge
and is judged on the active and shadow values just before it. A write whose
edge is an apply edge is therefore judged on the bank that is applied up to
that edge and on the shadow select, both of which it may not change. The
rule keeps every bank that drives the supply, that an apply is about to put
on air, or that groups still in the path use, unchanged, so no code is ever
computed from a half-written table.

To change the shape, software writes the bank that is not in use, selects
it in the shadow ``ENV_BANK`` and requests an apply.

Clamped codes
-------------

A cycle in which at least one code of the output beat is clamped counts
once in the statistics unit's clamped-code counter (Statistics section,
"Counters"). The clamp line is high in the cycle in which the clamped beat is
on ``m_axis_env``, so the counter takes the beat loaded at edge e at edge
e + 1. The beats loaded at edges 0 to 47 and the beats with ET
disabled count nothing.
