Ports, clock and reset
======================

Ports
-----

The block has one clock and flat ports. Every input is sampled and every
output is driven on the rising edge of ``clk``. The ports are listed in the
table below.

=====================  ====  =====  ==============================================
Port                   Dir   Width  Function
=====================  ====  =====  ==============================================
``clk``                in    1      Clock, 368.64 MHz
``rst_n``              in    1      Synchronous reset, active low
``s_axis_tx_tvalid``   in    1      Transmit input beat valid
``s_axis_tx_tready``   out   1      High whenever the block is out of reset
``s_axis_tx_tdata``    in    128    Four transmit samples
``m_axis_tx_tvalid``   out   1      Transmit output beat valid
``m_axis_tx_tdata``    out   128    Four predistorted samples, zero when not valid
``m_axis_env_tvalid``  out   1      Supply code beat valid, high whenever out of reset
``m_axis_env_tdata``   out   64     Four supply codes (Envelope-tracking supply output)
``s_axis_obs_tvalid``  in    1      Observation beat valid
``s_axis_obs_tready``  out   1      High whenever the block is out of reset
``s_axis_obs_tdata``   in    128    Four observation samples
``psel``               in    1      APB select
``penable``            in    1      APB enable
``pwrite``             in    1      APB write
``paddr``              in    20     APB byte address
``pwdata``             in    32     APB write data
``pstrb``              in    4      APB write byte strobes
``pprot``              in    3      APB protection, ignored
``prdata``             out   32     APB read data
``pready``             out   1      APB ready
``pslverr``            out   1      APB error
``irq``                out   1      Level interrupt
=====================  ====  =====  ==============================================

The transmit output has no ``tready``. The DAC transport is isochronous, so
the block never stalls its input and its output never waits.

Sample format
-------------

A beat carries four samples. Sample 0 is the earliest and occupies bits
[31:0]. Each sample holds I in its low 16 bits and Q in its high 16 bits, both
signed two's complement in Q1.15, so full scale is -1 to 1 - 2^-15. The
observation stream uses the same format. With a decimated observation
(Capture section, "Decimated observation") a valid observation beat comes
every R cycles and holds four consecutive ADC samples, R full-rate samples
apart, sample 0 the earliest.

Reset
-----

``rst_n`` is synchronous and active low, and it resets the only clock domain,
so it resets the whole block. ``s_axis_tx_tready``, ``s_axis_obs_tready``
and ``pready`` are gated by ``rst_n`` itself, so they are low at every rising
edge at which ``rst_n`` is low and no port accepts a transfer in reset.
``m_axis_tx_tvalid``, ``m_axis_env_tvalid`` and ``irq`` are registered. They are low after the first
rising edge at which ``rst_n`` is low and stay low while it is low. One
rising edge with ``rst_n`` low is the shortest reset. It defines every
control output (``m_axis_tx_tvalid``, ``m_axis_env_tvalid``, both ``tready`` outputs, ``pready``,
``pslverr`` and ``irq``) from any starting state. On the first rising edge
with ``rst_n`` high the ready outputs are still low. They rise at the end of
that cycle, so the first beat or APB access phase that can be accepted is
sampled on the second rising edge after reset is released. A beat offered
in the first cycle after reset is not taken and is not transmitted. An APB
transfer whose setup phase falls in the first cycle after reset completes
normally, with ``pready`` rising one cycle later than usual.

An APB transfer that is in progress at a rising edge with ``rst_n`` low is
abandoned. It never completes, and it leaves no effect, also when its write
had reached its register before the reset, because reset clears every
register, bank and table that a transfer can change. The master must take
``psel`` low by the first cycle after reset and issue the transfer again
with a new setup phase.

After reset, every configuration register holds its reset value, both banks
hold the identity predistorter, bank 0 is active and is the last good bank,
the capture buffers' contents are undefined, and adaptation is stopped in
frozen mode. The transmit pipeline is empty, so ``m_axis_tx_tvalid`` stays
low until the first accepted beat has crossed the fixed latency.
``m_axis_env_tvalid`` rises in the first cycle after reset, and its codes are
0xFFFF until the envelope path has filled (Envelope-tracking supply output).
