Estimation engines
==================

Two engines estimate from the aligned stream. The PA characterization engine
fits a model of the PA to the captured actuator output and the observation,
and the predistorter learning engine uses that model to update the
predistorter. The learning engine is not built in this release, and its
window (APB base 0x50000) answers every access with ``pslverr``.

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

with P_pa from 1 to 13 (``cfg.eng.pa_order``) and M_pa from 0 to 7
(``cfg.eng.pa_memory``). Coefficient h_pm is held in slot s = 13 m + p, so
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

where A is exact (it stays below 2^50 in magnitude). It then updates every
enabled slot with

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
(``err_energy`` and ``ref_energy``). Each term is at most 2^33, so both sums
are exact for blocks of up to 16384 samples. Longer blocks wrap modulo
2^48. The PA-model NMSE is E_err / E_ref. Note that e(n) is the error of the
model before the update of sample n, as the LMS forms it.

Model state
~~~~~~~~~~~

After reset, and after a ``reset_model`` pulse, every W_pm and h_pm is zero.
The step exponents k_pm are 12 after reset and are changed only through the
register window. At every accepted start the working and
rounded coefficients of the slots that are disabled in the applied
configuration are cleared, so that a slot enabled by a later apply starts
from zero. The exported model ``hmodel.h`` holds h_pm in slot 13 m + p for
every enabled slot and zero for every disabled slot. It changes only when a
coefficient is updated, cleared or written.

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

===============  ==========  ====  =====  ==================================================
Offset           Name        Type  Reset  Content
===============  ==========  ====  =====  ==================================================
0x0000           STATUS      R     0      [0] busy, [1] saturated, [2] block done since
                                          the last start
0x0004           TUPLES      R     0      Samples of the last completed block
0x0008           CYCLES      R     0      Cycles from start to ``done`` of the last
                                          completed block
0x0010           ERR_LO      R     0      E_err [31:0] of the last completed block
0x0014           ERR_HI      R     0      E_err [47:32]
0x0018           REF_LO      R     0      E_ref [31:0] of the last completed block
0x001C           REF_HI      R     0      E_ref [47:32]
0x1000 + 8 s     H_RE        RW    0      Re h of slot s (0 to 103), signed 18 bits
0x1004 + 8 s     H_IM        RW    0      Im h of slot s (0 to 103), signed 18 bits
0x2000 + 4 s     STEP        RW    12     [5:0] step exponent k of slot s (0 to 103)
===============  ==========  ====  =====  ==================================================

A read of H_RE or H_IM returns the component of ``hmodel.h`` at the time of
the read, so a disabled slot reads as zero. A write of H_RE or H_IM takes
bits [17:0] as the new h component and sets the working component to h
times 2^20. A write of STEP accepts values 3 to 34 in bits [5:0]. Any other
value is refused with ``pslverr`` and has no effect.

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
