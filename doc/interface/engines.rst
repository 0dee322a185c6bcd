Estimation engines
==================

Two engines estimate from the aligned stream. The PA characterization engine
fits a model of the PA to the captured actuator output and the observation,
and the predistorter learning engine uses that model to update the
predistorter. Both engines take every tuple of a block, so their histories,
pipelines and pass schedules are the same at every observation decimation
R. A tuple whose ``observed`` flag is low (Alignment section, "Decimated
observation") carries no observation, and both engines take its error as
zero. At R = 1 every tuple is observed.

PA characterization
-------------------

The PA characterization engine (``tdpd_pachar``) fits a memory polynomial of
order P_pa and memory M_pa to the tuples (y_c, z) of the aligned stream by
complex LMS, following the thesis "An FPGA Implementation of Adaptive
Linearization of Power Amplifiers" (Section 2.4.1). The model is kept across
blocks, so every block refines the model left by the one before. The engine
exports the rounded model to the learning engine and reports the model
error energy of every block, from which the supervisor forms the PA-model
NMSE.

Model and slots
~~~~~~~~~~~~~~~

The model predicts the observation from the actuator output as

.. math::

   \hat z(n) = \sum_{m=0}^{M_{pa}} \sum_{p=0}^{P_{pa}-1} h_{pm}\, \phi_{pm}(n),
   \qquad \phi_{pm}(n) = y_c(n-m)\, |y_c(n-m)|^p

with P_pa from 1 to 13 (``ENG_PA_ORDER``) and M_pa from 0 to 7
(``ENG_PA_MEMORY``). Coefficient h_pm is held in slot s = 13 m + p, so
the 104 slots match the a_kq slots 0 to 103 of the actuator with k = p and
q = m. A slot is enabled when p < P_pa and m <= M_pa. The engine uses the
applied configuration as it is at every moment, and the supervisor changes
it only while no block runs.

Sample n of a block is the n-th tuple that the engine takes after the start
of the block, counting from 0. y_c(n - m) is zero for n - m below 0, so the
memory of the model never reaches into an earlier block.

Number formats
~~~~~~~~~~~~~~

All arithmetic is on integers. floor() rounds toward minus infinity, sat_N()
clamps to the signed N-bit range, and a complex product is formed exactly as
(a + jb)(c + jd) = (ac - bd) + j(ad + bc). Samples y_c and z are the signed
16-bit integers of the port format (weight 2^-15). Rounding and saturation
apply to the real and imaginary components separately. The table below
lists the quantities of the engine.

==========  =====  ====================  ==============================================
Symbol      Bits   Weight of the LSB     Content
==========  =====  ====================  ==============================================
T_p         18     2^-17, unsigned       Power table row p of y_c, T_0 = 2^17
phi_pm      18     2^-17                 Basis value of slot 13 m + p
W_pm        38     2^(s_p - 35)          Working coefficient
h_pm        18     2^(s_p - 15)          Rounded coefficient (the exported model)
A           51     2^-32                 Model output accumulator
e           17     2^-15                 Model error
k_pm        6      none                  Step exponent, mu_pm = 2^-k_pm
==========  =====  ====================  ==============================================

The per-order exponent is s_p = floor(p / 2), as in the actuator, so h_pm
has the coefficient format of the Actuator section and the learning engine
can use the same exponents. W_pm holds the 18 bits of h_pm and 20 further
fraction bits.

Basis
~~~~~

T_p(n) is row p of the power table of the Actuator section ("Power table")
evaluated for the sample y_c(n), with T_0 = 2^17. The basis values are

.. math::

   \phi_{pm}(n) = \lfloor (y_c(n-m)\, T_p(n-m) + 2^{14}) / 2^{15} \rfloor

per component. Because T_p is at most 2^17, phi_pm lies in -131072 to 131068
and needs no saturation. phi_0m is exactly 4 y_c(n - m).

Arithmetic per sample
~~~~~~~~~~~~~~~~~~~~~

For every sample n, with the coefficients as left by sample n - 1, the engine
forms the model output and the error

.. math::

   A(n) = \sum_{\mathrm{enabled}\ pm} h_{pm}\, \phi_{pm}(n)\, 2^{s_p}

.. math::

   e(n) = \mathrm{sat}_{17}(\lfloor (2^{17} z(n) - A(n) + 2^{16}) / 2^{17} \rfloor)

where A is exact (it stays below 2^50 in magnitude). When the ``observed``
flag of the tuple is low, e(n) is zero instead, so no coefficient changes
for that sample. The engine then updates every enabled slot with

.. math::

   G_{pm}(n) = e(n)\, \phi^*_{pm}(n), \qquad d_{pm} = k_{pm} + s_p - 3

.. math::

   \Delta_{pm} = \lfloor (G_{pm}(n) + \lfloor 2^{d_{pm}-1} \rfloor) / 2^{d_{pm}} \rfloor

.. math::

   W_{pm} \leftarrow \mathrm{sat}_{38}(W_{pm} + \Delta_{pm}), \qquad
   h_{pm} \leftarrow \mathrm{sat}_{18}(\lfloor (W_{pm} + 2^{19}) / 2^{20} \rfloor)

per component. G is exact (36 bits). For d_pm of 0 the rounding term is 0
and Delta is G. In real terms this is h <- h + mu e(n) phi*(n) with
mu = 2^-k_pm. Disabled slots are neither read nor updated. Sample n + 1 is
formed with every update of sample n.

A component of W_pm that is clamped by sat_38 is a saturation. The
saturation flag described below is raised, and adaptation goes on from the
clamped value.

Block sums
~~~~~~~~~~

Over the samples of a block the engine forms

.. math::

   E_{err} = \sum_n |e(n)|^2, \qquad E_{ref} = \sum_n |z(n)|^2

as unsigned integers with the LSB weight 2^-30, reported in 48 bits
(``err_energy`` and ``ref_energy``). A tuple that is not observed has e(n)
and z(n) at zero, so both sums run over the observed tuples only. Each term
is at most 2^33, so both sums are exact for blocks of up to 16384 samples. Longer blocks wrap modulo
2^48. The PA-model NMSE is E_err / E_ref. Note that e(n) is the error of the
model before the update of sample n, as the LMS forms it.

Model state
~~~~~~~~~~~

After reset, and after a ``reset_model`` pulse, every W_pm and h_pm is zero.
The step exponents k_pm are 12 after reset and are changed only through the
register window. At every accepted start the working and rounded
coefficients of the slots that are disabled in the applied configuration
are cleared, so that a slot enabled by a later apply starts from zero. A
slot that is disabled and enabled again by two applies with no accepted
start between them keeps its coefficients. The exported model ``hmodel.h`` holds h_pm in slot 13 m + p for
every enabled slot and zero for every disabled slot. It changes when a
coefficient is updated, cleared or written, and one edge after an apply
edge that changes the enabled slots.

Block control
~~~~~~~~~~~~~

The supervisor drives the engine through ``tdpd_engctl_if``. The signals are
listed in the table below.

=================  =========  ===============================================================
Signal             Direction  Function
=================  =========  ===============================================================
``start``          in         One-cycle pulse, begins a block. Ignored while ``busy`` is high
``stop``           in         One-cycle pulse, abandons the running block. Ignored while idle
``reset_model``    in         One-cycle pulse, clears the model. Ignored while ``busy`` is high
``busy``           out        High from the cycle after an accepted start until the block ends
``done``           out        One-cycle pulse after the update of the last sample of a block
``saturated``      out        A coefficient saturated in the current or last block
``err_energy``     out        E_err of the last completed block
``ref_energy``     out        E_ref of the last completed block
=================  =========  ===============================================================

A block begins with an accepted start. The engine then takes tuples from the
aligned stream until it has taken one with ``last`` high, processes them in
order, and pulses ``done`` in the cycle after the update of that last sample
has been written. ``busy`` is low in the cycle of ``done``, so a start may
arrive in that cycle. ``err_energy`` and ``ref_energy`` take the sums of the
block in the cycle of ``done`` and hold them until the next ``done``. Both
are zero after reset. ``first`` is not used, because the start of a block
clears the memory of the model.

A ``reset_model`` pulse while ``busy`` is low clears the model in the cycle
after the pulse. It may arrive together with ``start``, and the block then
begins from the cleared model. ``saturated`` is cleared by an accepted start
and is set in the cycle after the first saturation of the block. It stays
set until the next accepted start, so it is valid with ``done``.

A ``stop`` pulse while ``busy`` is high ends the block. No tuple is taken
after the cycle of the stop pulse. Every tuple that the engine has taken,
including one taken in the cycle of the stop pulse, is processed in full,
with its update, and ``busy`` falls once the last of them has been written,
at most 80 cycles after the pulse. A stopped block pulses no ``done`` and
leaves ``err_energy`` and ``ref_energy`` unchanged. A block whose stream
ends without ``last`` must be stopped in this way.

Aligned stream
~~~~~~~~~~~~~~

The engine takes a tuple in a cycle in which ``valid``, ``take_pachar`` and
``ready_pachar`` are high and, when ``take_learn`` is high, ``ready_learn`` is
high too. ``ready_pachar`` is low while the engine is idle,
after it has taken the tuple with ``last`` high, in the cycle after a stop
pulse, and while its input buffer is full. The buffer holds one tuple ahead
of the sample being processed, so the power table rows of sample n + 1 are
ready when sample n ends. While ``take_pachar`` is low the engine takes
nothing and ``ready_pachar`` has no meaning.

In a learning pass, which names both engines, the stream holds a tuple
until both readies are high, so both engines take it in the same cycle.

Throughput
~~~~~~~~~~

The engine evaluates and updates the model on an array of eight complex
multiply-accumulate lanes for the model output and eight for the update.
Both passes visit the active groups in descending order, and the model
output of sample n + 1 starts six cycles after the update of sample n, once
the first updated group has been written.
Slot s is handled by lane s mod 8, so the 104 slots form 13 groups of eight
(group g holds slots 8 g to 8 g + 7). A group that holds no enabled slot is
skipped. With G active groups a sample takes G + 16 cycles when the stream
keeps the input buffer full, so the sample period is 29 cycles at order 13
and memory 7 (G = 13) and 23 cycles at order 13 and memory 3 (G = 7). The
first sample of a block adds 11 cycles for the power table and the basis.

Registers
~~~~~~~~~

The PA characterization window is at APB base 0x40000. Its registers are
listed in the table below, with offsets inside the window. An access to an
unlisted offset, and a write to a read-only register, completes with
``pslverr`` and has no effect, and a read of an unlisted offset returns
zero. Writes ignore ``pstrb``. Signed values are sign-extended to 32 bits.

===============  ==========  ======  =====  ==================================================
Offset           Name        Access  Reset  Content
===============  ==========  ======  =====  ==================================================
0x0000           STATUS      RO      0      [0] busy, [1] saturated, [2] block done since
                                            the last start (a start in the cycle of
                                            ``done`` leaves it set)
0x0004           TUPLES      RO      0      Samples of the last completed block
0x0008           CYCLES      RO      0      Cycles from start to ``done`` of the last
                                            completed block
0x0010           ERR_LO      RO      0      E_err [31:0] of the last completed block
0x0014           ERR_HI      RO      0      E_err [47:32]
0x0018           REF_LO      RO      0      E_ref [31:0] of the last completed block
0x001C           REF_HI      RO      0      E_ref [47:32]
0x1000 + 8 s     H_RE        RW      0      Re h of slot s (0 to 103), signed 18 bits
0x1004 + 8 s     H_IM        RW      0      Im h of slot s (0 to 103), signed 18 bits
0x2000 + 4 s     STEP        RW      12     [5:0] step exponent k of slot s (0 to 103)
===============  ==========  ======  =====  ==================================================

A read of H_RE or H_IM returns the component of ``hmodel.h`` in the cycle
after ``req``, so a disabled slot reads as zero. ``hmodel.h`` is masked with
a copy of the slot enables registered one edge after the active
configuration, so in the cycle after an apply edge a slot that the apply
disables still shows its old value, to the learning engine and to a read of
H_RE or H_IM, and a slot that the apply enables still reads as zero. A write
of H_RE or H_IM takes bits [17:0] as the new h component and sets the
working component to h times 2^20. A write of STEP accepts values 3 to 34 in
bits [5:0]. Any other value is refused with ``pslverr`` and has no effect.

The window answers every request in the second cycle after ``req``. Writes
of H_RE, H_IM and STEP are allowed only while adaptation is stopped and no
block runs. A write is refused with ``pslverr`` and has no effect when, in
the cycle after ``req``, ``busy``, ``start``, ``reset_model`` or
``ctl.running`` is high. An allowed write takes effect on the edge at the end
of that cycle. Reads are allowed at all times. A read that meets a running
block returns the coefficient as it is in the cycle after ``req``, which may
lie between the updates of two samples, and the real and imaginary parts are
then read at different samples. The other registers of a running block show
the last completed block, apart from the busy and saturated bits.

The window raises two events for the interrupt logic. Bit 0 pulses with
``done``, and bit 1 pulses with the first saturation of a block, in the
cycle in which ``saturated`` rises.

Predistorter learning
---------------------

The predistorter learning engine (``tdpd_learn``) adapts the GMP coefficients
of the actuator by direct learning, following the thesis "An FPGA
Implementation of Adaptive Linearization of Power Amplifiers" (Section
2.4.2). It runs only in a learning pass, in lockstep with the PA
characterization engine. At the start of a block it loads working weights
from the active bank and takes a snapshot of the PA model ``hmodel.h``. For
every tuple (u, y_c, z) it recomputes the actuator output y_w with its
current weights, forms the error corrected by the PA model for the change
of the weights, and steps the weights along the gradient. At the end of the
block it writes the rounded weights into the shadow bank.

Function
~~~~~~~~

With w the weights, phi(u) the GMP basis of the Actuator section and h the
PA model snapshot, the engine forms for every sample n

.. math::

   y_w(n) = w^T \phi(u)(n), \qquad
   e(n) = u(n) - z(n) - \sum_{pm} h_{pm}
          \left[\phi_{pm}(y_w)(n) - \phi_{pm}(y_c)(n)\right]

so e is the observed error while w equals the set that produced y_c, and it
follows the model's prediction as w moves. At R > 1, u and y_c are the
moved samples of the aligned stream, and at the start of a block y_w
differs from y_c by the error of the reference interpolators on the
actuator's nonlinear function (Sub-Nyquist observation section,
"Interpolation error"). With v_j = (j + 2) \|y_w\|^j the gradient terms
are

.. math::

   A_r = h_{1r}\, y_w(n-r)\, \rho(n-r)
       + y_w(n-r)^2 \sum_{k \ge 2} h_{kr}\, v_{k-2}(n-r), \qquad
   B_r = \sum_k h^*_{kr}\, v_k(n-r)

.. math::

   \beta_r(n) = e^*(n) A_r + e(n) B_r, \qquad
   \varepsilon(m) = \sum_{r=0}^{M_{pa}} \beta_r(m + r)

with rho = y_w / \|y_w\| the unit phasor (zero at y_w = 0), and the update is
w <- w + mu (.) epsilon(m) phi*(u)(m), one step size mu = 2^-kappa per slot.
epsilon(m) is complete M_pa samples after m, and the update is applied a
fixed number of samples later still, given below, so that consecutive
samples overlap in the pipeline.

Slots, blocks and formats
~~~~~~~~~~~~~~~~~~~~~~~~~

The weights occupy the 160 slots of the Actuator section. A slot is enabled
by the applied actuator structure (``ACT_ORDER``, ``ACT_MEMORY``,
``ACT_LAG``, ``ACT_LEAD`` and ``ACT_CROSS_ORDER``) exactly as the actuator
uses it, and a PA model slot 13 m + p is enabled by ``ENG_PA_ORDER`` and
``ENG_PA_MEMORY`` as in the PA characterization engine. A disabled weight
slot contributes zero to y_w and is never updated. A disabled PA slot is
read as zero. The snapshot of h is taken at the accepted start and does not
follow the PA engine during the block.

Sample n of a block is the n-th tuple taken after the start, n = 0 to N - 1,
with N the number of tuples up to and including the one with ``last``. Inside
the block, u(i), y_c(i) and y_w(i) are zero for i below 0, and u(i) is zero
for i of N or more, so leading cross terms near the end of the block see
zeros.

All arithmetic is on integers, with floor(), sat_N() and the complex product
as defined for the PA characterization engine. rnd(x, b) is
floor((x + 2^(b-1)) / 2^b), applied to each component, and conj() negates
the imaginary part. T_k(x) is row k of the power table of the Actuator
section for the sample x, with T_0 = 2^17. s_k = floor(k / 2) is the
per-order exponent of both the weights and the PA model. The quantities of
the engine are listed in the table below.

============  =====  ==================  ===============================================
Symbol        Bits   Weight of the LSB   Content
============  =====  ==================  ===============================================
W_j           38     2^(s_k - 35)        Working weight of slot j
w_j           18     2^(s_k - 15)        Rounded weight, w_j = rnd(W_j, 20)
y_w           16     2^-15               Recomputed actuator output
G, S, B       exact  2^-32               Gains summed over orders
G', S', B'    24/26  2^-20               Rounded gains
D             exact  2^-35               PA model difference
e             17     2^-15               Corrected error
Q             18     2^-15               y_w squared
rho           18     2^-16               Unit phasor of y_w
R             18     2^-15               y_w times rho
A'            26     2^-20               Rounded A sum
beta, eps     exact  2^-35               Gradient terms and their regrouped sum
eps'          28     2^-24               Rounded eps
E_q           26     2^-24               eps' times conj(u(m - q)), rounded
kappa_j       6      none                Step exponent of slot j, mu_j = 2^-kappa_j
============  =====  ==================  ===============================================

W_j is kept within W_min = -2^37 and W_max = 2^37 - 2^19 - 1, so w_j always
fits 18 bits and needs no saturation.

Forward value
~~~~~~~~~~~~~

y_w(n) is formed as the actuator output Y(n) of the Actuator section
("Arithmetic"), for the input samples u and the coefficients w_j of the
enabled slots, with one difference. The rows T_k are the engines' 18-bit rows
of weight 2^-17 (B = 17 in "Power table"), so the gains G_q and C are exact
integers of weight 2^-32, and each of G_0 + C, G_1 to G_M is rounded half up
to a multiple of 2^12 and saturated to a signed 24-bit integer of weight
2^-20. The output rounding and saturation to 16 bits are those of the
actuator, and the output gain is not applied. Because the actuator uses
22-bit rows, y_w can differ from the transmitted Y(n) by one unit in the last
place.

Corrected error
~~~~~~~~~~~~~~~

For m = 0 to M_pa the engine forms the model gains of both outputs

.. math::

   G^w_m = \sum_{p} h_{pm}\, T_p(y_w(n-m))\, 2^{s_p}, \qquad
   G^c_m = \sum_{p} h_{pm}\, T_p(y_c(n-m))\, 2^{s_p}

(exact), rounds them to G' = sat_24(rnd(G, 12)), and forms

.. math::

   D(n) = \sum_{m=0}^{M_{pa}} y_w(n-m)\, G'^w_m - y_c(n-m)\, G'^c_m

.. math::

   e(n) = \mathrm{sat}_{17}(\mathrm{rnd}(2^{20}(u(n) - z(n)) - D(n), 20))

When the ``observed`` flag of the tuple is low, e(n) is zero instead, and
every beta_r(n) below is zero with it. y_w(n), D(n) and the per-sample terms
are formed for every tuple, because later samples use them. The update is
then the gradient of the squared error summed over the observed samples of
the block.

Per-sample terms
~~~~~~~~~~~~~~~~

For every y_w(t) the engine forms the square, the phasor and their product
as follows, with s = Re(y_w)^2 + Im(y_w)^2 as an unsigned 32-bit integer.

.. math::

   Q(t) = \mathrm{rnd}(y_w(t)^2, 15)

rho(t) is zero when s is zero. Otherwise the reciprocal square root of the
CFR section ("Reciprocal square root"), with B = 32, gives the root W_s and
the shift e_s, and

.. math::

   \rho(t) = \mathrm{sat}_{18}(\mathrm{rnd}(y_w(t)\, W_s\, 2^{e_s}, 16)), \qquad
   R(t) = \mathrm{sat}_{18}(\mathrm{rnd}(y_w(t)\, \rho(t), 16))

Q needs no saturation.

Gradient terms
~~~~~~~~~~~~~~

For r = 0 to M_pa, with t = n - r and T_k = T_k(y_w(t)), the engine forms
the two sums over the enabled PA slots

.. math::

   S_r = \sum_{k \ge 2} k\, h_{kr}\, T_{k-2}\, 2^{s_k}, \qquad
   B_r = \sum_{k \ge 0} (k + 2)\, h^*_{kr}\, T_k\, 2^{s_k}

exactly, rounds them to S'_r = sat_26(rnd(S_r, 12)) and
B'_r = sat_26(rnd(B_r, 12)), and forms

.. math::

   A_r = 2^5 h_{1r} R(t) + Q(t)\, S'_r, \qquad
   A'_r = \mathrm{sat}_{26}(\mathrm{rnd}(A_r, 15))

.. math::

   \beta_r(n) = e^*(n)\, A'_r + e(n)\, B'_r

Each h_kr keeps its own weight 2^(s_k) in S_r while it is paired with the
row of order k - 2, so both halves of beta carry the weights of the
thesis's update. beta is exact.

Update
~~~~~~

The regrouped sum eps(m) = sum over r of beta_r(m + r) takes the terms with
m + r of at most N - 1, so the last M_pa sums of a block are partial. The
engine rounds it and forms the eight memory terms

.. math::

   \varepsilon'(m) = \mathrm{sat}_{28}(\mathrm{rnd}(\varepsilon(m), 11)), \qquad
   E_q = \mathrm{sat}_{26}(\mathrm{rnd}(\varepsilon'(m)\,
   \mathrm{conj}(u(m-q)), 15)), \quad q = 0 \ldots 7

Every enabled slot j of order k is then updated with the row of its own
term: T_k(u(m - q)) with E_q for main slot a_kq, T_k(u(m - l)) with E_0 for
lagging cross slot b_kl, and T_k(u(m + l)) with E_0 for leading cross slot
c_kl. With d_j = kappa_j + s_k + 6,

.. math::

   G_j = E\, T, \qquad
   \Delta_j = \mathrm{rnd}(G_j, d_j), \qquad
   W_j \leftarrow \min(W_{max}, \max(W_{min}, W_j + \Delta_j))

per component. A component that is clamped is a saturation of the block.

Order of operations
~~~~~~~~~~~~~~~~~~~

The weights used for y_w(n) include exactly the updates eps(m) with
m <= n - M_pa - 5. In model form the block runs the loop below, for
i = 0 to N + M_pa + 3:

1. If i < N, form y_w(i) with the current w, then e(i) and beta_r(i).
2. With m = i - M_pa - 4, if 0 <= m < N, apply the update with eps(m).

So every eps(m) of the block is applied, and the final weights include all
N updates. The delay of four samples past completion lets the forward value
of later samples proceed while the error of earlier ones is formed.

Block sums
~~~~~~~~~~

Over the observed samples of the block the engine forms E_err = sum of
\|e(n)\|^2 and E_ref = sum of \|u(n)\|^2, unsigned with the LSB weight
2^-30 and 48 bits, exact for blocks of up to 16384 samples, and reports them as ``err_energy`` and ``ref_energy``
with ``done``. The ratio gives the NMSE of the corrected error.

Weight load and write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~

At an accepted start the engine keeps its working weights when all of the
following hold: it has a kept set, ``coef.learned`` is high, and w_j equals
slot j of ``coef.coef`` for all 160 slots. Otherwise it loads
W_j = 2^20 coef_j for every slot. A kept set exists after a write-back that
closed with no saturation and no refused beat, and it is cleared by reset,
by ``reset_model``, by every accepted start and by a stop. Because the keep
test compares every slot, a rollback or an APB write to the active bank
always leads to a fresh load.

After the update with eps(N - 1) the engine writes back. Without saturation
it raises ``open``, writes slots 0 to 159 in ascending order, one per cycle,
with value w_j, and pulses ``close`` in the cycle after the last beat, with
``open`` still high. ``open`` falls after the close. When the block
saturated, the engine instead raises ``open`` for one cycle with ``abort``
and no beat, so the shadow keeps its copy of the active set and the active
bank stays. ``done`` pulses in the cycle after the close or abort.

Block control
~~~~~~~~~~~~~

The engine follows the block control of the PA characterization engine,
with the differences below.

* ``saturated`` is cleared by an accepted start and is set in the cycle after
  the first clamped weight of the block. It stays set until the next accepted
  start. A saturated block still ends with ``done``.
* ``reset_model`` clears the kept set. The step exponents are not changed.
* A ``stop`` while ``busy`` is high abandons the block at once. No tuple is
  taken after the cycle of the pulse, work in flight is discarded, and no
  weight changes after the pulse. A write-back that is still writing beats
  is aborted in the cycle after the pulse, and one that closes in the cycle
  of the pulse stays closed. ``busy`` falls at most two cycles after the
  pulse, no ``done`` follows, and the sums keep their old values.

Aligned stream
~~~~~~~~~~~~~~

The engine takes a tuple in a cycle in which ``valid``, ``take_learn`` and
``ready_learn`` are high and, when ``take_pachar`` is high, ``ready_pachar``
is high too. ``ready_learn`` depends only on the engine's own state. It is
low while the engine is idle, after it has taken the tuple with ``last``
high, in the cycle after a stop pulse, and while its look-ahead is full. The
engine holds the samples up to n + 4 while sample n is formed, because the
leading cross terms read u(n + 4), and a buffer of four further tuples,
counted from the cycle they are taken.

Throughput
~~~~~~~~~~

A 16-lane complex multiply-accumulate array does all slot work. Slot j of a
pass is handled by lane j mod 16, so a pass visits groups of 16 slots and
skips a group that holds no enabled slot. Every lane forms two products of a
complex coefficient and a real row per cycle. Per sample the engine runs
three passes: the forward value of sample n together with the update of
eps(n - M_pa - 4), then the PA model difference of sample n - 2 (rows of
y_w and y_c side by side), then the S and B sums of sample n - 2. The
products of y_w with its square and phasor, of e with A' and B', and of eps'
with the samples have their own multipliers.

A new sample period starts only when the three passes of the previous
period have delivered their sums, the update terms of the period are ready
and the rows of y_w(n - 2) are stored. With the stream keeping up, the
measured sample period is 35.5 cycles at full size (order 13, memory 7,
four lagging and four leading cross terms of order 7, PA model of order 13
and memory 7) and 23.7 cycles at order 13 and memory 3 for both the
actuator and the PA model, without cross terms. The first periods of a
block are longer. A block of N samples takes N + M_pa + 8 sample periods,
counting the four periods that fill the look-ahead, and the write-back adds
162 cycles.

Registers
~~~~~~~~~

The learning window is at APB base 0x50000. Its registers are listed in the
table below, with offsets inside the window. Unlisted offsets, writes to
read-only registers and refused writes behave as in the PA characterization
window, and every request is answered in the second cycle after ``req``.

===============  ============  ======  =====  ================================================
Offset           Name          Access  Reset  Content
===============  ============  ======  =====  ================================================
0x0000           STATUS        RO      0      [0] busy, [1] saturated, [2] block done since
                                              the last start (a start in the cycle of
                                              ``done`` leaves it set), [3] kept set held,
                                              [4] a write-back beat of the last block was
                                              refused
0x0004           TUPLES        RO      0      Samples of the last completed block
0x0008           CYCLES        RO      0      Cycles from start to ``done`` of the last
                                              completed block
0x000C           PERIOD        RO      0      Longest sample period of the last completed
                                              block, in cycles, not counting the first
0x0010           ERR_LO        RO      0      E_err [31:0] of the last completed block
0x0014           ERR_HI        RO      0      E_err [47:32]
0x0018           REF_LO        RO      0      E_ref [31:0] of the last completed block
0x001C           REF_HI        RO      0      E_ref [47:32]
0x2000 + 4 j     STEP          RW      12     [5:0] step exponent kappa of slot j (0 to 159)
===============  ============  ======  =====  ================================================

A sample period starts when the forward pass of a sample issues its first
group. PERIOD is the longest distance between the starts of consecutive
periods of real samples (1 to N - 1) and is zero for a block of one sample.
A write of STEP accepts values 1 to 40 and refuses any other with
``pslverr``. STEP writes follow the rule of the PA characterization window:
they are refused while ``busy``, ``start``, ``reset_model`` or
``ctl.running`` is high in the cycle after ``req``.

The window raises three events. Bit 0 pulses with ``done``. Bit 1 pulses
with ``done`` of a block whose write-back was aborted for saturation, one
cycle after the abort. Bit 2 pulses once for every refused write-back beat,
in the cycle after ``refused``.
