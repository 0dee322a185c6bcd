Capture
=======

Function
--------

The capture unit records a block of L samples of three streams into three
buffers of 16,384 samples each: the actuator input u, the block output y and
the observation. It is armed by the supervisor or by firmware, waits until
the mean power of u over a window lies between two thresholds, and then
writes u and y at full rate and the observation at the rate of the
observation ADC. The buffers are read afterwards by the alignment unit
through the engine read port and by software through three APB windows.

Time is counted in rising edges of ``clk``. Edge 0 is the first rising edge
at which ``rst_n`` is sampled high, and the group of a stream sampled at edge
k holds the samples 4k to 4k + 3 of that stream, lane l being sample 4k + l.
The three streams are listed in the table below.

======  ===========================  ===============================================
Stream  Tap                          Relation to the ports
======  ===========================  ===============================================
u       Actuator input               Transmit input beat of edge k - 72 after CFR
y       Block output                 ``m_axis_tx`` as sampled downstream at edge k
obs     Observation input            The beat accepted on ``s_axis_obs`` at edge k
======  ===========================  ===============================================

A u group sampled at edge k leaves as the y group of edge k + 22. An
observation beat counts as valid only when ``s_axis_obs_tvalid`` and
``s_axis_obs_tready`` are both high. ``s_axis_obs_tready`` is high whenever
the block is out of reset, so the block never stalls the observation.

Configuration
-------------

The capture uses the configuration fields below (Registers section). Their
active values are copied when a capture is armed, so an apply during a
capture does not affect it.

===========================  ======  =====================================================
Field                        Symbol  Use
===========================  ======  =====================================================
``CAP_LENGTH_K``             K       L = 1024 K samples. 0 is taken as 1 and values above 16 as 16
``CAP_POWER_WINDOW_LOG2``    p       Window of 2^p samples. Values below 2 are taken as 2
``CAP_POWER_LOW``            P_lo    Lower trigger bound, inclusive
``CAP_POWER_HIGH``           P_hi    Upper trigger bound, inclusive
``CAP_LOOP_DELAY``           D       Coarse loop delay from u to the observation, in samples
``CAP_OVERRANGE``            T       Overrange threshold
``CAP_TIMEOUT``              T_out   Trigger timeout in cycles, 0 for none
``OBS_DECIMATION``           r       Observation decimation R = 2^r (Section "Decimated
                                     observation")
===========================  ======  =====================================================

Arming
------

A capture is armed by either of two sources.

* The supervisor raises ``arm`` on the capture control interface for one
  cycle. The arm is taken at the edge that samples it if the unit is idle and
  is ignored otherwise.
* Firmware writes one to ``CAP_CONTROL.ARM``. The write is taken only if the
  unit is idle, adaptation is stopped and the active ``SUP_MODE`` is frozen
  (0). Otherwise it completes with ``pslverr`` high and has no effect.

While adaptation runs, in any mode, the supervisor owns the capture unit and
its buffers, so a firmware arm never meets an arm, a capture or a pass of the
supervisor. A firmware capture that is still busy when adaptation starts is
left to end, and the supervisor arms its own capture once the unit is idle.
Its first capture then overwrites the buffers. The wait counts toward the
supervisor's capture bound, and a halt of the supervisor before the firmware
capture has ended stops it as it stops every busy unit (Supervisor section,
"Timeouts and the safe state").

The unit judges a write of ``CAP_CONTROL`` at edge k, the edge after the one
that samples the setup phase of the transfer and two edges before the
transfer completes, and a firmware arm that is taken is taken at that edge.
A read of ``SUP_STATUS`` is judged at the same edge of
its own transfer. Adaptation runs at edge k when the supervisor is out of
its stopped state in the cycle that edge k ends, which is exactly when a
read of ``SUP_STATUS`` judged at edge k returns ``RUNNING`` high. Let S be
the edge that completes the ``COMMAND`` write of a start or cold start that
is taken, and E the edge at which the supervisor next enters its stopped
state, after a stop command or when the rollback limit stops learning.
Adaptation runs at the edges S + 1 to E, and a firmware arm judged at one of
them is refused. Adaptation keeps running through a freeze, a trip and the frozen
idle state. Every edge at which the supervisor decides or issues an arm, and
every edge at which one of its passes reads the buffers, lies in this span.

In terms of transfers, a firmware arm written after the ``COMMAND`` write of
a taken start is refused until a read of ``SUP_STATUS`` has returned
``RUNNING`` low with no start written since. A firmware arm that completes
before the ``COMMAND`` write of the start is taken under the other two
conditions, and its capture is then the one left to end.

The edge at which the arm is taken is called a. The unit is busy from the
cycle after edge a until the capture ends. When it ends, the done signal is
high for one cycle, busy is already low in that cycle, and the result
(reason, length and overrange count) is valid from that cycle until the next
arm, which clears it to zero. A capture is stopped by ``stop`` on the
capture control interface or by writing one to ``CAP_CONTROL.STOP``. Both
act only while the unit is busy, and a stop write to an idle unit completes
without error.

Trigger
-------

The samples of u that follow edge a are divided into consecutive windows of
N = 2^p samples, that is N / 4 groups. Window j holds the u groups of the
edges a + 1 + jN/4 to a + (j + 1)N/4, so its last group is sampled at edge
e_j = a + (j + 1)N/4. The power of one sample is I^2 + Q^2 of its 16-bit
components, an exact unsigned integer, and the samples of a group that is
not valid count as zero. The mean power of a window is

.. math::

   P_j = \left\lfloor 2^{-p} \sum_{n \in \text{window } j} (I_n^2 + Q_n^2) \right\rfloor

which never exceeds 2^31. Windows are taken in order, and the first window
for which every rule below holds triggers the capture:

1. every u group of the window is valid,
2. P_lo <= P_j <= P_hi, compared as unsigned 32-bit integers, and
3. T_out is zero or e_j - a <= T_out.

The first window whose last edge has e_j - a > T_out (with T_out not zero)
is not evaluated, and the capture aborts with the timeout reason. The mean
power of the last evaluated window, whether it triggered or not, is shown
in ``CAP_WINDOW_POWER``. The last edge of the triggering window is called e.
The unit takes the trigger at edge e + 8. A stop that arrives after edge e
and is sampled at edge e + 8 or earlier wins over the trigger, so the capture
ends with ``CAP_STOPPED`` and ``CAP_STATUS.TRIGGERED`` clear.

Buffer contents
---------------

Let W = L / 4, the number of 128-bit words written to each buffer. After the
trigger the buffers receive the following samples, for n = 0 to L - 1.

============  ==============================================================
Buffer        Sample at index n
============  ==============================================================
u             u sample 4 (e + 72) + n, so u(0) is lane 0 of the group of edge e + 72
y             y sample 4 (e + 94) + n, which is u(n) after the block
observation   observation sample 4 (e + 72) + D - 260 + n
============  ==============================================================

Index n of the three buffers therefore refers to one sample of u, to the
output sample that u(n) produced, and to the observation sample D - 260
samples later than u(n). With D = 260 the observation at index n was sampled
in the same cycle as u(n). The 72 groups between the trigger window and u(0)
give the trigger its pipeline and let the observation start up to 260
samples ahead of u(0). Samples outside the written range keep their earlier
values. ``CAP_START_CYCLE`` holds e + 72, the edge of u(0), as a 32-bit
count that wraps. At R > 1 the observation buffer is filled as Section
"Decimated observation" gives.

Every buffer is 4,096 words of 128 bits, and word w holds the samples
4w to 4w + 3 with sample 4w + l in bits [32l + 31:32l]. Each sample holds
I in its low 16 bits and Q in its high 16 bits, as on the ports.

Completion and aborts
---------------------

A capture that writes all L samples of every buffer ends with reason
``CAP_OK`` and length L. Its done cycle is the cycle after edge
e + max(94, 9 + floor(D / 4)) + W + 1, and every buffer write has completed
by then.

A capture that meets one of the conditions below ends early with its reason,
length 0, overrange count 0, observation energy 0 and n_0 = 0. The buffers
then hold a mix of new and old samples. For a gap or a stop the done cycle is the cycle after the edge that
sampled the condition, and for a missing observation beat it comes at most
two cycles later than that. For a timeout it is the cycle after edge
e_j + 8 of the expired window. When conditions meet in one cycle, the reason
with the smallest code is reported.

====  ================  =============================================================
Code  Reason            Condition
====  ================  =============================================================
0     ``CAP_OK``        All samples written
1     ``CAP_GAP``       A u or y group to be written is not valid
2     ``CAP_OBS_MISS``  An observation beat that holds a sample to be written is not valid,
                        or at R > 1 a beat breaks the rules of "Decimated observation"
3     ``CAP_TIMEOUT``   No window triggered in time, as the Trigger section defines
4     ``CAP_STOPPED``   A stop arrived while busy
====  ================  =============================================================

Note that a transmit gap before edge e + 72 is not an abort, because no
u sample is written before that edge, but it prevents any window that holds
it from triggering.

Overrange count
---------------

An observation sample written at index n (0 to L - 1) is overranged when
\|I\| >= T or \|Q\| >= T, where \|I\| and \|Q\| are the magnitudes of the
16-bit components as unsigned 17-bit numbers (so -32768 has magnitude 32768)
and T is unsigned. Each overranged sample counts once. The count of a
complete capture is at most 16,384 and is reported with the result. A
threshold of 0 counts every sample.

Observation energy
------------------

The capture sums the power I^2 + Q^2 of every observation sample that it
writes, with the 16-bit components taken as signed integers, into the
observation energy E_obs. The sum is exact. It has at most 16,384 terms of
at most 2^31 each, so it fits 46 bits. E_obs of a complete capture is
reported with the result and read in ``CAP_OBS_ENERGY_LO`` and
``CAP_OBS_ENERGY_HI``. The supervisor compares it with the power floor
before it starts the alignment (Supervisor section, "Capture cycle").

Decimated observation
---------------------

The observation ADC can run at 1474.56/R Msps, with R = 2^r and r the value
of ``OBS_DECIMATION`` copied at the arm. At r = 0 the rules of the sections
above hold as written and n_0 is 0. At R = 2, 4 or 8 the ADC drives
``s_axis_obs`` as an isochronous stream, one valid beat every R cycles. A
beat holds four consecutive ADC samples, sample 0 the earliest, R full-rate
samples apart. ADC sample l of a beat accepted at edge k is taken as
observation sample 4k + lR of the full-rate numbering used above, so a beat
stands for the R cycles that begin at its edge.

Let s_0 = 4 (e + 72) + D - 260 be the observation sample that a capture at
R = 1 writes first, and k_0 = e + 7 + floor(D / 4) the edge of its beat.
The first beat of a capture at R > 1 is the earliest valid beat accepted at
the edges k_0 - R + 1 to k_0, and its edge is called k_1. A second valid
beat in that range is not due, and it aborts the capture as case 3 below
gives. A beat is then due at every edge k_1 + tR,
t = 1 to L / (4R). The capture writes the J = L / R + 4 ADC samples of the
first beat and the due beats, the last of which is accepted at edge
k_1 + L / 4. Beat t goes to word t of the observation
buffer, sample l in lane l, so ADC sample j of the capture is lane j mod 4
of word j div 4. Words from L / (4R) + 1 on keep their earlier contents.

Index n of the observation buffer at R = 1 holds the sample D - 260 samples
after u(n). In that index space, which is the one of u and y, ADC sample j
stands at the full-rate index n_0 + jR with

.. math::

   n_0 = 4 k_1 - s_0 = 4 (k_1 - k_0) - (D - 4 \lfloor D / 4 \rfloor)

so n_0 lies between -(4R - 1) and 0, and the observation starts at least
260 samples ahead of u(0), as at R = 1. The written samples cover the
full-rate indices n_0 to n_0 + (J - 1) R, which include every index from
0 to L - R + 1. The capture reports n_0 with its result (``obs_first`` and
``CAP_OBS_FIRST``). The overrange count and E_obs are taken over the J
written samples.

At R > 1 the capture aborts with ``CAP_OBS_MISS`` in each of the three
cases below.

1. No valid beat is accepted at the edges k_0 - R + 1 to k_0. The condition
   is sampled at edge k_0.
2. No valid beat is accepted at a due edge.
3. A valid beat is accepted at an edge between k_1 and k_1 + L / 4 that is
   not a due edge.

Valid beats before edge k_0 - R + 1 and after edge k_1 + L / 4 are not
checked. A link that delivers no beat therefore ends the capture at edge
k_0, and an ADC
that runs at a rate other than the one that ``OBS_DECIMATION`` gives makes
the capture abort rather than write a wrong block.

The done cycle of a ``CAP_OBS_MISS`` abort at R > 1 is the cycle after edge
k + 2, where k is edge k_0 in case 1 and the edge of the beat in cases 2
and 3. The trigger is decided at edge e + 8, so a beat of case 3 that is
accepted before edge e + 7 can only be seen then, and the capture ends in
the cycle after edge e + 9. A capture at R > 1 that writes every
sample ends in the cycle after edge max(e + 95 + W, k_1 + W + 4), with
W = L / 4, and every buffer write has completed by then.

Capture control interface
-------------------------

The supervisor side of the capture control interface carries the signals
below.

===================  ====  =====  ===========================================
Signal               Dir   Width  Function
===================  ====  =====  ===========================================
``arm``              in    1      Arm a capture (one-cycle pulse)
``stop``             in    1      Stop the capture
``running``          in    1      Adaptation runs, so firmware may not arm
``busy``             out   1      A capture is armed or in progress
``done``             out   1      One-cycle pulse at the end of every capture
``reason``           out   3      Result reason
``length``           out   15     Samples of u and y written, L or 0
``overrange_count``  out   16     Overranged observation samples
``energy``           out   46     Observation energy E_obs
``obs_first``        out   6      n_0, signed
``decimation``       out   2      r of the current or last capture
===================  ====  =====  ===========================================

The done pulse follows every capture, including manual ones, so the
supervisor must not arm while busy is high. The unit refuses a firmware arm
in every cycle in which ``running`` or ``arm`` is high. ``energy`` and ``obs_first``
belong to the result. ``decimation`` is the value of r copied
at the arm and holds until the next arm, and it is 0 after reset. The
alignment unit takes ``decimation`` and ``obs_first`` at the start of every
correlation.

Capture window
--------------

The capture control and status registers are at APB base 0xC0000. Reads of
the registers never fail, also during a capture. The registers are listed
below. Every register is zero after reset.

======  =======================  ======  ===============================================
Offset  Name                     Access  Function
======  =======================  ======  ===============================================
0x00    ``CAP_CONTROL``          WO      Bit 0 ``ARM``, bit 1 ``STOP``
0x04    ``CAP_STATUS``           RO      Busy, result and source
0x08    ``CAP_LENGTH``           RO      Result length, bits [14:0]
0x0C    ``CAP_OVERRANGE_COUNT``  RO      Result overrange count, bits [15:0]
0x10    ``CAP_WINDOW_POWER``     RO      Mean power of the last evaluated window
0x14    ``CAP_START_CYCLE``      RO      Edge of u(0) in the last triggered capture
0x18    ``CAP_OBS_ENERGY_LO``    RO      Result observation energy, bits [31:0]
0x1C    ``CAP_OBS_ENERGY_HI``    RO      Result observation energy, bits [45:32] in [13:0]
0x20    ``CAP_OBS_FIRST``        RO      Result n_0, signed, sign-extended to 32 bits
======  =======================  ======  ===============================================

``CAP_CONTROL`` acts on the bits of byte 0 only when ``pstrb[0]`` is set.
When ``STOP`` and ``ARM`` are both written as one, only the stop acts. A
write of ``ARM`` is taken or refused as Section "Arming" gives. The fields of
``CAP_STATUS`` are given below.

=======  ==============  ======================================================
Bits     Name            Function
=======  ==============  ======================================================
0        ``BUSY``        A capture is armed or in progress
1        ``TRIGGERED``   The current or last capture triggered
2        ``DONE``        The last capture has ended, cleared by the next arm
6:4      ``REASON``      Result reason
8        ``MANUAL``      The current or last capture was armed by firmware
11:10    ``DECIMATION``  r of the current or last capture
=======  ==============  ======================================================

A write to a read-only register or to an offset that the table does not list,
and a read of an unlisted offset, complete with ``pslverr`` high. The window
has two events, which set bits 0 and 1 of ``IRQ_STATUS3``.

=====  ==============  ==================================================
Event  Name            Set when
=====  ==============  ==================================================
0      ``CAP_DONE``    A capture ended with ``CAP_OK``
1      ``CAP_ABORT``   A capture ended with any other reason
=====  ==============  ==================================================

Buffer windows
--------------

The buffers are read over APB at the bases in the table below, one 32-bit
word per sample. The word at byte offset 4n holds sample n, I in bits [15:0]
and Q in bits [31:16]. At R > 1 the word at byte offset 4j of the
observation window holds ADC sample j of the capture.

=======  ===========  =======================
Base     Buffer       Samples
=======  ===========  =======================
0x90000  u            0 to 16,383
0xA0000  y            0 to 16,383
0xB0000  observation  0 to 16,383
=======  ===========  =======================

A read while the unit is busy completes with ``pslverr`` high and returns
zero. A write to a buffer window is always refused with ``pslverr`` high and
changes nothing. Other reads return the sample. A read that was accepted by
the unit before an arm completes normally.

Engine read port
----------------

The alignment unit reads whole words through a request port with
valid/ready and in-order responses. A request names the buffer (``BUF_U``,
``BUF_Y`` or ``BUF_OBS``) and the word index 0 to 4,095. A request accepted
at edge k (``req_valid`` and ``req_ready`` both high) is answered by
``rsp_valid`` and ``rsp_data`` sampled at edge k + 3, with word w in the
same layout as the buffer. One request can be accepted per cycle, so the
port reads at full rate when it is not contended. A request for buffer code
3 is accepted and returns zero.

``req_ready`` is low during reset, in the first cycle after reset, while the
unit is busy, and in a cycle in which an APB read of the requested buffer
wins the arbitration below.

Sharing the buffer port
-----------------------

Each buffer is one single-port RAM. While the unit is busy the port belongs
to the capture writes, and neither reader is served. Otherwise the engine
port and the buffer window share the port through a round-robin arbiter per
buffer. A pending APB read and an engine request for the same buffer in the
same cycle are resolved in favour of the one that was not granted last on
that buffer, so an APB read waits for at most one engine read and the engine
port waits for at most one APB read. After reset neither reader counts as
granted last, and the engine port wins the first tie on each buffer.
Requests for different buffers never wait for each other.

An uncontended APB read of a buffer is answered four cycles after the
request reaches the unit, and one cycle more when it waits for an engine
read. A read that reaches the unit in a busy cycle is answered with
``pslverr`` in the next cycle.

Reset
-----

Reset clears every register of the unit and ends a capture in progress
without a done pulse or an event. Reset does not clear the buffers, and
their contents are undefined after it. No buffer is read or written while
``rst_n`` is low.
The engine port refuses requests in the first cycle after reset, and an APB
request in that cycle is served normally.
