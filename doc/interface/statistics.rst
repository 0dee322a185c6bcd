Statistics
==========

Function
--------

The statistics unit watches the transmit path and the observation input
without changing them. It
contains a continuous output power meter that raises the output-power trip,
a spectrum engine that transforms snapshots of a selectable tap with a
256-point windowed FFT and averages their power spectra into carrier and
out-of-band powers, a histogram of sample power relative to the mean power
for the complementary cumulative distribution (CCDF), and nine event
counters. Software reads the results in the statistics window at APB base
0x80000. The observation tap shows the PA output, so its out-of-band power
tells how well the predistorter works, while that of the transmit output
rises as the predistorter expands the spectrum.

Time is counted in rising edges of ``clk`` as in the Capture section. Edge 0
is the first rising edge at which ``rst_n`` is sampled high, and the group of
a stream sampled at edge j holds four samples, lane l being sample 4j + l.
The unit samples the four taps below at every edge.

===  ================  ===============================================================
Tap  Name              Group sampled at edge j
===  ================  ===============================================================
0    Transmit input    The beat on ``s_axis_tx`` taken at edge j (valid when
                       ``s_axis_tx_tvalid`` and ``s_axis_tx_tready`` are both high)
1    CFR output        The actuator input u of edge j (the transmit input beat of
                       edge j - 72 after CFR)
2    Transmit output   ``m_axis_tx`` as sampled downstream at edge j
3    Observation       The beat on ``s_axis_obs`` taken at edge j (valid when
                       ``s_axis_obs_tvalid`` and ``s_axis_obs_tready`` are both high)
===  ================  ===============================================================

A group whose valid is low is taken as four zero samples wherever a tap is
read. For a sample with components I and Q (signed 16-bit integers) the
sample power is p = I^2 + Q^2, an exact unsigned integer below 2^31 + 1.

Configuration
-------------

The unit uses the configuration fields below from the active configuration
(Registers section), at the edges that the following sections give. The
number of averaged snapshots A is a register of the statistics window and is
not part of an apply.

============================  ======  ==============================================================
Field                         Symbol  Use
============================  ======  ==============================================================
``STAT_POWER_WINDOW_LOG2``    k       Meter window of 2^k samples. Values below 2 are taken as 2
``STAT_TRIP_LEVEL``           T       Trip level, compared with the meter's mean power
``STAT_FFT_TAP``              --      Spectrum tap, 0 to 3
``STAT_HIST_TAP``             --      Histogram tap, 0 to 3
``STAT_CARRIERS``             C       Number of carriers, 0 to 4
``STAT_CARRIER_BINc``         --      Bin range of carrier c: first bin f_c in bits 7:0, last bin
                                      l_c in bits 15:8
``OBS_DECIMATION``            r       Observation decimation R = 2^r, for tap 3 only
============================  ======  ==============================================================

Each field is sampled from its active register at the edge of its use, and
no earlier copy is held, so the applied value of a field is used at every
edge of use from D + 1 on, where D is the apply edge (Registers section,
"Configuration apply"). With the supervisor at the safe point and no CFR
peak to drain, D = X + 2 for an apply command whose APB transfer completes
at edge X. The first uses of an applied value are listed in the table below.

============================  =================================================================
Field                         First use of the applied value
============================  =================================================================
``STAT_POWER_WINDOW_LOG2``    The window that closes at the first edge j from D + 1 on with
                              j mod N equal to N - 1, N from the applied k. That window holds
                              every group since the last closing edge at or before edge D, and
                              both meters divide its sum by the applied 2^k
``STAT_TRIP_LEVEL``           The trip comparison at the first edge j + 4 from D + 1 on, that is,
                              the windows that close at edges j of D - 3 and later
``STAT_FFT_TAP``              The first snapshot whose start edge j0 is D + 1 or later
``STAT_HIST_TAP``             The groups sampled at edge D + 1 and later, in the histogram and
                              in the histogram tap meter
``STAT_CARRIERS``,            The first run whose last snapshot starts at an edge j0 of D + 1 or
``STAT_CARRIER_BINc``         later
``OBS_DECIMATION``            The first snapshot whose start edge j0 is D + 1 or later, and the
                              histogram tap meter's window that closes at the first closing
                              edge from D + 1 on
============================  =================================================================

Output power meter
------------------

The meter forms the mean sample power of the transmit output (tap 2) over
consecutive windows of N = 2^(k - 2) groups, that is 2^k samples, with
every edge contributing its group, valid or not. A window closes at every
edge j at which j mod N equals N - 1, with N taken from the value of k in
the active configuration at edge j. The window holds the groups of every
edge since the previous closing edge (or since edge 0), up to and including
edge j. Its sum Σ p is exact, and the mean power is

  P = min(floor(Σ p / 2^k), 2^32 - 1)

with k of edge j. An apply that changes k in mid-window therefore closes a
window that can be longer or shorter than 2^k samples. A window longer than
2^k samples can give a mean of 2^32 or more, which saturates. P is loaded into
``STAT_POWER`` at edge j + 3. The meter runs from edge 0 and cannot be
stopped.

A second meter of the same design, with the same k and the same closing
edges, measures the histogram tap, taking each group from the tap that
``STAT_HIST_TAP`` selects at the edge that samples it. Its mean is only used
as the histogram reference. When ``STAT_HIST_TAP`` is 3 and r is above 0 at
the closing edge j, only one edge in R carries a valid observation beat,
and the mean is instead

  P = min(floor(2^r Σ p / 2^k), 2^32 - 1)

which is the mean power per ADC sample. A window then holds exactly 2^k / R
ADC samples when k is r + 2 or more, and it can hold none below that.

Output-power trip
-----------------

The unit holds a trip flag, which drives ``trip`` toward the supervisor and
reads as ``STAT_STATUS.TRIP``. At edge j + 4 after a window closing at edge j,
the flag sets when P is greater than T, with T from the active configuration
at edge j + 4. With the reset value of T (0xFFFFFFFF) the trip never sets,
because P saturates at that value.

The flag clears at the edge that samples the supervisor's ``trip.clear``
pulse, which the supervisor raises for a clear trip command
(``COMMAND.CLEAR_TRIP``) that finds a trip active. A clear at the same edge
as a set clears the flag, and the next window that closes above T sets it
again. The flag therefore stays set while
the output gain ramps down and its power falls, and it rises again after a
clear when the power is still too high.

Each set of the flag raises the ``TRIP`` event of this window and adds one
to ``STAT_COUNT7``. The supervisor raises ``gain.ramp_down`` in the cycle
after the edge E at which the flag sets, so the output gain takes its first
step down at edge E + 2 (E = j + 4 for a window that closes at edge j). For
a clear trip command whose APB transfer completes at edge X, the
supervisor's ``trip.clear`` and ``gain.ramp_up`` are high in the following
cycle, so the flag clears and the gain takes its first step up at edge
X + 1. The supervisor takes a rising edge of the flag as the start of a
trip, as the Supervisor section describes. It ramps the output gain to
``ACT_GAIN_FLOOR`` (Actuator section, Output gain), stops adaptation and
freezes with ``FREEZE_TRIP``, marks ``SUP_STATUS.TRIPPED`` and raises its
own ``TRIP`` event. The clear trip command ramps the gain back to unity, and
adaptation resumes once the gain is at unity.

Spectrum
--------

The spectrum engine runs from the edge at which a start command
(``STAT_CONTROL.SPEC_START``) is taken until the edge at which a stop command
(``STAT_CONTROL.SPEC_STOP``) is taken. A snapshot starts at every edge j0 with
j0 mod 2048 equal to 0 at which the engine runs and no stop is taken, the
start edge itself excluded, so snapshots are taken every 2,048 cycles. A
snapshot holds the 256 samples x(n), n = 0 to 255, of the groups sampled at
edges j0 to j0 + 63 at the tap selected by ``STAT_FFT_TAP`` at edge j0,
sample n being lane n mod 4 of the group of edge j0 + n div 4.

A run is 2^A consecutive snapshots. A is ``STAT_FFT_AVERAGES`` at the start
edge of the run's first snapshot. When the last snapshot of a run has been
transformed, its results are published, and the next run starts with the
next snapshot. A start command while the engine runs has no effect. When one
write carries both commands, the stop acts first, so the write starts a new
run. A stop command ends the run at the edge at which it is taken. No
further snapshot starts, a snapshot in progress is discarded, and the
published results keep the values of the last complete run. A snapshot is in
progress at the edges j0 + 1 to j0 + 1,499. A run whose last snapshot has
passed edge j0 + 1,499 is still published, also when the stop is taken at
edge j0 + 1,500. The next start begins a new run.

Window
~~~~~~

Each sample is multiplied by a 4-term Blackman-Harris window, for I and Q
separately:

  v(n) = floor((x(n) W(n) + 2^13) / 2^14)

with the unsigned 16-bit window table

  W(n) = min(65535, floor(65536 w(n) + 1/2)),
  w(n) = 0.35875 - 0.48829 cos(2πn/256) + 0.14128 cos(4πn/256) - 0.01168 cos(6πn/256)

evaluated in double precision. v(n) is a signed 18-bit integer. The table is
generated by ``rtl/stat/gen_stat_tables.py``, which checks that no entry lies
within 10^-6 of a rounding tie.

Transform
~~~~~~~~~

The transform is a radix-2 decimation-in-frequency FFT of eight stages with a
division by two in every stage, so it computes X(k) = Σ v(n) e^(-2πi nk/256)
/ 256 with the rounding defined here. Let A_0(i) = v(i). Stage s, s = 0 to 7,
has the span h = 2^(7 - s) and maps A_s to A_(s+1). For every i from 0 to 255
whose bit of weight h is zero, with a = A_s(i), b = A_s(i + h) and the twiddle
index t = (i mod h) 2^s:

  A_(s+1)(i) = floor((a + b + 1) / 2)

  d = a - b

  A_(s+1)(i + h) = floor((d w_t + 2^16) / 2^17)

where w_t = c_t - i s_t is the twiddle with c_t = floor(65536 cos(2πt/256) +
1/2) and s_t = floor(65536 sin(2πt/256) + 1/2) for t = 0 to 127. The complex
product is formed exactly, its real part d_re c_t + d_im s_t and its imaginary
part d_im c_t - d_re s_t, and every division rounds each component
separately (half up). X(k) = A_8(r(k)), where r(k) reverses the eight bits of
k. Every A_s component lies within plus or minus 2^18, so no stage
saturates. Bin k stands for the frequency k 1474.56 MHz / 256 for k below 128
and (k - 256) 1474.56 MHz / 256 from 128 up, bin 0 being DC.

Power spectrum and results
~~~~~~~~~~~~~~~~~~~~~~~~~~

The bin power of a snapshot is P(k) = X_re(k)^2 + X_im(k)^2, exact. Over the
2^A snapshots of a run the engine sums P(k) per bin exactly into S_sum(k),
and publishes the bin result

  S(k) = min(floor(S_sum(k) / 2^A), 2^32 - 1).

A bin belongs to carrier c (c below C) when (k - f_c) mod 256 is at most
(l_c - f_c) mod 256, so a range may wrap through bin 255 to bin 0, and a range
with l_c equal to f_c - 1 (mod 256) holds every bin. The carrier power is the
sum of S(k) over the bins of carrier c, and the out-of-band power is the sum
of S(k) over the bins that belong to no carrier c below C. Overlapping ranges
count a bin in each carrier that holds it. With C equal to 0 every bin is out
of band. Each sum is exact and below 2^40. C and the ranges are taken from the
active configuration at the start edge of the run's last snapshot. Carriers
from C up read as zero.

Timing
~~~~~~

The engine is a pipeline. It writes each group of a snapshot into the
snapshot buffer as it arrives, runs the first stage from that buffer with the
window at one butterfly per cycle, runs stages 1 to 6 between two
ping-pong buffers at one butterfly per cycle, and runs stage 7 together with
the power accumulation at one butterfly every three cycles. The schedule is
fixed. The groups are written at edges j0 + 1 to j0 + 64, the first stage
reads the buffer from edge j0 + 65, stage s (1 to 6) from edge j0 + 203 +
136 (s - 1), and stage 7 from edge j0 + 1,019, and the last bin sum of the
snapshot is written at edge j0 + 1,411. One snapshot therefore takes 1,411
cycles from its start edge (1,348 after its last group), well inside the
1,500 cycles before the result pass, so the engine is always idle when the
next snapshot starts. For the last snapshot of
a run, the bin results, carrier powers, out-of-band power and
``STAT_SPECTRUM_COUNT`` are published together at edge j0 + 1,700 exactly,
and the ``SPECTRUM`` event is raised.

Observation tap at R > 1
~~~~~~~~~~~~~~~~~~~~~~~~

When the snapshot's tap is 3 and r is above 0 at its start edge j0, the
snapshot takes only valid beats of the observation input, so that it holds
256 consecutive samples of the ADC stream (Capture section, "Decimated
observation"). Its samples come from the first 64 valid beats at the edges
j0 to j0 + 64R - 1, sample n being lane n mod 4 of the valid beat n div 4.
Samples of beats that do not arrive in that span are zero. The isochronous
stream of the ADC delivers exactly 64 beats in the span. Each beat is
written into the snapshot buffer at the edge after the one that samples it.

Every later edge of the snapshot's schedule moves by delta = 64 (R - 1)
edges. The first stage reads the buffer from edge j0 + 65 + delta, stage s
(1 to 6) from edge j0 + 203 + 136 (s - 1) + delta and stage 7 from edge
j0 + 1,019 + delta, and the last bin sum is written at edge j0 + 1,411 +
delta. For the last snapshot of a run, the results are published at edge
j0 + 1,700 + delta, the bins are being replaced from edge j0 + 1,500 + delta,
and the snapshot is in progress at the edges j0 + 1 to j0 + 1,499 + delta.
At R = 8 the last bin sum is written at edge j0 + 1,859, so the engine is
still idle when the next snapshot starts. The publish of such a run falls
after the next snapshot start, and the run is still published with the
averages and carrier ranges that it took.

The spectrum is that of the ADC stream at 1474.56/R Msps and aliases the PA
output. Bin k stands for the frequency k 1474.56 MHz / (256 R) for k below
128 and (k - 256) 1474.56 MHz / (256 R) from 128 up, and the carrier ranges
of a tap-3 run are given in these bins. The histogram already counts only
the samples of valid groups, so at R > 1 it counts the ADC samples of the
observation tap, and its reference is the mean per ADC sample given in
"Output power meter". Taps 0 to 2 are the same at every R.

Histogram
---------

The histogram counts the samples of valid groups at the tap selected by
``STAT_HIST_TAP`` into 256 bins by their power relative to a reference R. The
tap is taken from the active configuration at the edge that samples the
group.

Level and bin
~~~~~~~~~~~~~

For an unsigned integer u greater than zero, let e be the bit index of its
most significant one, and m the 15 bits below that one, m = floor(u 2^(15 -
e)) mod 2^15 (bits shifted in from below are zero). The level of u is

  L(u) = 32 e + F(m),

where F(m) is the number of i from 1 to 31 for which m is at least K_i =
ceil(2^15 (2^(i/32) - 1)). L(u) approximates 32 log2(u), so one level step is
1/32 octave, or 0.094 dB of power. The table K_i is generated by
``rtl/stat/gen_stat_tables.py``.

A sample of power p falls into bin 0 when p is zero. Otherwise let
d = L(p) - L(R). The sample falls into bin 0 when d is negative, into bin
d + 1 when d is 0 to 253, and into bin 255 when d is 254 or more. Bin b
(1 to 255) therefore counts samples whose power is at least about
R 2^((b - 1)/32), and the CCDF at b - 1 level steps above the reference is
the sum of bins b to 255 over ``STAT_HIST_TOTAL``.

Every bin and ``STAT_HIST_TOTAL`` (the number of samples counted) is a
32-bit counter that stops at 2^32 - 1. The samples of a counted group sampled
at edge g are added to their bins and to ``STAT_HIST_TOTAL`` at edge g + 8.

In the stopped state software can preset the counts, to set up a test of
their limit. A write of ``STAT_HIST_TOTAL`` or of a bin sets it to the
written value. The bins and the total are counted on from there when the
histogram is started again.

Commands and reference
~~~~~~~~~~~~~~~~~~~~~~

The histogram is in one of the states below, read in ``STAT_STATUS``.

========  ===========================================================================
State     Behaviour
========  ===========================================================================
Stopped   Nothing is counted. Bins and the total can be read and preset
Waiting   Waiting for the reference. Nothing is counted
Counting  Every sample of a valid group is counted
Clearing  Every bin and the total are set to zero, for 256 cycles
========  ===========================================================================

A start command (``HIST_START``) taken at edge t in the stopped state enters
the waiting state. The reference is the mean power of the histogram tap meter
over the first window that closes at an edge j greater than t: R is that mean,
or 1 when it is zero. The state becomes counting at edge j, R is loaded into
``STAT_HIST_REFERENCE`` at edge j + 3, and the groups sampled at edges j + 1
and later are counted. A stop command (``HIST_STOP``) taken at edge s enters
the stopped state, and the groups sampled up to and including edge s are
counted. Bins and the total keep their counts across stop and start, so
several runs can be added up, each with its own reference.

A clear command (``HIST_CLEAR``) taken at edge c enters the clearing state
and discards every count, including those of groups sampled up to edge c.
``STAT_HIST_TOTAL`` reads zero from edge c on, and the state becomes stopped,
with every bin at zero, at edge c + 256. A start command taken while
clearing is held and takes effect at edge c + 256. A start command in the
waiting or counting state and a stop command in the stopped or clearing state
have no effect. When one write carries several commands, the clear acts
first, then the stop, then the start.

After reset the histogram clears itself. It is in the clearing state from
reset on and becomes stopped at edge 255.

Counters
--------

The nine counters below count the cycles in which their source is high.
Each is 32 bits wide and stops at 2^32 - 1. A counter samples its source at
every edge. Writing one to its bit of ``STAT_COUNTER_CLEAR`` sets it, at the
edge at which the write is taken, to the source value of that same edge (0 or
1), so no event is lost. A write of ``STAT_COUNTi`` presets the counter in the
same way, to the written value plus the source value of that edge, stopping
at 2^32 - 1, so a test can start a counter next to its limit.

=====  ===================  ==========================================================
Index  Name                 Source
=====  ===================  ==========================================================
0      ``ACT_SATURATED``    Actuator event ``SATURATED``: a cycle with at least one
                            saturated output sample
1      ``CFR_CLIPPED``      CFR event 0: a cycle with at least one clipped sample
2      ``CFR_DROPPED``      CFR event 3 or 4: a cycle in which either stage dropped a
                            peak
3      ``ENG_SATURATED``    Supervisor event ``SATURATED``: an engine pass saturated
4      ``COMMITS``          A learned set was committed (bank commit)
5      ``ROLLBACKS``        The supervisor issued a rollback
6      ``FREEZES``          Supervisor event ``FROZEN``
7      ``TRIPS``            The trip flag of this unit set
8      ``ENV_CLAMPED``      Cycles with a clamped supply code: a cycle in which at
                            least one code of the envelope output beat is clamped
                            (Envelope-tracking supply output, "Clamped codes")
=====  ===================  ==========================================================

The sources are the event lines that also set the windows' bits of
``IRQ_STATUS``, the bank commands of the supervisor and the clamp line of the
envelope unit, which sets no status bit. Each counter therefore counts
exactly the events that those sections define. The counters of the
actuator and the CFR count samples, and these count cycles.

Events
------

The window has the four events below. Each is high for the one cycle that
follows the edge at which its cause took place, and sets its bit in byte 0 of
``IRQ_STATUS2``. Events 4 to 7 are zero.

=====  ==================  ===============================================================
Event  Name                Cause
=====  ==================  ===============================================================
0      ``TRIP``            The trip flag set
1      ``SPECTRUM``        A run's results were published
2      ``HIST_COUNTING``   The histogram reference was loaded (edge j + 3)
3      ``COUNTER_FULL``    An event took a counter of ``STAT_COUNT0`` to ``STAT_COUNT8``
                           from 2^32 - 2 to 2^32 - 1 (a preset in the same edge gives the
                           value before the event)
=====  ==================  ===============================================================

Registers
---------

The window is at 0x80000. Its registers are listed in the table below by
offset in the window. Every other word completes with ``pslverr`` high, reads
returning zero and writes having no effect. A write to a read-only register
completes with ``pslverr`` high and has no effect. A read of a write-only
register returns zero. The fields of ``STAT_CONTROL`` and
``STAT_FFT_AVERAGES`` and bits 7:0 of ``STAT_COUNTER_CLEAR`` sit in byte 0,
and a write of them acts only when ``pstrb[0]`` is set. Bit 8 of
``STAT_COUNTER_CLEAR`` acts only when ``pstrb[1]`` is set. The counters, the histogram total
and the histogram bins are written as whole words, ignoring ``pstrb``.

=============  ===========================  ======  ======  ==================================================
Offset         Name                         Access  Reset   Function
=============  ===========================  ======  ======  ==================================================
0x000          ``STAT_STATUS``              RO      0x18    Trip flag and engine states
0x004          ``STAT_CONTROL``             WO      0       Spectrum and histogram commands
0x008          ``STAT_COUNTER_CLEAR``       WO      0       Bit i clears ``STAT_COUNTi``
0x00C          ``STAT_FFT_AVERAGES``        RW      4       A, snapshots per run 2^A, 0 to 8
0x010          ``STAT_POWER``               RO      0       Mean output power P of the last window
0x014          ``STAT_HIST_REFERENCE``      RO      0       Histogram reference R
0x018          ``STAT_HIST_TOTAL``          RW      0       Samples counted by the histogram
0x01C          ``STAT_SPECTRUM_COUNT``      RO      0       Runs published, wraps at 2^32
0x020          ``STAT_RESULT_HIGH``         RO      0       Bits 39:32 of the last result read
0x040 + 4c     ``STAT_CARRIER_POWERc``      RO      0       Carrier c power, bits 31:0, c = 0 to 3
0x050          ``STAT_OOB_POWER``           RO      0       Out-of-band power, bits 31:0
0x080 + 4i     ``STAT_COUNTi``              RW      0       Counter i, i = 0 to 8
0x400 + 4k     ``STAT_SPECTRUM``            RO      0       Bin result S(k), k = 0 to 255
0x800 + 4b     ``STAT_HIST``                RW      0       Histogram bin b, b = 0 to 255
=============  ===========================  ======  ======  ==================================================

``STAT_FFT_AVERAGES`` refuses a value above 8 with ``pslverr``. The fields of
``STAT_STATUS`` are listed below.

=====  ===================  ============================================================
Bits   Name                 Function
=====  ===================  ============================================================
0      ``TRIP``             The trip flag
1      ``SPEC_RUNNING``     The spectrum engine runs
2      ``SPEC_VALID``       A run has been published since reset
4:3    ``HIST_STATE``       0 stopped, 1 waiting, 2 counting, 3 clearing (3 after reset)
=====  ===================  ============================================================

The fields of ``STAT_CONTROL`` are listed below. Several may be set in one
write.

=====  ================  ============================================
Bit    Name              Function
=====  ================  ============================================
0      ``SPEC_START``    Start the spectrum engine
1      ``SPEC_STOP``     Stop the spectrum engine
2      ``HIST_START``    Start the histogram
3      ``HIST_STOP``     Stop the histogram
4      ``HIST_CLEAR``    Clear the histogram
=====  ================  ============================================

Access timing and collisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit takes a transfer at the edge that ends the first cycle of its access
phase (one edge later for a transfer whose setup phase falls in the first
cycle after reset, as the Registers section gives). A write or command acts
at that edge, and a register read returns the value held just before it. A
read and an update of one register at the same edge therefore return the
old value. Register reads complete with two wait states, except the bin
reads below.

The carrier and out-of-band powers are 40 bits wide. A read of
``STAT_CARRIER_POWERc`` or ``STAT_OOB_POWER`` returns bits 31:0 and loads
bits 39:32 of the same value into ``STAT_RESULT_HIGH`` at the same edge, so
the two reads form one value even when a publish falls between them.

A read of ``STAT_SPECTRUM`` takes the bin result of the last published run,
and zero before the first. From the start edge of a run's last snapshot plus
1,500 until the publish edge the bins are being replaced, and a read taken in
that interval waits, by up to 300 further wait states, and returns the new
result. A read outside that interval completes with three wait states.

In the stopped state a read or write of ``STAT_HIST`` or ``STAT_HIST_TOTAL``
waits until every counted group has been added, up to eight cycles after a
stop, so a read returns the counts of every counted group and a preset is
never overwritten by a late add. In any other state a read or write of
``STAT_HIST`` and a write of ``STAT_HIST_TOTAL`` complete with ``pslverr``
high, and a read of ``STAT_HIST_TOTAL`` returns the value held just before its
edge, which includes the groups sampled up to eight edges before it.

Reset
-----

Reset clears the meters, the trip flag, the counters, the results and every
register of the window to the values of the register table. The spectrum
engine is stopped, and no run is published, so bins read zero. The histogram
clears itself over the first 256 cycles after reset, as given above. A read
or write in the first cycle after reset is taken like any other.
