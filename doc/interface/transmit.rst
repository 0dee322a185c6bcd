Transmit path
=============

Stream and gaps
---------------

The transmit pipeline advances on every cycle. The upstream may hold
``s_axis_tx_tvalid`` low, which in TDD operation marks transmitter-off time.
A cycle without a valid beat enters the pipeline as four zero samples. The
output ``m_axis_tx_tvalid`` is the accepted input ``tvalid`` delayed by the
fixed latency, and ``m_axis_tx_tdata`` is zero in every cycle in which
``m_axis_tx_tvalid`` is low. Because gap samples are zeros, the CFR filters
and the actuator memory see zeros across a gap, and the first valid output
groups after a gap contain the filter and memory tails of those zeros.

Latency
-------

A beat sampled on ``s_axis_tx`` at rising edge t appears on ``m_axis_tx`` so
that the downstream samples it at rising edge t + 94. The latency is 94
cycles in every mode, for every order, memory, cross-term, CFR, gain and
observation decimation setting, and across every bank swap and
configuration apply. The budget
below gives the depth of each section. It is exact, and the sections are in
the order listed.

==========================================  ======
Section                                     Cycles
==========================================  ======
Input register                              1
CFR stage A                                 33
CFR stage B                                 33
Hard clip                                   5
Actuator, with one group of look-ahead      19
Output gain and output register             3
Total                                       94
==========================================  ======

The samples entering the actuator are called u, and the samples leaving the
output gain are called y. Sample u(n) leaves as y(n) 22 cycles later. The
capture buffers store u and y with this offset removed, so index n refers to
one sample in both.
