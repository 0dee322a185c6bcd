=========================
Tamarisk-DPD verification
=========================

.. sectnum::

Top-level cases
===============

A top-level case is a folder made by the case generator
(``python3 dv/model/make_case.py CASE OUTDIR``, optionally with ``--seed N``)
and run by the SystemVerilog testbench with the plusarg ``+case=OUTDIR``.
Figures measured from the output dump are checked afterwards by
``python3 dv/model/check_case.py CASE OUTDIR``, which prints the figure and
exits with 0 on a pass and 1 on a failure. Case definitions live under
``dv/tests/cases/``. Case folders are written under ``build/`` and are never
committed.

Command file
------------

``OUTDIR/cmd.txt`` holds one command per line, executed in order. A ``#``
starts a comment. Addresses and data are hexadecimal, counts and cycles are
decimal. The commands are listed in the table below.

==========================  ====================================================
Command                     Action
==========================  ====================================================
``tx FILE``                 Start the transmit driver on ``FILE`` from the next
                            cycle. Each line is one cycle, ``V DATA`` with V the
                            ``tvalid`` bit and DATA 32 hexadecimal digits of
                            ``tdata[127:0]``. After the last line the driver
                            holds ``tvalid`` and ``tdata`` at zero. Cycle 0 of
                            the stream is the cycle driven by the first line.
``obs FILE``                The same for the observation stream.
``expect FILE``             Line i holds ``V DATA`` for the output sampled 94
                            cycles after transmit line i was sampled, or ``X``
                            for a cycle that is not compared. ``tdata`` is
                            compared where V is 1 and must be zero where V is 0.
``dump FILE``               Write the output per cycle, aligned as for
                            ``expect``, in the same format.
``at N``                    Wait until cycle N of the transmit stream.
``wait N``                  Wait N cycles.
``write ADDR DATA``         APB write that must complete without ``pslverr``.
``write_err ADDR DATA``     APB write that must complete with ``pslverr``.
``read ADDR DATA MASK``     APB read without ``pslverr`` and with
                            (``prdata`` & MASK) equal to DATA.
``read_err ADDR``           APB read that must complete with ``pslverr``.
``poll ADDR DATA MASK N``   Read until (``prdata`` & MASK) equals DATA, failing
                            after N cycles.
``irq V``                   Check that ``irq`` equals V.
``reset N``                 Drive ``rst_n`` low for N cycles, then high. The
                            stream drivers keep their file position.
``end``                     Wait until both stream files are exhausted and 100
                            further cycles have passed, then end the case.
==========================  ====================================================

A case passes when every check passed, every expected line was compared and
no assertion fired. The testbench has a cycle watchdog (plusarg
``+max_cycles=N``, default 2,000,000). It prints one line,
``CASE <name> PASS`` or ``CASE <name> FAIL <count>``, and a failing case ends
with ``$fatal`` so that the simulator exits with a non-zero status.

Testbench
=========

The top-level testbench ``tdpd_tb`` (``dv/tb/tdpd_tb.sv``) instantiates
``tdpd_top`` with its flat ports, a 368.64 MHz clock (1357 ps high, 1356 ps
low) and the synchronous reset. It runs one case folder, given by
``+case=DIR``, and builds from ``rtl/tdpd.f`` followed by
``dv/tb/tdpd_tb.f``. It reads no initial value of the design, so it also runs
from a random start state. Its files are listed in the table below.

=========================  ==========================================================
File                       Content
=========================  ==========================================================
``tdpd_tb_pkg.sv``         Constants, stream and expect file readers, transmit and
                           observation drivers, output scoreboard and dump, seeded
                           generator, failure count
``tdpd_tb_apb_if.sv``      APB4 bus between the master and the block
``tdpd_tb_apb_master.sv``  APB4 master with optional random idle cycles
``tdpd_tb_port_chk.sv``    Reset, ready and output valid checks at the ports
``tdpd_tb_apb_chk.sv``     APB4 protocol checks seen from the master
``tdpd_pa_model.sv``       PA models of the observation path
``tdpd_obs_path.sv``       Observation path
``tdpd_tb.sv``             Clock, reset, block, per-cycle drivers, watchdog and the
                           command interpreter
=========================  ==========================================================

Cycle timing
------------

The testbench numbers the rising edges of ``clk`` from 0. Every testbench
process acts just after an edge, reads the outputs as they were sampled on
that edge and changes inputs with nonblocking assignments, so a value driven
after edge k is sampled by the block at edge k + 1. Commands run one after
the other in one process, and each starts after the edge on which the
previous one returned. The stream drivers, the scoreboard and the checkers
run beside it on every edge, so APB commands run under stream traffic. The
timing of each command is given in the table below, for a command that
starts after edge k.

=========================  ==========================================================
Command                    Timing
=========================  ==========================================================
first command              Starts after edge 15. ``rst_n`` is sampled low at edges
                           0 to 15, so edge 16 is the first edge with ``rst_n``
                           high.
``tx`` and ``obs``         Line n is sampled at edge k + 2 + n. The files are read
                           in whole at the command and the command takes no time.
``expect`` and ``dump``    Line i belongs to the edge that samples transmit line
                           i + 94. Both must come before that edge for line 0.
``at N``                   Returns after edge k' + 1 + N, where k' is the edge of the
                           ``tx`` command, so the next APB setup phase is sampled
                           with transmit line N. Asking for a line that has passed
                           fails.
``wait N``                 Returns after edge k + N.
APB transfers              The setup phase is sampled at edge k + 1 and the first
                           access cycle at edge k + 2. The command returns after the
                           edge that samples ``pready`` high, so two transfers can
                           follow back to back.
``irq V``                  Compares ``irq`` as sampled at edge k.
``reset N``                ``rst_n`` is sampled low at edges k + 1 to k + N. The
                           command returns after edge k + N, so the next command is
                           in the first cycle after reset.
``end``                    Waits for edge E, 100 edges after the edge that samples
                           the last line of either stream (at least k + 100).
                           Output lines of the edges before E are compared and
                           dumped, and the case ends between edges.
=========================  ==========================================================

The stream drivers are isochronous. A line is driven in its cycle whatever
``tready`` is, so a line offered while ``rst_n`` is low or in the first cycle
after reset is not taken and is lost. ``tdata`` is driven as the file gives
it, also in lines whose V is 0. The observation input comes from the file
driver unless the observation path is enabled.

Added commands
--------------

The commands below extend the command file. They serve the static cases and
are not needed by the generated ones.

=============================  ======================================================
Command                        Action
=============================  ======================================================
``write_strb ADDR DATA STRB``  APB write with ``pstrb`` = STRB (one hexadecimal
                               digit) that must complete without ``pslverr``.
                               ``write`` and ``write_err`` use ``pstrb`` = 0xF.
``waits N``                    Check that the last APB transfer had N wait states,
                               that is N access cycles with ``pready`` low.
``reset_after C N``            Return at once, and in the background drive ``rst_n``
                               low from edge k + C + 1 to edge k + C + N.
``obspath KEY VALUE``          Set a key of the observation path (see Observation
                               path).
=============================  ======================================================

An APB transfer that samples ``rst_n`` low at one of its edges is dropped:
the master takes ``psel`` low, prints a note and does not check the outcome.
Its command returns after the first edge that samples ``rst_n`` high again.
Only ``reset_after`` can meet a transfer in this way. A read that ``poll``
issues ends the poll with a failure when it completes with ``pslverr``.

Checks
------

Besides the commands, the testbench checks the ports on every edge after
edge 0 in every case. The checks need no model and are listed in the table
below.

==========================================  =============================================
Condition                                   Check
==========================================  =============================================
Edge samples ``rst_n`` low                  ``s_axis_tx_tready``, ``s_axis_obs_tready``,
                                            ``pready``, ``m_axis_tx_tvalid`` and ``irq``
                                            are low
First edge that samples ``rst_n`` high      Both ``tready`` outputs and ``pready`` are low
Later edges                                 Both ``tready`` outputs are high, ``irq`` is
                                            known
Every edge                                  ``m_axis_tx_tvalid`` equals the transmit beat
                                            taken 94 edges earlier, unless an edge in
                                            between sampled ``rst_n`` low
Every edge                                  ``m_axis_tx_tdata`` is zero when
                                            ``m_axis_tx_tvalid`` is low and known when it
                                            is high
Every edge                                  ``pready`` is high only in an access phase,
                                            ``pslverr`` only on the edge that completes a
                                            transfer
Completing edge                             ``pslverr`` is known, and so is ``prdata`` of
                                            a read
Every edge                                  ``paddr``, ``pwrite``, ``pstrb`` and
                                            ``pwdata`` are held through a transfer, and
                                            every access phase follows a setup phase
==========================================  =============================================

A ``read_err`` also checks that ``prdata`` is zero. A transfer that gets no
``pready`` within the APB time-out ends the case at once. Every failed check
counts one in the failure count and prints a line, up to 20 lines, so that a
failure does not stop the run before the summary line. A broken command
line or file, a missing ``end`` and the watchdog end the case at once as a
failure.

Plusargs
--------

The plusargs of the testbench are listed in the table below. The
observation path reads its own (``+obspath_KEY=VALUE``).

=====================  ===========  ===================================================
Plusarg                Default      Meaning
=====================  ===========  ===================================================
``+case=DIR``          none         Case folder. Its last path element names the case.
``+max_cycles=N``      2,000,000    Watchdog in edges
``+apb_timeout=N``     100,000      Wait states after which a transfer counts as hung
``+apb_idle=N``        0            Up to N random idle cycles before each APB transfer
``+seed=N``            1            Seed of the idle cycles (xorshift32, the same in
                                    every simulator)
=====================  ===========  ===================================================

Cases with random idle cycles must not check ``waits`` or rely on a read
that follows a command back to back.

Static cases
------------

The static cases need no model and are committed as folders under
``dv/tests/cases/``, each with its ``cmd.txt`` and small data files. They
follow the Ports and Registers sections and the register tables of the unit
sections, and are listed in the table below.

======================  ==============================================================
Case                    Checks
======================  ==============================================================
``reg_reset_values``    Identification, command, status, interrupt, shadow and active
                        configuration, bank and supervisor status after reset, and a
                        first transfer one wait state late
``reg_config_rw``       Every shadow register at its limits, out-of-range writes
                        refused with the old value kept, byte strobes and partial
                        writes, writes to read-only registers refused, active values
                        unchanged without an apply
``reg_access_errors``   Unmapped windows and words, unaligned addresses, read data
                        zero, no effect on neighbouring registers, the access-error
                        status bit
``irq_status_enable``   Status without enable, irq timing on enable, clear and
                        disable, write one to clear with and without strobes,
                        ``IRQ_PENDING``, refused start and cold start in byte 3 of
                        ``IRQ_STATUS1``, stop and clear trip without effect
``apply_pending``       Pending bit in the cycle after the command, copy to the
                        active registers, apply-done event, identity swap on a
                        structure change, empty apply, apply without structure
                        change
``bank_window``         Identity banks, refused write to the active bank with its
                        flag and event, 18-bit sign extension, ``pstrb`` ignored,
                        firmware swap, copy
``reset_first_access``  Reads, writes and errors with their setup phase in the first
                        cycle after resets of 1 to 4 cycles, one wait state late
``reset_traffic``       Resets by command and in the background under stream and APB
                        traffic, transfers cut in their setup phase and in their wait
                        states, beats offered in reset and in the first cycle after
                        it never transmitted, gap beats with random data
======================  ==============================================================

The stream of ``reset_traffic`` carries zero beats, so the output is zero and
only its valid pattern is predicted. The beats offered in reset and in the
first cycle after it carry random data, which would show at the output if
they were taken.

Capture and alignment
=====================

The capture and alignment cases drive the block at its reset configuration,
in which the CFR stages, the hard clip and the output gain are transparent
and both banks hold the identity set. The actuator input u and the block
output y then both equal the gap-zeroed transmit input, so the expected
buffer contents follow from the stimulus alone. The reference model is
``dv/model/tdpd_model/obs.py`` (observation path, PA models and capture
unit) and ``dv/model/tdpd_model/align.py`` (correlation, checks, Farrow
interpolator, CORDIC, normalization and evaluate sums). Both follow the
Capture and Alignment sections of the interface specification bit for bit.
The cases are built by ``dv/model/tdpd_model/obscase.py`` and defined in
``dv/tests/cases/capture_cases.py`` and ``dv/tests/cases/align_cases.py``.

Observation path
----------------

The observation path model ``tdpd_obs_path`` (``dv/tb/tdpd_obs_path.sv``)
stands for the PA, the coupler and the observation ADC. It takes the block
output every cycle and drives the observation input every cycle. Each output
sample passes, in order, through an optional PA (``dv/tb/tdpd_pa_model.sv``),
an integer and fractional delay, a complex gain, additive white Gaussian
noise and a 14-bit ADC that rounds half up, clamps at full scale and leaves
the two low bits of the 16-bit sample at zero. Its ports are listed in the
table below.

================  ====  =====  ====================================================
Port              Dir   Width  Function
================  ====  =====  ====================================================
``clk``           in    1      Clock
``rst_n``         in    1      While low, the output beat is invalid and zero
``tx_tvalid``     in    1      ``m_axis_tx_tvalid`` of the block
``tx_tdata``      in    128    ``m_axis_tx_tdata`` of the block
``obs_tvalid``    out   1      To ``s_axis_obs_tvalid``
``obs_tdata``     out   128    To ``s_axis_obs_tdata``
``active``        out   1      The path drives the observation input
================  ====  =====  ====================================================

The delay is counted in samples from the block output to the observation
input. A block output sample taken downstream at edge k in lane l is seen in
the observation sample 4k + l + d, where d is 4 ``delay_cycles`` +
``delay_samples`` + ``fraction``. The integer part must be at least 4 (one
cycle), and at least 19 when the fraction is not zero, because the
interpolator is a 32-tap Kaiser-windowed sinc (beta 8) centred on the
fractional position. The loop delay from u to the observation is therefore
d + 88 samples, and a case that programs ``CAP_LOOP_DELAY`` to D sees the
residual lag d + 88 - D.

The settings are listed in the table below. Each can be given at time zero
as the plusarg ``+obspath_KEY=VALUE`` or changed at run time through the
function ``set_param(KEY, VALUE)`` of the instance. Values are real numbers.

=================  =========  =======================================================
Key                Default    Meaning
=================  =========  =======================================================
``enable``         0          1 selects the path as the observation source
``pa``             0          0 pass-through, 1 arctangent PA, 2 Wiener-Hammerstein PA
``pa_drive``       1          Linear scale of the PA input
``pa_gain``        1          Linear gain of the PA output, for a drifting PA
``pa_phase``       0          Phase of the PA output in degrees, for a drifting PA
``delay_cycles``   0          Delay in cycles
``delay_samples``  4          Delay in samples
``fraction``       0          Fractional delay in samples
``gain``           1          Linear gain of the coupler and receiver
``phase``          0          Phase of the coupler and receiver in degrees
``noise_dbfs``     off        Noise power in dB relative to a full-scale complex sample
``snr``            off        Noise set as ``signal_dbfs`` - ``snr``, used before ``noise_dbfs``
``signal_dbfs``    -15        Nominal observation power for ``snr``
``adc_bits``       14         ADC resolution
``dead``           0          1 observation zero with tvalid high, 2 tvalid low
``valid_mode``     0          0 tvalid always high, 1 tvalid follows the delayed block tvalid
``drop``           0          Number of coming cycles with tvalid low (missing beats)
``seed``           1          Restarts the noise generator
``clear``          -          Clears the PA filter state
=================  =========  =======================================================

The arctangent PA is the memoryless model of the thesis (Section 3.1) with
its gamma and zeta values, and its output is divided by the ideal gain 10
to return to the digital range. The Wiener-Hammerstein PA puts the input
section H(z) = (1/1.5)(1 + 0.25 z^-2)/(1 + 0.4 z^-1) of the requirements and
the thesis's output section G(z) = (1/0.52)(1 - 0.1 z^-1)/(1 - 0.2 z^-1)
around the same nonlinearity and divides by its ideal gain 15. Noise comes
from an xorshift64* generator through a Box-Muller transform, so the
simulator and the model draw the same sequence from the same seed. The model
``obs.observe`` computes the same path with the same operations in the same
order and matches the testbench path bit for bit.

The testbench instance and the command that controls it at run time are
given below. The observation file driver keeps the observation input when
the path is not enabled, so cases that use ``obs FILE`` are unaffected.

.. code-block:: systemverilog

   logic                 path_tvalid;
   logic [BeatWidth-1:0] path_tdata;
   logic                 path_active;

   tdpd_obs_path #(
       .Seed(1)
   ) u_obs_path (
       .clk       (clk),
       .rst_n     (rst_n),
       .tx_tvalid (m_axis_tx_tvalid),
       .tx_tdata  (m_axis_tx_tdata),
       .obs_tvalid(path_tvalid),
       .obs_tdata (path_tdata),
       .active    (path_active)
   );

   // observation input: path when enabled, else the file driver
   assign s_axis_obs_tvalid = path_active ? path_tvalid : file_obs_tvalid;
   assign s_axis_obs_tdata  = path_active ? path_tdata : file_obs_tdata;

==========================  ====================================================
Command                     Action
==========================  ====================================================
``obspath KEY VALUE``       Call ``u_obs_path.set_param(KEY, VALUE)`` at once,
                            with VALUE read as a decimal real number.
==========================  ====================================================

The file driver then writes ``file_obs_tvalid`` and ``file_obs_tdata`` in
place of the block inputs. The PA file is a package (``tdpd_pa_model``) and
must be compiled before the path, so ``dv/tb/tdpd_tb.f`` lists
``dv/tb/tdpd_pa_model.sv`` and ``dv/tb/tdpd_obs_path.sv`` ahead of
``dv/tb/tdpd_tb.sv``.

Capture and alignment model
---------------------------

The model numbers edges as the transmit lines of the case. Transmit line i
is sampled at edge i, u of edge k is line k - 72 and y of edge k is line
k - 94. The observation file starts in the same cycle as the transmit file,
so the observation of edge k is observation line k. The observation line
files are made by the model path from the expected block output.

The exact edge at which a firmware arm is taken depends on the register
pipeline, so every capture arms in a quiet stretch at least 300 lines before
its signal segment and uses a power window of four samples. The model
computes the trigger for every arm edge within 40 cycles of the command and
refuses a case in which the trigger depends on it. ``CAP_WINDOW_POWER`` is
checked only when it does not depend on the arm edge either, and
``CAP_START_CYCLE`` is not checked, because it counts from reset.

The generator also checks each measured delay against the delay applied
to the path, within 3/64 sample. The check uses a four-carrier OFDM signal
of 393 MHz total bandwidth. A single 98 MHz carrier over a window of 1024
samples gave errors up to 0.28 sample in the same check, because the
correlation peak of a narrow signal over a short window is flat.

Cases
-----

The capture and alignment cases are listed in the table below. Every case
except ``capture_reset`` checks the transmit output against the input as
well.

======================  =============================================================
Case                    Checks
======================  =============================================================
``capture_1k``          L = 1K, all three buffers read back, reads and writes of every
                        buffer and a second arm while busy refused
``capture_16k``         L = 16K, all 49,152 buffer words read back
``capture_gap``         Gap between the trigger and u(0) passes, gaps inside the block
                        and on its last word abort with ``CAP_GAP``
``capture_obs_miss``    Missing beat before the written range passes, inside it and on
                        its last beat aborts with ``CAP_OBS_MISS``
``capture_timeout``     Timeout on silence and on a signal below ``CAP_POWER_LOW``
``capture_overrange``   Overrange count at thresholds 0x7FFF and 32764
``capture_dead``        Zero observation (captured, all counted at threshold 0),
                        observation tvalid low (``CAP_OBS_MISS``)
``capture_stop``        Stop to an idle unit, stop in the trigger wait, next capture
``capture_reset``       Reset in mid-capture, accesses in the first cycle after reset,
                        capture and alignment afterwards
``capture_window``      Power window of 1024 samples, outcome and length only
``align_lag_edges``     Lags -256 and +256 at L = 8K and W = 4096
``align_lag_257``       Lags -257 and +257 fail with ``ALIGN_EDGE``
``align_sweep_0`` to    Fifteen fractional delays from -256 to +256, each against the
``align_sweep_4``       model and the applied delay
``align_tone``          A tone fails the uniqueness or curvature check, OFDM after it
                        aligns
``align_dead``          Zero observation fails with ``ALIGN_QUALITY``
``align_pa_noise``      Arctangent and Wiener-Hammerstein PAs with gain, phase and
                        noise, with a new normalization factor applied between them
``align_hold``          Phase hold kept across passes, released by an apply
``align_apb_meet``      200 APB buffer reads during the alignment
``align_stale_1k``      L = 1K after a 16K capture, samples past L keep the old
                        capture and the sums match the model
``align_stale_16k``     L = 16K after another 16K capture
``align_bad_length``    L of 1020, 1026 and 16388 fail at once
``align_stop``          A stopped pass fails with ``ALIGN_STOPPED`` and releases the hold
``align_pa``            Both PA models with gain and phase, without noise
======================  =============================================================

The cases ending in ``_path`` (``capture_1k_path``, ``capture_dead_path``,
``align_pa_path``, ``align_hold_path`` and ``align_lag_edges_path``) repeat a
case with the observation path of the testbench in place of the observation
file, set by ``obspath`` commands in the quiet stretch before each signal
segment. They expect the same results, because the path and the model agree
bit for bit. Noise is left out of them, because the testbench generator runs
from time zero and its sequence is not aligned with the case.

A failed correlation is checked for its lag, peak, side peak and quality,
and for its fraction and curvature unless the peak is at +-257, where the
neighbours are not defined. The block length, window and sums are checked
after a successful pass only.

Reference model
===============

The reference model is a NumPy package in ``dv/model/tdpd_model``. It is
written from the interface specification alone and is bit-exact for the
transmit path. It takes the transmit beats of a case, enters every beat
without ``tvalid`` as four zero samples, and forms the output beat that is
sampled 94 cycles after each input beat. Peak cancellation is not built in
this release, so the model passes each CFR stage through unchanged and only
counts its interpolated samples over the threshold.

Coverage
--------

The model parts and their sources in the specification are listed below.

========================  ===========================================================
Part                      Content
========================  ===========================================================
Power table               Table of rows V_k, interpolation and shift of T_k, exactly
                          as the power table steps give them
Actuator                  Gains G_q and C as exact integers, rounding and 24-bit
                          saturation of the gains, output rounding, 16-bit
                          saturation and the per-sample saturation flag
Output gain               Rounded product with the 17-bit gain (unity in the cases)
CFR                       Half-band interpolator, over-threshold counts per beat,
                          reciprocal square root and hard clip
Coefficient banks         Active, shadow and last good bank, firmware swap, copy,
                          identity load at a structure change, write refusals
Float twin                Float64 GMP with the same 18-bit coefficients
Stimulus                  NR-like OFDM (30 kHz spacing, 3276 subcarriers per
                          100 MHz carrier, QPSK or 64QAM, raised-cosine symbol
                          edges), tones, uniform and corner samples, gaps
========================  ===========================================================

The float twin measures the actuator error, the error power of the
fixed-point output against the float GMP relative to the float output power.
The realistic coefficient set of the error cases is the least-squares
post-inverse of a mild memory-polynomial PA (orders 0, 2 and 4, memory 2,
about 0.7 dB of compression at the OFDM peaks), fitted on OFDM at -12 dBFS
with order 7, memory 2 and one lagging and one leading cross term, and then
rounded to the 18-bit format. The PA model itself is not part of the
testbench.

Self-check
----------

Before the design runs, the model is checked against itself by
``python3 dv/model/selftest.py``. It compares the vectorized power table
and actuator with a slow per-sample implementation in Python integers, bounds
the power table against float \|x\|^k, checks the clip, the interpolator and
the reciprocal square root, measures the actuator error of the realistic set
and checks that the set linearizes the PA. It then writes ideal dumps for
cases with transitions and checks that ``check_case.py`` passes them and
fails a dump with one group that mixes two sets, a dump that switches back
inside a window, and a dump off by one LSB. The figures of the last run are
given below.

=============================================  ==============================
Figure                                         Value
=============================================  ==============================
Power table error against float, T_1 to T_12   1.5 to 7.8 LSB of 2^-17
Reciprocal square root relative error          -2.14e-5 to +2.30e-5
Actuator error, realistic set, 100 MHz         -86.1 dBc (target -70 dBc)
Actuator error, realistic set, 4 x 100 MHz     -86.1 dBc (target -70 dBc)
PA NMSE without and with the realistic set     -37.9 dB and -85.7 dB
=============================================  ==============================

Transitions
-----------

The specification leaves open the exact cycle at which a swap or an apply
reaches the actuator, because it depends on the APB transfer and on the
safe point. A case that swaps or applies under traffic therefore marks the
expected lines from 100 lines before the command to 60 lines after it with
``X``, with a few lines of context either side. ``check_case.py`` then
searches the dump for one switch point per window, one beat for the CFR
settings and one line for the set and the actuator modes, that explains
every line of the window. It also checks that every output group equals the
output of one of the sets of the case.

Cases
-----

The cases defined in ``dv/tests/cases`` are listed below. The command
``python3 dv/model/make_case.py list`` prints them, and
``python3 dv/model/make_case.py all OUTDIR`` builds every one.

=========================  ==========================================================
Case                       Purpose
=========================  ==========================================================
``act_pNN_mM_small``       Bit-exact output for a random set with slot magnitudes
                           spread over 2^2 to 2^13, one per structure, so that
                           together they take every order, memory, lag, lead and
                           cross order, including a cross order above P - 1.
                           Every slot is written, including the slots that the
                           structure leaves out.
``act_pNN_mM_full``        The same with sets over the whole 18-bit range
``mode_change_traffic``    Structure applies, a shadow load and a swap, CFR applies
                           and an empty apply, all under traffic
``cfr_clip_counters``      Hard clip and both over-threshold counters, read back
``swap_atomic``            Two sets swapped back and forth 30 times under traffic
``act_dbc_100m``           Actuator error of the dump against the float GMP, one
                           100 MHz carrier at -12 dBFS
``act_dbc_400m``           The same for four carriers across 400 MHz
``zero_input``             Zero input at the largest structure with a full-range set
``full_scale_tone``        Tones at full scale, magnitudes at and above one
``act_saturation``         A set with a gain near 1.9, saturation count, its clear
                           and its event read back
``bank_refusals``          Writes to the active bank refused with their flag, event
                           and interrupt, also under traffic, unmapped and misaligned
                           bank words, out-of-range configuration values, copy, and
                           the identity load at a structure change
=========================  ==========================================================

Every stream carries random data on the beats without ``tvalid``, which the
block must take as zeros. The structure is applied before a set is loaded,
because an apply that changes the structure puts the identity set on air.
The write refusals for a protected shadow and for running adaptation can not
be reached while adaptation is not built, so no case covers them.
